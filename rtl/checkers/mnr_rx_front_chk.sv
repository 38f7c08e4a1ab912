// Receive front end checker

module mnr_rx_front_chk
  import mnr_pkg::*;
#(
    parameter int LOAD_CLOCKS   = 5,
    parameter int FRONT_LATENCY = 23
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_front_enable_p0,
    input logic trk_front_jump_p0,

    // Only the valid bits and the jump flag are checked here.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_lanes_t        [NUM_ANTENNAS-1:0] front_corr_lanes_p23,
    input mnr_label_bundle_t                    front_corr_label_p23
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Valid samples carry labels, and settled samples keep theirs
  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : g_antenna
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      valid_aligned :
      assert property (front_corr_lanes_p23[antenna].valid[lane] |->
                       front_corr_label_p23.lane[lane].valid)
      else $error("antenna %0d lane %0d valid without a label", antenna, lane);
    end
  end

  labels_together :
  assert property (front_corr_label_p23.lane[0].valid == front_corr_label_p23.lane[NUM_LANES-1].valid)
  else $error("lanes of one clock differ in label valid");

  // Label every clock of an enable
  // The receive control flushes the correlators' label lines in any clock
  // without a lane 0 label, so a gap inside an enable would lose the frame.
  // Only the edges are compared, because the enable history is not reset.
  logic label_valid;
  logic [FRONT_LATENCY-1:0] enable_history_q;

  assign label_valid = front_corr_label_p23.lane[0].valid;

  always_ff @(posedge clk) begin
    enable_history_q <= {enable_history_q[FRONT_LATENCY-2:0], ctl_front_enable_p0};
  end

  labels_start_with_enable :
  assert property ($rose(label_valid) |-> enable_history_q[FRONT_LATENCY-1])
  else $error("lane 0 labels start without an enable %0d clocks earlier", FRONT_LATENCY);

  labels_end_with_enable :
  assert property ($fell(label_valid) |-> !enable_history_q[FRONT_LATENCY-1])
  else $error("lane 0 labels stop while the enable %0d clocks earlier is high", FRONT_LATENCY);

  // Jump timing
  jump_delay :
  assert property (front_corr_label_p23.jump |-> $past(trk_front_jump_p0, LOAD_CLOCKS))
  else $error("jump marked without a jump request %0d clocks earlier", LOAD_CLOCKS);

endmodule

bind mnr_rx_front mnr_rx_front_chk #(
    .LOAD_CLOCKS  (LOAD_CLOCKS),
    .FRONT_LATENCY(FRONT_LATENCY)
) u_mnr_rx_front_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctl_front_enable_p0 (ctl_front_enable_p0),
    .trk_front_jump_p0   (trk_front_jump_p0),
    .front_corr_lanes_p23(front_corr_lanes_p23),
    .front_corr_label_p23(front_corr_label_p23)
);
