// Sequence check assertions

module mnr_rx_sts_check_chk
  import mnr_pkg::*;
  import mnr_rx_sts_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic chk_acc_read_start,
    input logic chk_acc_read_ready,
    input logic [NUM_ANTENNAS-1:0] acc_chk_read_valid,
    input logic [NUM_ANTENNAS-1:0][STS_TAP_WIDTH-1:0] acc_chk_read_tap,
    input logic chk_ctl_busy,
    input logic chk_ctl_done,
    input logic flush,
    input logic launch_q,
    input logic target_loaded_q,
    input logic target_reduced,
    input logic frame_tap_reduced,
    input logic [3:0] state_q
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Passes, reductions and the products all end within this bound once the
  // estimate and the preamble result are in
  localparam int SEARCH_BOUND = 640;
  localparam int REDUCTION_BOUND = 10;
  localparam logic [3:0] STATE_WAIT = 4'd1;
  localparam logic [3:0] STATE_PLACE = 4'd7;

  // Read port
  a_ready_needs_both_valid :
  assert property (chk_acc_read_ready |-> (&acc_chk_read_valid));

  a_accumulators_in_lockstep :
  assert property ((&acc_chk_read_valid) |-> acc_chk_read_tap[0] == acc_chk_read_tap[NUM_ANTENNAS-1]);

  a_read_start_when_busy :
  assert property (chk_acc_read_start |-> chk_ctl_busy);

  // Bounded steps
  // A flush (abort or new start) returns the check to idle or wait without
  // done, so it ends each obligation as well.
  a_target_reduced_in_bound :
  assert property ($rose(target_loaded_q) |-> ##[0:REDUCTION_BOUND] (target_reduced || flush));

  a_frame_tap_reduced_in_bound :
  assert property ($rose(
      state_q == STATE_PLACE
  ) |-> ##[0:REDUCTION_BOUND] (frame_tap_reduced || flush));

  a_search_in_bound :
  assert property (launch_q && $past(
      state_q
  ) == STATE_WAIT |-> ##[1:SEARCH_BOUND] (chk_ctl_done || flush));

  a_done_one_clock :
  assert property (chk_ctl_done |=> !chk_ctl_done);

endmodule

bind mnr_rx_sts_check mnr_rx_sts_check_chk u_mnr_rx_sts_check_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .chk_acc_read_start(chk_acc_read_start),
    .chk_acc_read_ready(chk_acc_read_ready),
    .acc_chk_read_valid(acc_chk_read_valid),
    .acc_chk_read_tap  (acc_chk_read_tap),
    .chk_ctl_busy      (chk_ctl_busy),
    .chk_ctl_done      (chk_ctl_done),
    .flush             (flush),
    .launch_q          (launch_q),
    .target_loaded_q   (target_loaded_q),
    .target_reduced    (target_reduced),
    .frame_tap_reduced (frame_tap_reduced),
    .state_q           (state_q)
);
