// Acquisition detector checker

module mnr_rx_acq_chk
  import mnr_pkg::*;
  import mnr_rx_acq_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic [   NUM_ANTENNAS-1:0][NUM_LANES-1:0]                eng_acq_valid,
    input logic [   NUM_ANTENNAS-1:0][NUM_LANES-1:0][TAP_WIDTH-1:0] eng_acq_tap,
    input logic                                                     ctl_acq_start,
    input logic                                                     ctl_acq_accept,
    input logic                                                     trk_acq_lock_lost,
    input logic [ ACQ_GRID_WIDTH-1:0]                               grid_phase,
    input logic                                                     acq_ctl_done,
    input logic                                                     acq_ctl_detect,
    input logic [      TAP_WIDTH-1:0]                               acq_ctl_peak_tap,
    input logic                                                     acq_ctl_armed,
    input logic                                                     acq_front_rate_load,
    input logic                                                     acq_front_jump,
    input logic [      TAP_WIDTH-1:0]                               acq_front_jump_offset,
    input logic [        TAP_WIDTH:0]                               taps_per_symbol,
    input logic                                                     final_valid_p6,
    input logic [      TAP_WIDTH-1:0]                               final_tap_p6,
    input logic [ACQ_TOTAL_WIDTH-1:0]                               final_total_p6,
    input logic [ACQ_TOTAL_WIDTH-1:0]                               final_grid_total_p6,
    input logic                                                     decision_detect,
    input logic                                                     cordic_valid,
    input logic                                                     rate_valid_r2,
    input logic                                                     detect_valid_p9,
    input logic                                                     cordic_busy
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

  // Keep the closed frame's tap and grid for its decision
  logic [TAP_WIDTH-1:0] frame_tap_q;
  logic frame_on_grid_q;
  logic frame_grid_empty_q;
  logic [ACQ_GRID_WIDTH-1:0] frame_jump_low;

  assign frame_jump_low = grid_phase - final_tap_p6[ACQ_GRID_WIDTH-1:0];

  always_ff @(posedge clk) begin
    if (final_valid_p6) begin
      frame_tap_q <= final_tap_p6;
      frame_on_grid_q <= frame_jump_low == '0 || frame_jump_low == ACQ_GRID_WIDTH'(1) ||
          frame_jump_low == '1;
      frame_grid_empty_q <= 2 * {1'b0, final_grid_total_p6} < {1'b0, final_total_p6};
    end
  end

  // Track the refusal one clock late, in step with the decision's report
  // A load sets it even when its own grid is empty. A receive start or a loss
  // of lock comes first, so it is taken from the clock before, which is the
  // decision's clock.
  logic start_q;
  logic lock_lost_q;
  logic refusing_q;
  logic refused_rule;
  logic [TAP_WIDTH-1:0] armed_tap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      lock_lost_q <= 1'b0;
      refusing_q <= 1'b0;
    end else begin
      start_q <= ctl_acq_start;
      lock_lost_q <= trk_acq_lock_lost;
      if (start_q || lock_lost_q) begin
        refusing_q <= 1'b0;
      end else if (acq_ctl_done && acq_front_rate_load) begin
        refusing_q <= 1'b1;
      end else if (acq_ctl_done && frame_grid_empty_q) begin
        refusing_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acq_ctl_done && acq_ctl_armed) begin
      armed_tap_q <= acq_ctl_peak_tap;
    end
  end

  assign refused_rule = refusing_q && frame_on_grid_q && !frame_grid_empty_q;

  // The grid taps are a part of the frame
  a_grid_total_in_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_valid_p6 |-> final_grid_total_p6 <= final_total_p6);

  // A refused decision neither arms nor loads its own values
  a_refused_never_arms :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_ctl_done && refused_rule |-> !acq_ctl_armed);

  a_refused_loads_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_ctl_done && acq_ctl_detect && refused_rule |-> acq_ctl_peak_tap == armed_tap_q);

  // Any other accepted detection arms, or confirms with its own peak, also on
  // the grid once a decision has found it empty or a loss of lock has ended
  // the refusal
  a_accepted_detection_counts :
  assert property (@(posedge clk) disable iff (!rst_n) acq_ctl_done && $past(
      decision_detect && ctl_acq_accept
  ) && !refused_rule |-> (acq_ctl_detect ? acq_ctl_peak_tap == frame_tap_q : acq_ctl_armed));

endmodule

bind mnr_rx_acq mnr_rx_acq_chk u_acq_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .eng_acq_valid        (eng_acq_valid),
    .eng_acq_tap          (eng_acq_tap),
    .ctl_acq_start        (ctl_acq_start),
    .ctl_acq_accept       (ctl_acq_accept),
    .trk_acq_lock_lost    (trk_acq_lock_lost),
    .grid_phase           (cfg.p_ref[ACQ_GRID_WIDTH-1:0]),
    .acq_ctl_done         (acq_ctl_done),
    .acq_ctl_detect       (acq_ctl_result.detect),
    .acq_ctl_peak_tap     (acq_ctl_result.peak_tap),
    .acq_ctl_armed        (acq_ctl_armed),
    .acq_front_rate_load  (acq_front_rate_load),
    .acq_front_jump       (acq_front_jump),
    .acq_front_jump_offset(acq_front_jump_offset),
    .taps_per_symbol      (taps_per_symbol),
    .final_valid_p6       (final_valid_p6),
    .final_tap_p6         (final_tap_p6),
    .final_total_p6       (final_total_p6),
    .final_grid_total_p6  (final_grid_total_p6),
    .decision_detect      (tag_r3.detect),
    .cordic_valid         (cordic_valid),
    .rate_valid_r2        (rate_valid_r2),
    .detect_valid_p9      (detect_valid_p9),
    .cordic_busy          (cordic_busy)
);
