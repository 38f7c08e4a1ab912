// Notch tuning, frequency tracking and lose test

module mnr_rx_notch_adapt
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
#(
    localparam int SUM_WIDTH = 18
) (
    input logic clk,
    input logic rst_n,

    // The low-pass shift and the find level are read elsewhere.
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

    input logic                      search_adapt_find_q,
    input logic [NOTCH_FFT_LOG2-1:0] search_adapt_bin_q,

    output mnr_notch_state_t                             adapt_notch_state_q,
    output logic                                         adapt_notch_settle_q,
    output logic                                         adapt_notch_restart_q,
    output logic             [    NOTCH_PHASE_WIDTH-1:0] adapt_notch_frequency_q,
    output logic             [NOTCH_FREQUENCY_WIDTH-1:0] adapt_host_frequency_q
);

  localparam int SQUARE_WIDTH = 2 * NOTCH_DATA_WIDTH;
  localparam int CLOCK_POWER_WIDTH = SQUARE_WIDTH + 3;
  localparam int WINDOW_POWER_WIDTH = CLOCK_POWER_WIDTH + NOTCH_WINDOW_LOG2;
  localparam int THRESHOLD_WIDTH = WINDOW_POWER_WIDTH + NOTCH_LEVEL_WIDTH;
  localparam int TUNE_COUNT_WIDTH = $clog2(NOTCH_TUNE_RECORDS);
  localparam int TUNE_RECORDS = NOTCH_TUNE_GROUPS << NOTCH_TUNE_GROUP_LOG2;
  localparam int GROUP_WIDTH = $clog2(NOTCH_TUNE_GROUPS);
  localparam int GROUP_SUM_WIDTH = SUM_WIDTH + NOTCH_TUNE_GROUP_LOG2;
  localparam int FACTOR_WIDTH = 14;
  localparam int PRODUCT_WIDTH = 2 * FACTOR_WIDTH;
  localparam int LAG_WIDTH = 28;
  localparam int MAGNITUDE_WIDTH = PRODUCT_WIDTH + 1;
  localparam int TONE_WIDTH = MAGNITUDE_WIDTH + 10;
  localparam int LENGTH_WIDTH = 5;
  localparam int ANGLE_IN_WIDTH = 16;
  localparam int ANGLE_WIDTH = 16;
  localparam int ANGLE_LATENCY = 20;
  localparam int SCALE_WIDTH = 14;
  localparam int SCALED_WIDTH = ANGLE_WIDTH + SCALE_WIDTH;
  localparam int BIN_SHIFT = NOTCH_PHASE_WIDTH - NOTCH_FFT_LOG2;
  localparam int STEER_WIDTH = NOTCH_STEER_WIDTH;
  localparam int DETECTOR_WIDTH = 2 * STEER_WIDTH;
  localparam int STEP_LIFT = 26;
  localparam int LIFTED_WIDTH = DETECTOR_WIDTH + STEP_LIFT;
  localparam int SHIFT_WIDTH = 6;
  localparam int SETTLE_WIDTH = $clog2(NOTCH_SETTLE_RECORDS);
  localparam int CLOSE_STAGES = NOTCH_LOSE_RECORDS - 1;

  localparam logic [SETTLE_WIDTH-1:0] SETTLE_LAST = SETTLE_WIDTH'(NOTCH_SETTLE_RECORDS - 1);
  localparam logic [TUNE_COUNT_WIDTH-1:0] TUNE_LAST = TUNE_COUNT_WIDTH'(TUNE_RECORDS - 1);
  localparam logic [TUNE_COUNT_WIDTH-1:0] TRACK_LOAD = TUNE_COUNT_WIDTH'(NOTCH_TUNE_RECORDS - 1);

  typedef struct packed {
    logic signed [GROUP_SUM_WIDTH-1:0] i;
    logic signed [GROUP_SUM_WIDTH-1:0] q;
  } group_sum_t;

  typedef struct packed {
    logic signed [NOTCH_TUNE_WIDTH-1:0] i;
    logic signed [NOTCH_TUNE_WIDTH-1:0] q;
  } group_value_t;

  // Bit length of a ones' complement magnitude
  function automatic logic [LENGTH_WIDTH-1:0] bit_length(input logic [LAG_WIDTH-1:0] value);
    logic [LENGTH_WIDTH-1:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < LAG_WIDTH; bit_index++) begin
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
  mnr_notch_state_t state_q;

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

  // Count the records of the tuning
  logic [TUNE_COUNT_WIDTH-1:0] tune_count_q;
  logic tune_record_p0, find, track_load;

  assign find = notch_adapt_run_p0 && search_adapt_find_q && state_q == NOTCH_SEARCH;
  assign track_load = notch_adapt_run_p0 && state_q == NOTCH_TUNE && tune_count_q == TRACK_LOAD;
  assign tune_record_p0 = notch_adapt_run_p0 && state_q == NOTCH_TUNE && tune_count_q <= TUNE_LAST;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tune_count_q <= '0;
    end else if (!notch_adapt_run_p0 || find) begin
      tune_count_q <= '0;
    end else if (state_q == NOTCH_TUNE) begin
      tune_count_q <= tune_count_q + 1'b1;
    end
  end

  // Carry the tuning records to the lane sum
  logic [4:1] tune_p, group_first_p, group_last_p;
  logic [GROUP_WIDTH-1:0] group_p[4:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tune_p <= '0;
    end else if (!notch_adapt_run_p0) begin
      tune_p <= '0;
    end else begin
      tune_p <= {tune_p[3:1], tune_record_p0};
    end
  end

  always_ff @(posedge clk) begin
    group_first_p[1] <= tune_count_q[NOTCH_TUNE_GROUP_LOG2-1:0] == '0;
    group_last_p[1] <= tune_count_q[NOTCH_TUNE_GROUP_LOG2-1:0] == '1;
    group_p[1] <= tune_count_q[NOTCH_TUNE_GROUP_LOG2+:GROUP_WIDTH];
    for (int stage = 2; stage <= 4; stage++) begin
      group_first_p[stage] <= group_first_p[stage-1];
      group_last_p[stage] <= group_last_p[stage-1];
      group_p[stage] <= group_p[stage-1];
    end
  end

  // Sum the lane sums of each group of tuning records
  group_sum_t group_sum_q;
  logic signed [SUM_WIDTH-1:0] taken_i_p4, taken_q_p4;

  assign taken_i_p4 = valid_p[4] ? notch_adapt_sum_i_p4 : '0;
  assign taken_q_p4 = valid_p[4] ? notch_adapt_sum_q_p4 : '0;

  always_ff @(posedge clk) begin
    if (tune_p[4]) begin
      group_sum_q.i <= (group_first_p[4] ? '0 : group_sum_q.i) + GROUP_SUM_WIDTH'(taken_i_p4);
      group_sum_q.q <= (group_first_p[4] ? '0 : group_sum_q.q) + GROUP_SUM_WIDTH'(taken_q_p4);
    end
  end

  // Step the lag products of the tuning, two products per clock
  logic [8:5] lag_p;
  logic [GROUP_WIDTH-1:0] lag_group_p[8:5];
  group_value_t current_value_q, previous_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_p <= '0;
    end else if (!notch_adapt_run_p0) begin
      lag_p <= '0;
    end else begin
      lag_p <= {lag_p[7:5], tune_p[4] && group_last_p[4]};
    end
  end

  always_ff @(posedge clk) begin
    lag_group_p[5] <= group_p[4];
    for (int stage = 6; stage <= 8; stage++) begin
      lag_group_p[stage] <= lag_group_p[stage-1];
    end
    if (lag_p[5]) begin
      current_value_q.i <= NOTCH_TUNE_WIDTH'(group_sum_q.i >>> NOTCH_TUNE_DROP);
      current_value_q.q <= NOTCH_TUNE_WIDTH'(group_sum_q.q >>> NOTCH_TUNE_DROP);
    end
    if (lag_p[7]) begin
      previous_value_q <= current_value_q;
    end
  end

  // Share two multipliers between the tuning lag and the lose test
  logic close_p5;
  logic signed [FACTOR_WIDTH-1:0] factor_a[2], factor_b[2];
  logic signed [PRODUCT_WIDTH-1:0] product_q[2];
  logic signed [FACTOR_WIDTH-1:0] lose_i_p5, lose_q_p5;

  assign lose_i_p5 = FACTOR_WIDTH'(notch_adapt_estimate_i_q >>> NOTCH_LOSE_SHIFT);
  assign lose_q_p5 = FACTOR_WIDTH'(notch_adapt_estimate_q_q >>> NOTCH_LOSE_SHIFT);

  always_comb begin
    if (close_p5) begin
      factor_a = '{lose_i_p5, lose_q_p5};
      factor_b = '{lose_i_p5, lose_q_p5};
    end else if (lag_p[6]) begin
      factor_a = '{FACTOR_WIDTH'(current_value_q.i), FACTOR_WIDTH'(current_value_q.q)};
      factor_b = '{FACTOR_WIDTH'(previous_value_q.i), FACTOR_WIDTH'(previous_value_q.q)};
    end else begin
      factor_a = '{FACTOR_WIDTH'(current_value_q.q), FACTOR_WIDTH'(current_value_q.i)};
      factor_b = '{FACTOR_WIDTH'(previous_value_q.i), FACTOR_WIDTH'(previous_value_q.q)};
    end
  end

  always_ff @(posedge clk) begin
    if (close_p5 || lag_p[6] || lag_p[7]) begin
      for (int index = 0; index < 2; index++) begin
        product_q[index] <= PRODUCT_WIDTH'(factor_a[index]) * PRODUCT_WIDTH'(factor_b[index]);
      end
    end
  end

  // Sum the lag of successive groups
  logic signed [LAG_WIDTH-1:0] lag_i_q, lag_q_q;

  always_ff @(posedge clk) begin
    if (find) begin
      lag_i_q <= '0;
      lag_q_q <= '0;
    end else begin
      if (lag_p[7] && lag_group_p[7] != '0) begin
        lag_i_q <= lag_i_q + LAG_WIDTH'(product_q[0]) + LAG_WIDTH'(product_q[1]);
      end
      if (lag_p[8] && lag_group_p[8] != '0) begin
        lag_q_q <= lag_q_q + LAG_WIDTH'(product_q[0]) - LAG_WIDTH'(product_q[1]);
      end
    end
  end

  // Scale the lag for the angle after the last group
  logic last_lag_p9, angle_request_q;
  logic signed [ANGLE_IN_WIDTH-1:0] angle_in_i_q, angle_in_q_q;
  logic [LAG_WIDTH-1:0] ones_i, ones_q;
  logic [LENGTH_WIDTH-1:0] lag_length, angle_shift;

  assign ones_i = LAG_WIDTH'(lag_i_q ^ (lag_i_q >>> (LAG_WIDTH - 1)));
  assign ones_q = LAG_WIDTH'(lag_q_q ^ (lag_q_q >>> (LAG_WIDTH - 1)));
  assign lag_length = bit_length(ones_i | ones_q);
  assign angle_shift = lag_length > LENGTH_WIDTH'(ANGLE_IN_WIDTH - 1) ?
      lag_length - LENGTH_WIDTH'(ANGLE_IN_WIDTH - 1) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_lag_p9 <= 1'b0;
      angle_request_q <= 1'b0;
    end else begin
      last_lag_p9 <= notch_adapt_run_p0 && lag_p[8] &&
          lag_group_p[8] == GROUP_WIDTH'(NOTCH_TUNE_GROUPS - 1);
      angle_request_q <= notch_adapt_run_p0 && last_lag_p9;
    end
  end

  always_ff @(posedge clk) begin
    if (last_lag_p9) begin
      angle_in_i_q <= ANGLE_IN_WIDTH'(lag_i_q >>> angle_shift);
      angle_in_q_q <= ANGLE_IN_WIDTH'(lag_q_q >>> angle_shift);
    end
  end

  // Angle of the lag, the phase advance over one group
  logic angle_valid;
  logic [ANGLE_WIDTH-1:0] angle;
  // One angle is needed per tuning, so busy is never read.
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
      .client_cordic_valid(angle_request_q && notch_adapt_run_p0),
      .client_cordic_i    (angle_in_i_q),
      .client_cordic_q    (angle_in_q_q),
      .client_cordic_tag  (1'b0),
      .cordic_client_busy (angle_busy),
      .cordic_client_valid(angle_valid),
      .cordic_client_angle(angle),
      .cordic_client_tag  (angle_tag)
  );

  // Turn the angle over 24 samples into the offset per sample
  // 10923 / 4 stands for 2^16 / 24, which leaves no divide on the path.
  logic signed [SCALED_WIDTH-1:0] scaled_q;
  logic scaled_valid_q;
  logic [NOTCH_FFT_LOG2-1:0] bin_q;
  logic [NOTCH_PHASE_WIDTH-1:0] tuned_frequency_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scaled_valid_q <= 1'b0;
    end else begin
      scaled_valid_q <= angle_valid && notch_adapt_run_p0;
    end
  end

  always_ff @(posedge clk) begin
    if (find) begin
      bin_q <= search_adapt_bin_q;
    end
    if (angle_valid) begin
      scaled_q <= SCALED_WIDTH'($signed(angle)) * SCALED_WIDTH'(NOTCH_TUNE_SCALE);
    end
    if (scaled_valid_q) begin
      tuned_frequency_q <= {bin_q, BIN_SHIFT'(0)} +
          NOTCH_PHASE_WIDTH'(scaled_q >>> NOTCH_TUNE_SCALE_SHIFT);
    end
  end

  // Note the freeze of the last tuning record
  // A tone found under freeze steers through the freeze and then asks for a restart.
  logic frozen_find_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_find_q <= 1'b0;
    end else if (!notch_adapt_run_p0) begin
      frozen_find_q <= 1'b0;
    end else if (state_q == NOTCH_TUNE && tune_count_q == TUNE_LAST) begin
      frozen_find_q <= notch_adapt_freeze_p0;
    end
  end

  // Square the three lanes of a tracking record
  logic [SQUARE_WIDTH-1:0] square_p3[2*NUM_LANES];
  logic [CLOCK_POWER_WIDTH-1:0] power_p4;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      square_p3[2*lane] <= SQUARE_WIDTH'(SQUARE_WIDTH'(notch_adapt_sample_p2[lane].i) *
          SQUARE_WIDTH'(notch_adapt_sample_p2[lane].i));
      square_p3[2*lane+1] <= SQUARE_WIDTH'(SQUARE_WIDTH'(notch_adapt_sample_p2[lane].q) *
          SQUARE_WIDTH'(notch_adapt_sample_p2[lane].q));
    end
  end

  always_ff @(posedge clk) begin
    if (enable_p3) begin
      power_p4 <= CLOCK_POWER_WIDTH'(square_p3[0]) + CLOCK_POWER_WIDTH'(square_p3[1]) +
          CLOCK_POWER_WIDTH'(square_p3[2]) + CLOCK_POWER_WIDTH'(square_p3[3]) +
          CLOCK_POWER_WIDTH'(square_p3[4]) + CLOCK_POWER_WIDTH'(square_p3[5]);
    end
  end

  // Accumulate the tracking window
  logic [NOTCH_WINDOW_LOG2-1:0] count_q;
  logic [WINDOW_POWER_WIDTH-1:0] power_q, power_next, window_power_q;
  logic counted_p4, close_p4;
  logic window_freeze_q;

  assign counted_p4 = current_p[4] && valid_p[4] && track_p[4];
  assign close_p4   = counted_p4 && count_q == '1;
  assign power_next = power_q + WINDOW_POWER_WIDTH'(power_p4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      power_q <= '0;
    end else if (!current_p[4] || !track_p[4] || close_p4) begin
      count_q <= '0;
      power_q <= '0;
    end else if (counted_p4) begin
      count_q <= count_q + 1'b1;
      power_q <= power_next;
    end
  end

  always_ff @(posedge clk) begin
    if (close_p4) begin
      window_power_q  <= power_next;
      window_freeze_q <= freeze_p[4];
    end
  end

  // Carry the closing record through the lose test
  logic [NOTCH_LOSE_RECORDS-1:5] close_p;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_p <= '0;
    end else if (!notch_adapt_run_p0) begin
      close_p <= '0;
    end else begin
      close_p <= {close_p[NOTCH_LOSE_RECORDS-2:5], close_p4};
    end
  end

  assign close_p5 = close_p[5];

  // Power of the estimate against the window power
  // The threshold NOTCH_LOSE times the power is formed by shift and add, one level bit per clock.
  localparam int LEVEL_INDEX_WIDTH = $clog2(NOTCH_LEVEL_WIDTH);

  logic [TONE_WIDTH-1:0] tone_power_q;
  logic [THRESHOLD_WIDTH-1:0] threshold_q;
  logic [LEVEL_INDEX_WIDTH-1:0] level_index_q;
  logic leveling_q;

  always_ff @(posedge clk) begin
    if (close_p[7]) begin
      tone_power_q <= (TONE_WIDTH'(MAGNITUDE_WIDTH'(product_q[0]) + MAGNITUDE_WIDTH'(product_q[1]))
          << 9) + (TONE_WIDTH'(MAGNITUDE_WIDTH'(product_q[0]) + MAGNITUDE_WIDTH'(product_q[1])) << 8);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leveling_q <= 1'b0;
      level_index_q <= '0;
    end else if (close_p5) begin
      leveling_q <= 1'b1;
      level_index_q <= LEVEL_INDEX_WIDTH'(NOTCH_LEVEL_WIDTH - 1);
    end else if (leveling_q) begin
      leveling_q <= level_index_q != '0;
      level_index_q <= level_index_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (close_p5) begin
      threshold_q <= '0;
    end else if (leveling_q) begin
      threshold_q <= (threshold_q << 1) +
          (cfg.lose_level[level_index_q] ? THRESHOLD_WIDTH'(window_power_q) : '0);
    end
  end

  logic tone, lose_decide;

  assign tone = window_power_q >= WINDOW_POWER_WIDTH'(NOTCH_TRACK_POWER_MIN) &&
      TONE_WIDTH'(tone_power_q) >= TONE_WIDTH'(threshold_q);
  assign lose_decide = notch_adapt_run_p0 && close_p[CLOSE_STAGES] && state_q == NOTCH_TRACK &&
      !tone && !window_freeze_q;

  // Settle after a find under freeze
  logic [SETTLE_WIDTH-1:0] settle_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_notch_settle_q <= 1'b0;
      settle_count_q <= '0;
    end else if (!notch_adapt_run_p0 || lose_decide) begin
      adapt_notch_settle_q <= 1'b0;
      settle_count_q <= '0;
    end else if (track_load) begin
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
  logic [STEER_WIDTH-1:0] steer_ones_p5;
  logic [LENGTH_WIDTH-1:0] estimate_length_p5, estimate_length_p6;

  assign steer_ones_p5 = STEER_WIDTH'(estimate_i_p5 ^ (estimate_i_p5 >>> (STEER_WIDTH - 1))) |
      STEER_WIDTH'(estimate_q_p5 ^ (estimate_q_p5 >>> (STEER_WIDTH - 1)));
  assign estimate_length_p5 = bit_length(LAG_WIDTH'(steer_ones_p5));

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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= NOTCH_SEARCH;
      adapt_notch_frequency_q <= '0;
    end else if (!notch_adapt_run_p0) begin
      state_q <= NOTCH_SEARCH;
      adapt_notch_frequency_q <= '0;
    end else if (find) begin
      state_q <= NOTCH_TUNE;
      adapt_notch_frequency_q <= {search_adapt_bin_q, BIN_SHIFT'(0)};
    end else if (track_load) begin
      state_q <= NOTCH_TRACK;
      adapt_notch_frequency_q <= tuned_frequency_q;
    end else begin
      if (lose_decide) begin
        state_q <= NOTCH_SEARCH;
      end
      if (steer_p9) begin
        adapt_notch_frequency_q <= adapt_notch_frequency_q + step_p9;
      end
    end
  end

  assign adapt_notch_state_q = state_q;
  assign adapt_host_frequency_q = adapt_notch_frequency_q[NOTCH_PHASE_WIDTH-1-:NOTCH_FREQUENCY_WIDTH];

endmodule
