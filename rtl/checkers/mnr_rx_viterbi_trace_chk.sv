// Viterbi traceback assertions

module mnr_rx_viterbi_trace_chk
  import mnr_pkg::*;
  import mnr_rx_viterbi_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       vit_trace_restart,
    input logic                       vit_trace_start,
    input logic [VIT_COUNT_WIDTH-1:0] vit_trace_reads,
    input logic [VIT_COUNT_WIDTH-1:0] vit_trace_bits,
    input logic                       idle,
    input logic                       reading,
    input logic                       output_state,
    input logic [VIT_COUNT_WIDTH-1:0] reads_q,
    input logic                       data_valid_q,
    input logic                       trace_ram_read_enable,
    input logic                       trace_vit_bit_valid
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Check start requests
  a_start_when_idle :
  assert property (vit_trace_start |-> idle);

  a_reads_bounded :
  assert property (vit_trace_start |-> (vit_trace_reads <= VIT_COUNT_WIDTH'(VIT_TRACE_READS)));

  a_bits_in_path :
  assert property (vit_trace_start
                   |-> ((vit_trace_bits <= VIT_COUNT_WIDTH'(VIT_DEPTH))
                        && ({1'b0, vit_trace_bits}
                            <= {1'b0, vit_trace_reads} + (VIT_COUNT_WIDTH + 1)'(VIT_STATE_BITS))));

  // Check the read stream
  a_reads_only_when_reading :
  assert property (trace_ram_read_enable |-> (reading && (reads_q != '0)));

  a_data_one_clock_after_read :
  assert property (!vit_trace_restart |=> (data_valid_q == $past(trace_ram_read_enable)));

  a_no_data_outside_reading :
  assert property (data_valid_q |-> reading);

  // Check the output
  a_bits_from_output_state :
  assert property (trace_vit_bit_valid |-> $past(output_state));

endmodule

bind mnr_rx_viterbi_trace mnr_rx_viterbi_trace_chk u_mnr_rx_viterbi_trace_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .vit_trace_restart    (vit_trace_restart),
    .vit_trace_start      (vit_trace_start),
    .vit_trace_reads      (vit_trace_reads),
    .vit_trace_bits       (vit_trace_bits),
    .idle                 (state_q == TRACE_IDLE),
    .reading              (state_q == TRACE_READ),
    .output_state         (state_q == TRACE_OUTPUT),
    .reads_q              (reads_q),
    .data_valid_q         (data_valid_q),
    .trace_ram_read_enable(trace_ram_read_enable),
    .trace_vit_bit_valid  (trace_vit_bit_valid)
);
