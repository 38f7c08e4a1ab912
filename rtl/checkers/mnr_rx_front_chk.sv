// Receive front end checker

module mnr_rx_front_chk
  import mnr_pkg::*;
#(
    parameter int LOAD_CLOCKS = 5
) (
    input logic clk,
    input logic rst_n,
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

  // Jump timing
  jump_delay :
  assert property (front_corr_label_p23.jump |-> $past(trk_front_jump_p0, LOAD_CLOCKS))
  else $error("jump marked without a jump request %0d clocks earlier", LOAD_CLOCKS);

endmodule

bind mnr_rx_front mnr_rx_front_chk #(
    .LOAD_CLOCKS(LOAD_CLOCKS)
) u_mnr_rx_front_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .trk_front_jump_p0   (trk_front_jump_p0),
    .front_corr_lanes_p23(front_corr_lanes_p23),
    .front_corr_label_p23(front_corr_label_p23)
);
