// Acquisition detector checker

module mnr_rx_acq_chk
  import mnr_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic [NUM_ANTENNAS-1:0][NUM_LANES-1:0]                eng_acq_valid,
    input logic [NUM_ANTENNAS-1:0][NUM_LANES-1:0][TAP_WIDTH-1:0] eng_acq_tap,
    input logic                                                  acq_ctl_done,
    input logic                                                  acq_ctl_detect,
    input logic                                                  acq_ctl_armed,
    input logic                                                  acq_front_rate_load,
    input logic                                                  acq_front_jump,
    input logic [   TAP_WIDTH-1:0]                               acq_front_jump_offset,
    input logic [     TAP_WIDTH:0]                               taps_per_symbol,
    input logic                                                  final_valid_p6,
    input logic                                                  cordic_valid,
    input logic                                                  rate_valid_r2,
    input logic                                                  detect_valid_p9,
    input logic                                                  cordic_busy
);

  // Engines stream in lockstep
  for (genvar antenna = 1; antenna < NUM_ANTENNAS; antenna++) begin : g_lockstep
    a_valid_lockstep :
    assert property (@(posedge clk) disable iff (!rst_n) eng_acq_valid[antenna] == eng_acq_valid[0]);

    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      a_tap_lockstep :
      assert property (@(posedge clk) disable iff (!rst_n)
          eng_acq_valid[0][lane] |-> eng_acq_tap[antenna][lane] == eng_acq_tap[0][lane]);
    end
  end

  // Loads come only with an accepted detection
  a_load_with_jump :
  assert property (@(posedge clk) disable iff (!rst_n) acq_front_rate_load == acq_front_jump);

  a_load_needs_detect :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_front_rate_load |-> acq_ctl_done && acq_ctl_detect);

  // A load follows an arming decision and ends the armed state
  a_load_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n) acq_front_rate_load |-> $past(
      acq_ctl_armed
  ));

  a_load_disarms :
  assert property (@(posedge clk) disable iff (!rst_n) acq_front_rate_load |-> !acq_ctl_armed);

  a_jump_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_front_jump |-> {1'b0, acq_front_jump_offset} < taps_per_symbol);

  // The shared multipliers serve one stage at a time
  a_shared_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {final_valid_p6, cordic_valid, rate_valid_r2}
  ));

  // The CORDIC takes a new input only when the previous angle is out
  a_cordic_free :
  assert property (@(posedge clk) disable iff (!rst_n) detect_valid_p9 |-> !cordic_busy);

  // One decision per streamed frame
  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) acq_ctl_done |=> !acq_ctl_done);

endmodule

bind mnr_rx_acq mnr_rx_acq_chk u_acq_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .eng_acq_valid        (eng_acq_valid),
    .eng_acq_tap          (eng_acq_tap),
    .acq_ctl_done         (acq_ctl_done),
    .acq_ctl_detect       (acq_ctl_result.detect),
    .acq_ctl_armed        (acq_ctl_armed),
    .acq_front_rate_load  (acq_front_rate_load),
    .acq_front_jump       (acq_front_jump),
    .acq_front_jump_offset(acq_front_jump_offset),
    .taps_per_symbol      (taps_per_symbol),
    .final_valid_p6       (final_valid_p6),
    .cordic_valid         (cordic_valid),
    .rate_valid_r2        (rate_valid_r2),
    .detect_valid_p9      (detect_valid_p9),
    .cordic_busy          (cordic_busy)
);
