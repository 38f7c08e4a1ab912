// Notch search and frequency tracking

module mnr_rx_notch_adapt
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
#(
    localparam int SUM_WIDTH = 17
) (
    input logic clk,
    input logic rst_n,

    // The low-pass shift is read by the datapath only.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_notch_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    input logic                notch_adapt_run_p0,
    input logic                notch_adapt_enable_p1,
    input logic                notch_adapt_valid_p1,
    input mnr_notch_iq_t [1:0] notch_adapt_sample_p1,
    input logic                notch_adapt_freeze_p1,

    input logic                                   notch_adapt_steer_p4,
    input logic signed [           SUM_WIDTH-1:0] notch_adapt_sum_i_p4,
    input logic signed [           SUM_WIDTH-1:0] notch_adapt_sum_q_p4,
    input logic signed [NOTCH_ESTIMATE_WIDTH-1:0] notch_adapt_estimate_i_q,
    input logic signed [NOTCH_ESTIMATE_WIDTH-1:0] notch_adapt_estimate_q_q,

    input logic cond_adapt_find_allow,

    output logic                             adapt_notch_track_q,
    output logic [    NOTCH_PHASE_WIDTH-1:0] adapt_notch_frequency_q,
    output logic [    NOTCH_PHASE_WIDTH-1:0] adapt_notch_frequency_triple_q,
    output logic [NOTCH_FREQUENCY_WIDTH-1:0] adapt_host_frequency_q
);

  localparam int LAG_PRODUCT_WIDTH = 2 * NOTCH_DATA_WIDTH;
  localparam int CLOCK_LAG_WIDTH = LAG_PRODUCT_WIDTH + 1;
  localparam int CLOCK_POWER_WIDTH = LAG_PRODUCT_WIDTH;
  localparam int WINDOW_LAG_WIDTH = CLOCK_LAG_WIDTH + NOTCH_WINDOW_LOG2;
  localparam int WINDOW_POWER_WIDTH = CLOCK_POWER_WIDTH + NOTCH_WINDOW_LOG2;
  localparam int MAGNITUDE_WIDTH = WINDOW_LAG_WIDTH;
  localparam int POWER_DROP = 8;
  localparam int THRESHOLD_WIDTH = WINDOW_POWER_WIDTH - POWER_DROP + NOTCH_LEVEL_WIDTH;
  localparam int LENGTH_WIDTH = 5;
  localparam int ANGLE_IN_WIDTH = 16;
  localparam int ANGLE_WIDTH = 16;
  localparam int STEER_WIDTH = NOTCH_STEER_WIDTH;
  localparam int DETECTOR_WIDTH = 2 * STEER_WIDTH;
  localparam int STEP_LIFT = 26;
  localparam int LIFTED_WIDTH = DETECTOR_WIDTH + STEP_LIFT;
  localparam int SHIFT_WIDTH = 6;
  localparam int SUM_DROP = SUM_WIDTH - STEER_WIDTH;

  typedef struct packed {
    logic signed [LAG_PRODUCT_WIDTH-1:0] ii;
    logic signed [LAG_PRODUCT_WIDTH-1:0] qq;
    logic signed [LAG_PRODUCT_WIDTH-1:0] qi;
    logic signed [LAG_PRODUCT_WIDTH-1:0] iq;
    logic signed [LAG_PRODUCT_WIDTH-1:0] square_i;
    logic signed [LAG_PRODUCT_WIDTH-1:0] square_q;
  } lane_products_t;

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
  logic [7:1] current_p;
  logic enable_p2;
  logic [3:2] valid_p;
  logic [7:2] freeze_p;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_p <= '0;
      enable_p2 <= 1'b0;
      valid_p   <= '0;
      freeze_p  <= '0;
    end else begin
      current_p <= notch_adapt_run_p0 ? {current_p[6:1], 1'b1} : '0;
      enable_p2 <= notch_adapt_enable_p1;
      valid_p   <= {valid_p[2], notch_adapt_enable_p1 && notch_adapt_valid_p1};
      freeze_p  <= {freeze_p[6:2], notch_adapt_freeze_p1};
    end
  end

  // Lag-1 product of lanes 1 and 0, and the power of lane 1
  lane_products_t products_p2;

  // Like the mixing products, these registers load in every clock.
  always_ff @(posedge clk) begin
    products_p2.ii <= notch_adapt_sample_p1[1].i * notch_adapt_sample_p1[0].i;
    products_p2.qq <= notch_adapt_sample_p1[1].q * notch_adapt_sample_p1[0].q;
    products_p2.qi <= notch_adapt_sample_p1[1].q * notch_adapt_sample_p1[0].i;
    products_p2.iq <= notch_adapt_sample_p1[1].i * notch_adapt_sample_p1[0].q;
    products_p2.square_i <= notch_adapt_sample_p1[1].i * notch_adapt_sample_p1[1].i;
    products_p2.square_q <= notch_adapt_sample_p1[1].q * notch_adapt_sample_p1[1].q;
  end

  // Form the lag and power of the clock
  logic signed [CLOCK_LAG_WIDTH-1:0] lag_i_p3, lag_q_p3;
  logic [CLOCK_POWER_WIDTH-1:0] power_p3;

  always_ff @(posedge clk) begin
    if (enable_p2) begin
      lag_i_p3 <= CLOCK_LAG_WIDTH'(products_p2.ii) + CLOCK_LAG_WIDTH'(products_p2.qq);
      lag_q_p3 <= CLOCK_LAG_WIDTH'(products_p2.qi) - CLOCK_LAG_WIDTH'(products_p2.iq);
      power_p3 <= CLOCK_POWER_WIDTH'(products_p2.square_i) +
          CLOCK_POWER_WIDTH'(products_p2.square_q);
    end
  end

  // Accumulate the window
  logic [NOTCH_WINDOW_LOG2-1:0] count_q;
  logic signed [WINDOW_LAG_WIDTH-1:0] lag_i_q, lag_q_q, lag_i_next, lag_q_next;
  logic [WINDOW_POWER_WIDTH-1:0] power_q, power_next;
  logic close_p3;
  logic close_p4;

  assign lag_i_next = lag_i_q + WINDOW_LAG_WIDTH'(lag_i_p3);
  assign lag_q_next = lag_q_q + WINDOW_LAG_WIDTH'(lag_q_p3);
  assign power_next = power_q + WINDOW_POWER_WIDTH'(power_p3);
  assign close_p3   = current_p[3] && valid_p[3] && count_q == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      lag_i_q <= '0;
      lag_q_q <= '0;
      power_q <= '0;
    end else if (!current_p[3] || close_p3) begin
      count_q <= '0;
      lag_i_q <= '0;
      lag_q_q <= '0;
      power_q <= '0;
    end else if (valid_p[3]) begin
      count_q <= count_q + 1'b1;
      lag_i_q <= lag_i_next;
      lag_q_q <= lag_q_next;
      power_q <= power_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_p4 <= 1'b0;
    end else begin
      close_p4 <= close_p3 && notch_adapt_run_p0;
    end
  end

  // Hold the sums of the last window
  // They stay unchanged for at least 256 clocks, so the decision stages below read them
  // directly instead of carrying copies.
  logic signed [WINDOW_LAG_WIDTH-1:0] window_lag_i_q, window_lag_q_q;
  logic [WINDOW_POWER_WIDTH-1:0] window_power_q;

  always_ff @(posedge clk) begin
    if (close_p3) begin
      window_lag_i_q <= lag_i_next;
      window_lag_q_q <= lag_q_next;
      window_power_q <= power_next;
    end
  end

  // Magnitudes and the shift that brings the lag into the angle input
  logic [MAGNITUDE_WIDTH-1:0] abs_i_p5, abs_q_p5;
  logic [LENGTH_WIDTH-1:0] lag_length_p4, angle_shift_p4, angle_shift_p5;
  logic close_p5;

  always_comb begin
    lag_length_p4 = bit_length((window_lag_i_q ^ (window_lag_i_q >>> (WINDOW_LAG_WIDTH - 1))) |
        (window_lag_q_q ^ (window_lag_q_q >>> (WINDOW_LAG_WIDTH - 1))));
    if (lag_length_p4 > LENGTH_WIDTH'(ANGLE_IN_WIDTH - 1)) begin
      angle_shift_p4 = lag_length_p4 - LENGTH_WIDTH'(ANGLE_IN_WIDTH - 1);
    end else begin
      angle_shift_p4 = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_p5 <= 1'b0;
    end else begin
      close_p5 <= close_p4 && notch_adapt_run_p0;
    end
  end

  always_ff @(posedge clk) begin
    if (close_p4) begin
      abs_i_p5 <= window_lag_i_q < 0 ? MAGNITUDE_WIDTH'(-window_lag_i_q) :
          MAGNITUDE_WIDTH'(window_lag_i_q);
      abs_q_p5 <= window_lag_q_q < 0 ? MAGNITUDE_WIDTH'(-window_lag_q_q) :
          MAGNITUDE_WIDTH'(window_lag_q_q);
      angle_shift_p5 <= angle_shift_p4;
    end
  end

  // Magnitude estimate, larger plus half the smaller, and the level times the power
  logic [MAGNITUDE_WIDTH-1:0] larger_p5, smaller_p5, magnitude_p6;
  logic [THRESHOLD_WIDTH-1:0] threshold_p6;
  logic enough_p6;
  logic close_p6;
  logic [NOTCH_LEVEL_WIDTH-1:0] level;
  mnr_notch_state_t state_q;

  assign larger_p5 = abs_i_p5 > abs_q_p5 ? abs_i_p5 : abs_q_p5;
  assign smaller_p5 = abs_i_p5 > abs_q_p5 ? abs_q_p5 : abs_i_p5;
  assign level = state_q == NOTCH_TRACK ? cfg.lose_level : cfg.find_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_p6 <= 1'b0;
    end else begin
      close_p6 <= close_p5 && notch_adapt_run_p0;
    end
  end

  always_ff @(posedge clk) begin
    if (close_p5) begin
      magnitude_p6 <= larger_p5 + (smaller_p5 >> 1);
      threshold_p6 <= THRESHOLD_WIDTH'(window_power_q >> POWER_DROP) * THRESHOLD_WIDTH'(level);
      enough_p6 <= window_power_q >= WINDOW_POWER_WIDTH'(NOTCH_POWER_MIN);
    end
  end

  // Compare
  logic tone_p7;
  logic close_p7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_p7 <= 1'b0;
    end else begin
      close_p7 <= close_p6 && notch_adapt_run_p0;
    end
  end

  always_ff @(posedge clk) begin
    if (close_p6) begin
      tone_p7 <= enough_p6 && magnitude_p6 >= MAGNITUDE_WIDTH'(threshold_p6);
    end
  end

  // Decide on the window
  logic find_p7, lose_p7;
  logic find_p8;
  logic signed [ANGLE_IN_WIDTH-1:0] angle_i_p8, angle_q_p8;

  assign find_p7 = close_p7 && current_p[7] && state_q == NOTCH_SEARCH && tone_p7 &&
      cond_adapt_find_allow;
  assign lose_p7 = close_p7 && current_p[7] && state_q == NOTCH_TRACK && !tone_p7 && !freeze_p[7];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      find_p8 <= 1'b0;
    end else begin
      find_p8 <= find_p7 && notch_adapt_run_p0;
    end
  end

  always_ff @(posedge clk) begin
    if (find_p7) begin
      angle_i_p8 <= ANGLE_IN_WIDTH'(window_lag_i_q >>> angle_shift_p5);
      angle_q_p8 <= ANGLE_IN_WIDTH'(window_lag_q_q >>> angle_shift_p5);
    end
  end

  // Angle of the lag
  logic angle_valid;
  logic [ANGLE_WIDTH-1:0] angle;

  mnr_rx_notch_angle #(
      .IN_WIDTH(ANGLE_IN_WIDTH)
  ) u_angle (
      .clk              (clk),
      .rst_n            (rst_n),
      .adapt_angle_flush(!notch_adapt_run_p0),
      .adapt_angle_valid(find_p8),
      .adapt_angle_i    (angle_i_p8),
      .adapt_angle_q    (angle_q_p8),
      .angle_adapt_valid(angle_valid),
      .angle_adapt_angle(angle)
  );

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
      sum_i_p5 <= STEER_WIDTH'(notch_adapt_sum_i_p4 >>> SUM_DROP);
      sum_q_p5 <= STEER_WIDTH'(notch_adapt_sum_q_p4 >>> SUM_DROP);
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

  // Scale the step and form its triple
  // The step keeps the low 32 bits of the shifted detector.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [LIFTED_WIDTH-1:0] step_wide_p7;
  // verilator lint_on UNUSEDSIGNAL
  logic [NOTCH_PHASE_WIDTH-1:0] step_p8, step_p9, step_triple_p9;

  assign step_wide_p7 = $signed({detector_p7, STEP_LIFT'(0)}) >>> step_shift_p7;

  always_ff @(posedge clk) begin
    if (steer_p7) begin
      step_p8 <= step_wide_p7[NOTCH_PHASE_WIDTH-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (steer_p8) begin
      step_p9 <= step_p8;
      step_triple_p9 <= step_p8 + (step_p8 << 1);
    end
  end

  // Frequency word, state and status
  logic [NOTCH_PHASE_WIDTH-1:0] found_frequency;

  assign found_frequency = {angle, (NOTCH_PHASE_WIDTH - ANGLE_WIDTH)'(0)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= NOTCH_SEARCH;
      adapt_notch_frequency_q <= '0;
      adapt_notch_frequency_triple_q <= '0;
    end else if (!notch_adapt_run_p0) begin
      state_q <= NOTCH_SEARCH;
      adapt_notch_frequency_q <= '0;
      adapt_notch_frequency_triple_q <= '0;
    end else if (angle_valid) begin
      state_q <= NOTCH_TRACK;
      adapt_notch_frequency_q <= found_frequency;
      adapt_notch_frequency_triple_q <= found_frequency + (found_frequency << 1);
    end else begin
      if (lose_p7) begin
        state_q <= NOTCH_SEARCH;
      end
      if (steer_p9) begin
        adapt_notch_frequency_q <= adapt_notch_frequency_q + step_p9;
        adapt_notch_frequency_triple_q <= adapt_notch_frequency_triple_q + step_triple_p9;
      end
    end
  end

  assign adapt_notch_track_q = state_q == NOTCH_TRACK;
  assign adapt_host_frequency_q = adapt_notch_frequency_q[NOTCH_PHASE_WIDTH-1-:NOTCH_FREQUENCY_WIDTH];

endmodule
