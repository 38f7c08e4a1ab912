// First-path assertions

module mnr_rx_fp_chk
  import mnr_pkg::*;
  import mnr_rx_header_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_idle,
    input logic in_peak,
    input logic in_place,
    input logic in_search,
    input logic in_edge,
    input logic in_capture,
    input logic in_level,
    input logic in_fit,
    input logic in_stamp,
    input logic ctl_fp_start,
    input logic ctl_fp_abort,
    input logic fp_eng_read_start,
    input logic [NUM_ANTENNAS-1:0] eng_fp_read_valid,
    input logic [NUM_ANTENNAS-1:0][TAP_WIDTH-1:0] eng_fp_read_tap,
    input logic fp_eng_read_ready,
    input logic receiving_q,
    input logic [TAP_WIDTH-1:0] taps_q,
    input logic [TAP_WIDTH-1:0] peak_tap_q,
    input logic signed [TAP_WIDTH+1:0] noise_start_q,
    input logic signed [TAP_WIDTH+1:0] window_start_q,
    input logic [TAP_WIDTH-1:0] window_taps_q,
    input logic pass_end,
    input logic found_q,
    input logic fp_hdr_weight_load,
    input logic fit_start,
    input logic fit_done,
    input logic stamp_done,
    input logic [TAP_WIDTH-1:0] fp_tap,
    input logic signed [3:0] fit_offset,
    input logic fp_ctl_busy,
    input logic fp_ctl_done,
    input logic level_ready,
    input logic stamp_start,
    input logic power_valid,
    input logic angle_active,
    input logic angle_valid
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  localparam int PLACE_LIMIT = 10;
  localparam int FIT_LIMIT = 2300;
  localparam int LEVEL_CLOCKS = 3;
  localparam int ANGLE_CLOCKS = 24;

  logic [TAP_WIDTH-1:0] next_tap_q;
  int place_clocks_q;
  int fit_clocks_q;
  int level_clocks_q;
  int angle_clocks_q;

  // Expected tap of the next accepted word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tap_q <= '0;
      place_clocks_q <= 0;
      fit_clocks_q <= 0;
      level_clocks_q <= 0;
      angle_clocks_q <= 0;
    end else begin
      if (fp_eng_read_start || ctl_fp_abort) begin
        next_tap_q <= '0;
      end else if (fp_eng_read_ready) begin
        next_tap_q <= next_tap_q + 1'b1;
      end
      place_clocks_q <= in_place ? place_clocks_q + 1 : 0;
      fit_clocks_q   <= in_fit ? fit_clocks_q + 1 : 0;
      level_clocks_q <= in_level ? level_clocks_q + 1 : 0;
      angle_clocks_q <= angle_active ? angle_clocks_q + 1 : 0;
    end
  end

  // Read streams
  a_ready_needs_both_valid :
  assert property (fp_eng_read_ready |-> (&eng_fp_read_valid) && receiving_q);

  a_engines_in_lockstep :
  assert property ((&eng_fp_read_valid) |-> (eng_fp_read_tap[0] == eng_fp_read_tap[NUM_ANTENNAS-1]));

  a_taps_in_order :
  assert property (fp_eng_read_ready |-> (eng_fp_read_tap[0] == next_tap_q));

  a_stream_whole_before_next :
  assert property (fp_eng_read_start |-> !$past(receiving_q) || $past(ctl_fp_abort));

  a_start_only_when_idle :
  assert property (ctl_fp_start |-> in_idle);

  // Pass results stay in range
  a_peak_below_taps :
  assert property ((!in_idle && !in_peak) |-> (peak_tap_q < taps_q));

  a_spans_reduced :
  assert property (in_search |-> (noise_start_q >= 0) && (noise_start_q < $signed(
      {2'b00, taps_q}
  )) && (window_start_q >= 0) && (window_start_q < $signed(
      {2'b00, taps_q}
  )) && (window_taps_q <= taps_q));

  a_place_bounded :
  assert property (place_clocks_q <= PLACE_LIMIT);

  a_edge_finds_candidate :
  assert property ((in_edge && pass_end) |=> found_q || $past(ctl_fp_abort));

  // Level steps on the shared multiplier
  a_level_steps :
  assert property (level_ready |-> in_level && (level_clocks_q == LEVEL_CLOCKS - 1));

  a_level_bounded :
  assert property (in_level |-> level_clocks_q < LEVEL_CLOCKS);

  // Angle steps and the power of the first-path tap
  a_angle_in_stamp :
  assert property (angle_valid |-> in_stamp && (angle_clocks_q == ANGLE_CLOCKS - 1));

  a_angle_ends :
  assert property (angle_valid |=> !angle_active);

  a_angle_after_start :
  assert property (stamp_start |-> in_stamp && !angle_active);

  a_stamp_power_alone :
  assert property ((power_valid && !fp_eng_read_ready) |-> stamp_start);

  // Outputs
  a_weights_after_peak_pass :
  assert property (fp_hdr_weight_load |-> $past(in_peak && pass_end, RAKE_TAPS + 1));

  a_fit_after_capture :
  assert property (fit_start |-> in_fit && $past(in_capture));

  a_fit_bounded :
  assert property (fit_clocks_q <= FIT_LIMIT);

  a_fit_done_only_in_fit :
  assert property (fit_done |-> in_fit);

  a_first_path_in_range :
  assert property (in_stamp |-> (fp_tap < taps_q));

  a_offset_within_half_step :
  assert property (fit_done |-> (fit_offset >= -4) && (fit_offset <= 4));

  a_done_after_stamp :
  assert property (fp_ctl_done |-> $past(stamp_done && in_stamp) && !fp_ctl_busy);

  a_done_one_clock :
  assert property (fp_ctl_done |=> !fp_ctl_done);

  a_busy_from_start :
  assert property (ctl_fp_start && !ctl_fp_abort && in_idle |=> fp_ctl_busy);

  // Cover an abort in the middle of a search
  c_abort_busy :
  cover property (ctl_fp_abort && fp_ctl_busy);

endmodule

bind mnr_rx_fp mnr_rx_fp_chk u_mnr_rx_fp_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .in_idle           (state_q == FP_IDLE),
    .in_peak           (state_q == FP_PEAK),
    .in_place          (state_q == FP_PLACE),
    .in_search         (state_q == FP_NOISE || state_q == FP_EDGE || state_q == FP_CAPTURE),
    .in_edge           (state_q == FP_EDGE),
    .in_capture        (state_q == FP_CAPTURE),
    .in_level          (state_q == FP_LEVEL),
    .in_fit            (state_q == FP_FIT),
    .in_stamp          (state_q == FP_STAMP),
    .ctl_fp_start      (ctl_fp_start),
    .ctl_fp_abort      (ctl_fp_abort),
    .fp_eng_read_start (fp_eng_read_start),
    .eng_fp_read_valid (eng_fp_read_valid),
    .eng_fp_read_tap   (eng_fp_read_tap),
    .fp_eng_read_ready (fp_eng_read_ready),
    .receiving_q       (receiving_q),
    .taps_q            (taps_q),
    .peak_tap_q        (peak_tap_q),
    .noise_start_q     (noise_start_q),
    .window_start_q    (window_start_q),
    .window_taps_q     (window_taps_q),
    .pass_end          (pass_end),
    .found_q           (found_q),
    .fp_hdr_weight_load(fp_hdr_weight_load),
    .fit_start         (fit_start_q),
    .fit_done          (fit_done),
    .stamp_done        (stamp_done),
    .fp_tap            (fp_tap_q),
    .fit_offset        (fit_offset),
    .fp_ctl_busy       (fp_ctl_busy),
    .fp_ctl_done       (fp_ctl_result.done),
    .level_ready       (level_ready),
    .stamp_start       (stamp_start_q),
    .power_valid       (power_valid_p0),
    .angle_active      (u_stamp.u_angle.active_q),
    .angle_valid       (u_stamp.angle_valid)
);
