// Payload decoder assertions

module mnr_rx_payload_chk
  import mnr_pkg::*;
  import mnr_rx_viterbi_pkg::*;
#(
    parameter int COUNT_WIDTH = 14
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_pay_start,
    input logic ctl_pay_abort,
    input logic hdr_pay_soft_valid_p0,
    input logic [1:0] state_q,
    input logic [COUNT_WIDTH-1:0] steps_q,
    input logic [COUNT_WIDTH-1:0] pairs_q,
    input logic [COUNT_WIDTH-1:0] bits_q,
    input logic [COUNT_WIDTH-1:0] data_bits_q,
    input logic pair_valid_p3,
    input vit_soft_pair_t pair_p3,
    input logic vit_overrun,
    input logic pay_ctl_busy,
    input logic pay_ctl_done,
    input logic pay_ctl_ok,
    input logic pay_dma_byte_valid
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_RUN = 2'd1;
  localparam logic [1:0] STATE_FLUSH = 2'd2;
  localparam int FLUSH_CLOCKS_MAX = 256;

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  logic [8:0] flush_clocks_q;
  logic [COUNT_WIDTH-1:0] bytes_q;

  // Clocks in the flush and bytes of the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_clocks_q <= '0;
      bytes_q <= '0;
    end else begin
      flush_clocks_q <= (state_q == STATE_FLUSH) ? flush_clocks_q + 1'b1 : '0;
      if (ctl_pay_start) begin
        bytes_q <= '0;
      end else if (pay_dma_byte_valid) begin
        bytes_q <= bytes_q + 1'b1;
      end
    end
  end

  // Soft values and pairs
  a_soft_only_while_running :
  assert property (hdr_pay_soft_valid_p0 |-> (state_q == STATE_RUN) || ctl_pay_abort);

  a_pairs_within_frame :
  assert property (pairs_q <= steps_q);

  a_pair_in_soft_range :
  assert property (pair_valid_p3 |->
      (pair_p3.g0 != -VIT_SOFT_WIDTH'(32)) && (pair_p3.g1 != -VIT_SOFT_WIDTH'(32)));

  a_decoder_keeps_up :
  assert property (!vit_overrun);

  // Bits and bytes
  a_bits_within_frame :
  assert property (pay_ctl_busy |-> bits_q <= steps_q);

  a_bytes_within_length :
  assert property (bytes_q <= (data_bits_q >> 3));

  a_flush_bounded :
  assert property (flush_clocks_q < 9'(FLUSH_CLOCKS_MAX));

  a_good_frame_delivers_every_byte :
  assert property (pay_ctl_done && pay_ctl_ok |-> bytes_q == (data_bits_q >> 3));

  // Control
  a_start_only_when_idle :
  assert property (ctl_pay_start |-> (state_q == STATE_IDLE));

  a_done_one_clock :
  assert property (pay_ctl_done |=> !pay_ctl_done);

  a_done_leaves_idle :
  assert property (pay_ctl_done |-> (state_q == STATE_IDLE));

endmodule

bind mnr_rx_payload mnr_rx_payload_chk #(
    .COUNT_WIDTH(COUNT_WIDTH)
) u_mnr_rx_payload_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctl_pay_start        (ctl_pay_start),
    .ctl_pay_abort        (ctl_pay_abort),
    .hdr_pay_soft_valid_p0(hdr_pay_soft_valid_p0),
    .state_q              (state_q),
    .steps_q              (steps_q),
    .pairs_q              (pairs_q),
    .bits_q               (bits_q),
    .data_bits_q          (data_bits_q),
    .pair_valid_p3        (pair_valid_p3),
    .pair_p3              (pair_p3),
    .vit_overrun          (vit_overrun),
    .pay_ctl_busy         (pay_ctl_busy),
    .pay_ctl_done         (pay_ctl_done),
    .pay_ctl_ok           (pay_ctl_ok),
    .pay_dma_byte_valid   (pay_dma_byte_valid)
);
