// Notch search and frequency tracking

module mnr_rx_notch_adapt
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
#(
    localparam int SUM_WIDTH = 18
) (
    input logic clk,
    input logic rst_n,

    // The low-pass shift is read by the datapath only.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_notch_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    input logic                          notch_adapt_run_p0,
    input logic                          notch_adapt_freeze_p0,
    input logic                          notch_adapt_enable_p2,
    input logic                          notch_adapt_valid_p2,
    input logic                          notch_adapt_track_p2,
    input mnr_notch_iq_t [NUM_LANES-1:0] notch_adapt_sample_p2,

    input logic                                   notch_adapt_steer_p4,
    input logic signed [           SUM_WIDTH-1:0] notch_adapt_sum_i_p4,
    input logic signed [           SUM_WIDTH-1:0] notch_adapt_sum_q_p4,
    input logic signed [NOTCH_ESTIMATE_WIDTH-1:0] notch_adapt_estimate_i_q,
    input logic signed [NOTCH_ESTIMATE_WIDTH-1:0] notch_adapt_estimate_q_q,

    input logic cond_adapt_find_allow,

    output logic                             adapt_notch_track_q,
    output logic                             adapt_notch_settle_q,
    output logic                             adapt_notch_restart_q,
    output logic [    NOTCH_PHASE_WIDTH-1:0] adapt_notch_frequency_q,
    output logic [NOTCH_FREQUENCY_WIDTH-1:0] adapt_host_frequency_q
);

  localparam int PRODUCT_WIDTH = 2 * NOTCH_DATA_WIDTH;
  localparam int PAIR_WIDTH = PRODUCT_WIDTH + 1;
  localparam int CLOCK_LAG_WIDTH = SUM_WIDTH;
  localparam int CLOCK_POWER_WIDTH = PRODUCT_WIDTH + 2;
  localparam int WINDOW_LAG_WIDTH = CLOCK_LAG_WIDTH + NOTCH_WINDOW_LOG2;
  localparam int WINDOW_POWER_WIDTH = CLOCK_POWER_WIDTH + NOTCH_WINDOW_LOG2;
  localparam int MAGNITUDE_WIDTH = WINDOW_LAG_WIDTH;
  localparam int POWER_DROP = 8;
  localparam int THRESHOLD_WIDTH = WINDOW_POWER_WIDTH - POWER_DROP + NOTCH_LEVEL_WIDTH;
  localparam int LENGTH_WIDTH = 5;
  localparam int ANGLE_IN_WIDTH = 16;
  localparam int ANGLE_WIDTH = 16;
  localparam int ANGLE_LATENCY = 20;
  localparam int STEER_WIDTH = NOTCH_STEER_WIDTH;
  localparam int DETECTOR_WIDTH = 2 * STEER_WIDTH;
  localparam int STEP_LIFT = 26;
  localparam int LIFTED_WIDTH = DETECTOR_WIDTH + STEP_LIFT;
  localparam int SHIFT_WIDTH = 6;
  localparam int SETTLE_WIDTH = $clog2(NOTCH_SETTLE_RECORDS);
  localparam int NUM_PAIRS = 4;

  localparam logic [SETTLE_WIDTH-1:0] SETTLE_LAST = SETTLE_WIDTH'(NOTCH_SETTLE_RECORDS - 1);

  typedef struct packed {
    logic signed [NOTCH_DATA_WIDTH-1:0] left;
    logic signed [NOTCH_DATA_WIDTH-1:0] right;
  } operands_t;

  // Bit length of the magnitude, with v = -1 - x for negative x
  function automatic logic [LENGTH_WIDTH-1:0] bit_length(input logic [MAGNITUDE_WIDTH-1:0] value);
    logic [LENGTH_WIDTH-1:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < MAGNITUDE_WIDTH; bit_index++) begin
      if (value[bit_index]) begin
        length = LENGTH_WIDTH'(bit_index + 1);
      end
    end
    return length;
  endfunction

  // Records of the current run
  // A fall of the run level marks every record still in flight as stale, so that a window or a
  // step of an earlier reception never acts on the next one.
  logic [4:1] current_p;
  logic enable_p3;
  logic [4:3] valid_p, track_p;
  logic [4:1] freeze_p;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_p <= '0;
      enable_p3 <= 1'b0;
      valid_p   <= '0;
      track_p   <= '0;
      freeze_p  <= '0;
    end else begin
      current_p <= notch_adapt_run_p0 ? {current_p[3:1], 1'b1} : '0;
      enable_p3 <= notch_adapt_enable_p2;
      valid_p   <= {valid_p[3], notch_adapt_enable_p2 && notch_adapt_valid_p2};
      track_p   <= {track_p[3], notch_adapt_track_p2};
      freeze_p  <= {freeze_p[3:1], notch_adapt_freeze_p0};
    end
  end

  // Pick the operands of the four shared products
  // A tracking record forms the lag product of lanes 1 and 0. A searching record squares lanes 0
  // and 2 instead, because the mixer then forms the lag products of all three lane pairs.
  operands_t [NUM_PAIRS-1:0] operands_p2;

  always_comb begin
    if (notch_adapt_track_p2) begin
      operands_p2[0] = '{left: notch_adapt_sample_p2[1].i, right: notch_adapt_sample_p2[0].i};
      operands_p2[1] = '{left: notch_adapt_sample_p2[1].q, right: notch_adapt_sample_p2[0].q};
      operands_p2[2] = '{left: notch_adapt_sample_p2[1].q, right: notch_adapt_sample_p2[0].i};
      operands_p2[3] = '{left: notch_adapt_sample_p2[1].i, right: notch_adapt_sample_p2[0].q};
    end else begin
      operands_p2[0] = '{left: notch_adapt_sample_p2[0].i, right: notch_adapt_sample_p2[0].i};
      operands_p2[1] = '{left: notch_adapt_sample_p2[0].q, right: notch_adapt_sample_p2[0].q};
      operands_p2[2] = '{left: notch_adapt_sample_p2[2].i, right: notch_adapt_sample_p2[2].i};
      operands_p2[3] = '{left: notch_adapt_sample_p2[2].q, right: notch_adapt_sample_p2[2].q};
    end
  end

  // Like the mixing products, these registers load in every clock.
  logic signed [PRODUCT_WIDTH-1:0] pair_p3[NUM_PAIRS];
  logic signed [PRODUCT_WIDTH-1:0] square_i_p3, square_q_p3;

  always_ff @(posedge clk) begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      pair_p3[pair] <= operands_p2[pair].left * operands_p2[pair].right;
    end
    square_i_p3 <= notch_adapt_sample_p2[1].i * notch_adapt_sample_p2[1].i;
    square_q_p3 <= notch_adapt_sample_p2[1].q * notch_adapt_sample_p2[1].q;
  end

  // Form the lag and power of the clock
  logic signed [PAIR_WIDTH-1:0] lag_i_p4, lag_q_p4;
  logic [CLOCK_POWER_WIDTH-1:0] power_p4;
  logic signed [PAIR_WIDTH-1:0] first_sum_p3;
  logic [PAIR_WIDTH-1:0] second_sum_p3;
  logic [PAIR_WIDTH-1:0] last_power_p4;

  assign first_sum_p3  = PAIR_WIDTH'(pair_p3[0]) + PAIR_WIDTH'(pair_p3[1]);
  assign second_sum_p3 = PAIR_WIDTH'(pair_p3[2]) + PAIR_WIDTH'(pair_p3[3]);

  always_ff @(posedge clk) begin
    if (enable_p3) begin
      lag_i_p4 <= first_sum_p3;
      lag_q_p4 <= PAIR_WIDTH'(pair_p3[2]) - PAIR_WIDTH'(pair_p3[3]);
      last_power_p4 <= second_sum_p3;
      power_p4 <= CLOCK_POWER_WIDTH'(square_i_p3) + CLOCK_POWER_WIDTH'(square_q_p3) +
          (track_p[3] ? '0 : CLOCK_POWER_WIDTH'(first_sum_p3) + CLOCK_POWER_WIDTH'(second_sum_p3));
    end
  end

  // Accumulate the window
  // A window holds records of one kind only, so it restarts where the state changes. A searching
  // window starts from the power of the sample that its first lag product reaches back to, which
  // keeps the lag magnitude at or below the power for every input.
  logic [NOTCH_WINDOW_LOG2-1:0] count_q;
  logic signed [WINDOW_LAG_WIDTH-1:0] lag_i_q, lag_q_q, lag_i_next, lag_q_next;
  logic [WINDOW_POWER_WIDTH-1:0] power_q, power_next;
  logic signed [CLOCK_LAG_WIDTH-1:0] clock_lag_i_p4, clock_lag_q_p4;
  logic track_last_q;
  logic kind_change_p4;
  logic close_p4;
  logic close_p5;

  assign clock_lag_i_p4 = track_p[4] ? CLOCK_LAG_WIDTH'(lag_i_p4) : notch_adapt_sum_i_p4;
  assign clock_lag_q_p4 = track_p[4] ? CLOCK_LAG_WIDTH'(lag_q_p4) : notch_adapt_sum_q_p4;
  assign kind_change_p4 = track_p[4] != track_last_q;
  assign lag_i_next = lag_i_q + WINDOW_LAG_WIDTH'(clock_lag_i_p4);
  assign lag_q_next = lag_q_q + WINDOW_LAG_WIDTH'(clock_lag_q_p4);
  assign power_next = power_q + WINDOW_POWER_WIDTH'(power_p4);
  assign close_p4 = current_p[4] && valid_p[4] && !kind_change_p4 && count_q == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_last_q <= 1'b0;
    end else begin
      track_last_q <= track_p[4];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      lag_i_q <= '0;
      lag_q_q <= '0;
      power_q <= '0;
    end else if (!current_p[4]) begin
      count_q <= '0;
      lag_i_q <= '0;
      lag_q_q <= '0;
      power_q <= '0;
    end else if (kind_change_p4) begin
      count_q <= NOTCH_WINDOW_LOG2'(valid_p[4]);
      lag_i_q <= valid_p[4] ? WINDOW_LAG_WIDTH'(clock_lag_i_p4) : '0;
      lag_q_q <= valid_p[4] ? WINDOW_LAG_WIDTH'(clock_lag_q_p4) : '0;
      power_q <= valid_p[4] ? WINDOW_POWER_WIDTH'(power_p4) : '0;
    end else if (close_p4) begin
      count_q <= '0;
      lag_i_q <= '0;
      lag_q_q <= '0;
      power_q <= track_p[4] ? '0 : WINDOW_POWER_WIDTH'(last_power_p4);
    end else if (valid_p[4]) begin
      count_q <= count_q + 1'b1;
      lag_i_q <= lag_i_next;
      lag_q_q <= lag_q_next;
      power_q <= power_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_p5 <= 1'b0;
    end else begin
      close_p5 <= close_p4 && notch_adapt_run_p0;
    end
  end

  // Hold the sums of the last window
  // They stay unchanged for at least 256 clocks, so the decision stages below read them
  // directly instead of carrying copies.
  logic signed [WINDOW_LAG_WIDTH-1:0] window_lag_i_q, window_lag_q_q;
  logic [WINDOW_POWER_WIDTH-1:0] window_power_q;
  logic window_track_q;
  logic window_freeze_q;

  always_ff @(posedge clk) begin
    if (close_p4) begin
      window_lag_i_q  <= lag_i_next;
      window_lag_q_q  <= lag_q_next;
      window_power_q  <= power_next;
      window_track_q  <= track_p[4];
      window_freeze_q <= freeze_p[4];
    end
  end

  // Magnitude estimate, larger plus half the smaller, and the angle shift
  // The magnitudes are ones' complements, which saves the negations and keeps the estimate
  // within one count of abs().
  logic [MAGNITUDE_WIDTH-1:0] ones_i_p5, ones_q_p5, larger_p5, smaller_p5, magnitude_q;
  logic [LENGTH_WIDTH-1:0] lag_length_p5, angle_shift_p5, angle_shift_q;

  assign ones_i_p5 = MAGNITUDE_WIDTH'(window_lag_i_q ^ (window_lag_i_q >>> (WINDOW_LAG_WIDTH - 1)));
  assign ones_q_p5 = MAGNITUDE_WIDTH'(window_lag_q_q ^ (window_lag_q_q >>> (WINDOW_LAG_WIDTH - 1)));
  assign larger_p5 = ones_i_p5 > ones_q_p5 ? ones_i_p5 : ones_q_p5;
  assign smaller_p5 = ones_i_p5 > ones_q_p5 ? ones_q_p5 : ones_i_p5;

  always_comb begin
    lag_length_p5 = bit_length(ones_i_p5 | ones_q_p5);
    if (lag_length_p5 > LENGTH_WIDTH'(ANGLE_IN_WIDTH - 1)) begin
      angle_shift_p5 = lag_length_p5 - LENGTH_WIDTH'(ANGLE_IN_WIDTH - 1);
    end else begin
      angle_shift_p5 = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (close_p5) begin
      magnitude_q   <= larger_p5 + (smaller_p5 >> 1);
      angle_shift_q <= angle_shift_p5;
    end
  end

  // Multiply the power by the level, one level bit per clock from the top
  // The window leaves 256 clocks for the decision, so a shift-and-add replaces the multiplier.
  localparam int STEP_COUNT_WIDTH = $clog2(NOTCH_LEVEL_WIDTH + 1);
  localparam int LEVEL_INDEX_WIDTH = $clog2(NOTCH_LEVEL_WIDTH);

  logic [NOTCH_LEVEL_WIDTH-1:0] level;
  logic [THRESHOLD_WIDTH-1:0] threshold_q;
  logic [STEP_COUNT_WIDTH-1:0] level_step_q;
  logic deciding_q;
  logic decide;
  mnr_notch_state_t state_q;

  logic [LEVEL_INDEX_WIDTH-1:0] level_index;

  assign level = state_q == NOTCH_TRACK ? cfg.lose_level : cfg.find_level;
  assign level_index = LEVEL_INDEX_WIDTH'(NOTCH_LEVEL_WIDTH - 1) - level_step_q[LEVEL_INDEX_WIDTH-1:0];
  assign decide = deciding_q && level_step_q == STEP_COUNT_WIDTH'(NOTCH_LEVEL_WIDTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deciding_q   <= 1'b0;
      level_step_q <= '0;
    end else if (!notch_adapt_run_p0 || decide) begin
      deciding_q   <= 1'b0;
      level_step_q <= '0;
    end else if (close_p5) begin
      deciding_q   <= 1'b1;
      level_step_q <= '0;
    end else if (deciding_q) begin
      level_step_q <= level_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (close_p5) begin
      threshold_q <= '0;
    end else if (deciding_q && !decide) begin
      threshold_q <= (threshold_q << 1) +
          (level[level_index] ? THRESHOLD_WIDTH'(window_power_q >> POWER_DROP) : '0);
    end
  end

  // Compare and decide on the window
  // A searching window sums the power of three lanes, so its least power is three times that
  // of a tracking window.
  logic tone;
  logic find_decide, lose_decide;
  logic [WINDOW_POWER_WIDTH-1:0] power_min;

  assign power_min = window_track_q ? WINDOW_POWER_WIDTH'(NOTCH_POWER_MIN) :
      WINDOW_POWER_WIDTH'(NUM_LANES * NOTCH_POWER_MIN);
  assign tone = window_power_q >= power_min && magnitude_q >= MAGNITUDE_WIDTH'(threshold_q);
  assign find_decide = decide && state_q == NOTCH_SEARCH && tone && cond_adapt_find_allow;
  assign lose_decide = decide && state_q == NOTCH_TRACK && !tone && !window_freeze_q;

  // Angle of the lag
  // The angle leaves 20 clocks after the find, three more than the CORDIC
  // needs, to keep the documented find latency.
  logic angle_valid;
  logic [ANGLE_WIDTH-1:0] angle;
  // One angle is needed per window of 256 clocks, so busy is never read.
  // verilator lint_off UNUSEDSIGNAL
  logic angle_busy;
  logic angle_tag;
  // verilator lint_on UNUSEDSIGNAL

  mnr_cordic #(
      .IN_WIDTH(ANGLE_IN_WIDTH),
      .LATENCY (ANGLE_LATENCY)
  ) u_angle (
      .clk                (clk),
      .rst_n              (rst_n),
      .client_cordic_flush(!notch_adapt_run_p0),
      .client_cordic_valid(find_decide && notch_adapt_run_p0),
      .client_cordic_i    (ANGLE_IN_WIDTH'(window_lag_i_q >>> angle_shift_q)),
      .client_cordic_q    (ANGLE_IN_WIDTH'(window_lag_q_q >>> angle_shift_q)),
      .client_cordic_tag  (1'b0),
      .cordic_client_busy (angle_busy),
      .cordic_client_valid(angle_valid),
      .cordic_client_angle(angle),
      .cordic_client_tag  (angle_tag)
  );

  // Note a find made under freeze
  // Such a tone has only one window's lag behind its frequency, so the notch steers onto it
  // through the freeze and then asks for a restart of the accumulation.
  logic frozen_find_q;
  logic [SETTLE_WIDTH-1:0] settle_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_find_q <= 1'b0;
    end else if (!notch_adapt_run_p0) begin
      frozen_find_q <= 1'b0;
    end else if (find_decide) begin
      frozen_find_q <= window_freeze_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_notch_settle_q <= 1'b0;
      settle_count_q <= '0;
    end else if (!notch_adapt_run_p0 || lose_decide) begin
      adapt_notch_settle_q <= 1'b0;
      settle_count_q <= '0;
    end else if (angle_valid) begin
      adapt_notch_settle_q <= frozen_find_q;
      settle_count_q <= '0;
    end else if (adapt_notch_settle_q) begin
      adapt_notch_settle_q <= settle_count_q != SETTLE_LAST;
      settle_count_q <= settle_count_q + 1'b1;
    end
  end

  // Ask for the restart once the last settling record was taken under freeze
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_notch_restart_q <= 1'b0;
    end else begin
      adapt_notch_restart_q <= notch_adapt_run_p0 && notch_adapt_freeze_p0 &&
          adapt_notch_settle_q && settle_count_q == SETTLE_LAST && !lose_decide;
    end
  end

  // Phase detector on the estimate, Im(sum conj(estimate))
  logic signed [STEER_WIDTH-1:0] sum_i_p5, sum_q_p5, estimate_i_p5, estimate_q_p5;
  logic steer_p5, steer_p6, steer_p7, steer_p8, steer_p9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steer_p5 <= 1'b0;
      steer_p6 <= 1'b0;
      steer_p7 <= 1'b0;
      steer_p8 <= 1'b0;
      steer_p9 <= 1'b0;
    end else if (!notch_adapt_run_p0) begin
      steer_p5 <= 1'b0;
      steer_p6 <= 1'b0;
      steer_p7 <= 1'b0;
      steer_p8 <= 1'b0;
      steer_p9 <= 1'b0;
    end else begin
      steer_p5 <= notch_adapt_steer_p4 && current_p[4];
      steer_p6 <= steer_p5;
      steer_p7 <= steer_p6;
      steer_p8 <= steer_p7;
      steer_p9 <= steer_p8;
    end
  end

  always_ff @(posedge clk) begin
    if (notch_adapt_steer_p4 && current_p[4]) begin
      sum_i_p5 <= STEER_WIDTH'(notch_adapt_sum_i_p4 >>> NOTCH_SUM_DROP);
      sum_q_p5 <= STEER_WIDTH'(notch_adapt_sum_q_p4 >>> NOTCH_SUM_DROP);
      estimate_i_p5 <= STEER_WIDTH'(notch_adapt_estimate_i_q >>> NOTCH_STEER_SHIFT);
      estimate_q_p5 <= STEER_WIDTH'(notch_adapt_estimate_q_q >>> NOTCH_STEER_SHIFT);
    end
  end

  logic signed [DETECTOR_WIDTH-1:0] cross_qi_p6, cross_iq_p6;
  logic [LENGTH_WIDTH-1:0] estimate_length_p5, estimate_length_p6;

  assign estimate_length_p5 = bit_length(
      MAGNITUDE_WIDTH'(
      STEER_WIDTH'(estimate_i_p5 ^ (estimate_i_p5 >>> (STEER_WIDTH - 1))) |
      STEER_WIDTH'(estimate_q_p5 ^ (estimate_q_p5 >>> (STEER_WIDTH - 1))))
  );

  always_ff @(posedge clk) begin
    if (steer_p5) begin
      cross_qi_p6 <= sum_q_p5 * estimate_i_p5;
      cross_iq_p6 <= sum_i_p5 * estimate_q_p5;
      estimate_length_p6 <= estimate_length_p5;
    end
  end

  logic signed [DETECTOR_WIDTH-1:0] detector_p7;
  logic [SHIFT_WIDTH-1:0] step_shift_p7;

  always_ff @(posedge clk) begin
    if (steer_p6) begin
      detector_p7   <= cross_qi_p6 - cross_iq_p6;
      step_shift_p7 <= SHIFT_WIDTH'({estimate_length_p6, 1'b0}) + SHIFT_WIDTH'(cfg.freq_shift);
    end
  end

  // Scale the step
  // The step keeps the low 32 bits of the shifted detector.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [LIFTED_WIDTH-1:0] step_wide_p7;
  // verilator lint_on UNUSEDSIGNAL
  logic [NOTCH_PHASE_WIDTH-1:0] step_p8, step_p9;

  assign step_wide_p7 = $signed({detector_p7, STEP_LIFT'(0)}) >>> step_shift_p7;

  always_ff @(posedge clk) begin
    if (steer_p7) begin
      step_p8 <= step_wide_p7[NOTCH_PHASE_WIDTH-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (steer_p8) begin
      step_p9 <= step_p8;
    end
  end

  // Frequency word, state and status
  logic [NOTCH_PHASE_WIDTH-1:0] found_frequency;

  assign found_frequency = {angle, (NOTCH_PHASE_WIDTH - ANGLE_WIDTH)'(0)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= NOTCH_SEARCH;
      adapt_notch_frequency_q <= '0;
    end else if (!notch_adapt_run_p0) begin
      state_q <= NOTCH_SEARCH;
      adapt_notch_frequency_q <= '0;
    end else if (angle_valid) begin
      state_q <= NOTCH_TRACK;
      adapt_notch_frequency_q <= found_frequency;
    end else begin
      if (lose_decide) begin
        state_q <= NOTCH_SEARCH;
      end
      if (steer_p9) begin
        adapt_notch_frequency_q <= adapt_notch_frequency_q + step_p9;
      end
    end
  end

  assign adapt_notch_track_q = state_q == NOTCH_TRACK;
  assign adapt_host_frequency_q = adapt_notch_frequency_q[NOTCH_PHASE_WIDTH-1-:NOTCH_FREQUENCY_WIDTH];

endmodule
