// Viterbi decoder assertions

module mnr_rx_viterbi_chk
  import mnr_pkg::*;
  import mnr_rx_viterbi_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       restart,
    input logic                       ctl_vit_abort,
    input logic                       dem_vit_soft_valid_p0,
    input logic                       accept,
    input logic                       idle,
    input logic                       flushing,
    input logic                       acs_busy,
    input logic                       trace_busy,
    input logic                       trace_start,
    input logic                       trace_normal,
    input logic                       flush_ready,
    input logic [VIT_COUNT_WIDTH-1:0] steps_q,
    input logic [ VIT_ADDR_WIDTH-1:0] next_addr_q,
    input logic                       write_enable,
    input logic [ VIT_ADDR_WIDTH-1:0] write_addr,
    input logic                       read_enable,
    input logic [ VIT_ADDR_WIDTH-1:0] read_addr,
    input logic                       vit_ctl_busy,
    input logic                       vit_ctl_overrun,
    input logic                       vit_pack_bit_valid,
    input logic                       vit_pack_bit_last
);

  default clocking @(posedge clk);
  endclocking

  // The reset disables the properties and clears the written-word record.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  logic [VIT_MEMORY_WORDS-1:0] written_q;

  // Record the survivor words written in this frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (restart) begin
      written_q <= '0;
    end else if (write_enable) begin
      written_q[write_addr] <= 1'b1;
    end
  end

  // Check every pair
  a_pair_taken_or_reported :
  assert property ((dem_vit_soft_valid_p0 && !accept && !ctl_vit_abort) |=> vit_ctl_overrun);

  a_abort_not_reported :
  assert property (ctl_vit_abort |=> !vit_ctl_overrun);

  a_lost_trace_reported :
  assert property ((trace_normal && trace_busy) |=> vit_ctl_overrun);

  // Check the count and address
  a_steps_saturate :
  assert property (steps_q <= VIT_COUNT_WIDTH'(VIT_DEPTH));

  a_address_follows_count :
  assert property ((steps_q < VIT_COUNT_WIDTH'(VIT_DEPTH))
                   |-> (next_addr_q == VIT_ADDR_WIDTH'(steps_q)));

  // Check survivor reads
  a_read_only_written_words :
  assert property (read_enable |-> written_q[read_addr]);

  a_no_read_of_word_being_written :
  assert property ((read_enable && write_enable) |-> (read_addr != write_addr));

  // Check traceback starts
  a_trace_starts_idle :
  assert property (trace_start |-> !trace_busy);

  a_flush_after_last_step :
  assert property (flush_ready |-> (!acs_busy && !trace_normal));

  // Check the output
  a_idle_is_quiet :
  assert property (idle |-> (!acs_busy && !trace_busy));

  a_bits_while_busy :
  assert property (vit_pack_bit_valid |-> vit_ctl_busy);

  a_last_with_valid :
  assert property (vit_pack_bit_last |-> vit_pack_bit_valid);

  a_last_only_in_flush :
  assert property (vit_pack_bit_last |-> flushing);

  a_last_ends_frame :
  assert property (vit_pack_bit_last |=> !vit_pack_bit_valid);

endmodule

bind mnr_rx_viterbi mnr_rx_viterbi_chk u_mnr_rx_viterbi_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .restart              (restart),
    .ctl_vit_abort        (ctl_vit_abort),
    .dem_vit_soft_valid_p0(dem_vit_soft_valid_p0),
    .accept               (accept),
    .idle                 (state_q == FRAME_IDLE),
    .flushing             (state_q == FRAME_FLUSH),
    .acs_busy             (acs_busy),
    .trace_busy           (trace_busy),
    .trace_start          (trace_start),
    .trace_normal         (trace_normal),
    .flush_ready          (flush_ready),
    .steps_q              (steps_q),
    .next_addr_q          (next_addr_q),
    .write_enable         (word_valid && !restart),
    .write_addr           (step_addr_q),
    .read_enable          (read_enable),
    .read_addr            (read_addr),
    .vit_ctl_busy         (vit_ctl_busy),
    .vit_ctl_overrun      (vit_ctl_overrun),
    .vit_pack_bit_valid   (vit_pack_bit_valid),
    .vit_pack_bit_last    (vit_pack_bit_last)
);
