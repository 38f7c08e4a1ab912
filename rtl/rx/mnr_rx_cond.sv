// Receive conditioning

module mnr_rx_cond
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
#(
    parameter int POWER_WIDTH = 32,
    parameter int CLIP_COUNT_WIDTH = 17,
    parameter int NOTCHES = NOTCHES_PER_ANTENNA
) (
    input logic clk,
    input logic rst_n,

    // Each unit reads only its own fields of the configuration.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    input logic                     ctl_cond_enable_p0,
    input logic                     ctl_cond_notch_freeze,
    input logic                     rf_cond_settle_p0,
    input mnr_iq8_t [NUM_LANES-1:0] adc_cond_sample_p0,

    output mnr_lanes_t cond_derot_lanes_p19,

    output mnr_notch_status_t [NOTCHES-1:0] cond_host_notch_status_q,
    output logic                            cond_agc_notch_restart_q,

    output logic                        cond_agc_window_done_q,
    output logic                        cond_agc_window_settle_q,
    output logic [     POWER_WIDTH-1:0] cond_agc_power_q,
    output logic [CLIP_COUNT_WIDTH-1:0] cond_agc_clip_count_q
);

  localparam int LANE_SUM_WIDTH = ADC_WIDTH + 2;
  localparam int DC_WIDTH = 24;
  localparam int DC_FRACTION = 16;
  localparam int DC_WIDE_WIDTH = DC_WIDTH + 3;
  localparam int CENTERED_WIDTH = ADC_WIDTH + 1;
  localparam int MAGNITUDE_WIDTH = CENTERED_WIDTH + 1;
  localparam int HOLD_WIDTH = 8;
  localparam int LANE_POWER_WIDTH = 2 * SAMPLE_WIDTH;
  localparam int CLOCK_POWER_WIDTH = LANE_POWER_WIDTH + 2;
  localparam int WINDOW_WIDTH = 15;
  localparam int LANE_COUNT_WIDTH = 2;

  localparam logic signed [ADC_WIDTH-1:0] RAW_MAX = ADC_WIDTH'(2 ** (ADC_WIDTH - 1) - 1);
  localparam logic signed [ADC_WIDTH-1:0] RAW_MIN = ADC_WIDTH'(-(2 ** (ADC_WIDTH - 1)));
  localparam logic signed [DC_WIDE_WIDTH-1:0] DC_MAX = DC_WIDE_WIDTH'(2 ** (DC_WIDTH - 1) - 1);
  localparam logic signed [DC_WIDE_WIDTH-1:0] DC_MIN = -DC_WIDE_WIDTH'(2 ** (DC_WIDTH - 1));
  localparam logic signed [CENTERED_WIDTH-1:0] SAMPLE_MAX = CENTERED_WIDTH'(2 ** (SAMPLE_WIDTH - 1) - 1);
  localparam logic signed [CENTERED_WIDTH-1:0] SAMPLE_MIN = -SAMPLE_MAX;

  typedef struct packed {
    logic signed [CENTERED_WIDTH-1:0] i;
    logic signed [CENTERED_WIDTH-1:0] q;
  } centered_t;

  // Enable and valid pipeline
  logic enable_p1, enable_p2, enable_p3, enable_p4, enable_p5, enable_p6;
  logic valid_p1, valid_p2, valid_p3, valid_p4, valid_p5, valid_p6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_p1 <= 1'b0;
      enable_p2 <= 1'b0;
      enable_p3 <= 1'b0;
      enable_p4 <= 1'b0;
      enable_p5 <= 1'b0;
      enable_p6 <= 1'b0;
      valid_p1  <= 1'b0;
      valid_p2  <= 1'b0;
      valid_p3  <= 1'b0;
      valid_p4  <= 1'b0;
      valid_p5  <= 1'b0;
      valid_p6  <= 1'b0;
    end else begin
      enable_p1 <= ctl_cond_enable_p0;
      enable_p2 <= enable_p1;
      enable_p3 <= enable_p2;
      enable_p4 <= enable_p3;
      enable_p5 <= enable_p4;
      enable_p6 <= enable_p5;
      valid_p1  <= ctl_cond_enable_p0 && !rf_cond_settle_p0;
      valid_p2  <= valid_p1;
      valid_p3  <= valid_p2;
      valid_p4  <= valid_p3;
      valid_p5  <= valid_p4;
      valid_p6  <= valid_p5;
    end
  end

  // Register the ADC samples
  mnr_iq8_t [NUM_LANES-1:0] raw_p1;

  always_ff @(posedge clk) begin
    if (ctl_cond_enable_p0) begin
      raw_p1 <= adc_cond_sample_p0;
    end
  end

  // Clip flags and lane sums
  logic [NUM_LANES-1:0] clip_p1;
  logic signed [LANE_SUM_WIDTH-1:0] lane_sum_i_p1, lane_sum_q_p1;
  logic signed [DC_WIDE_WIDTH-1:0] dc_input_i_p1, dc_input_q_p1;

  always_comb begin
    lane_sum_i_p1 = '0;
    lane_sum_q_p1 = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      clip_p1[lane] = raw_p1[lane].i == RAW_MIN || raw_p1[lane].i == RAW_MAX ||
          raw_p1[lane].q == RAW_MIN || raw_p1[lane].q == RAW_MAX;
      lane_sum_i_p1 = lane_sum_i_p1 + LANE_SUM_WIDTH'(raw_p1[lane].i);
      lane_sum_q_p1 = lane_sum_q_p1 + LANE_SUM_WIDTH'(raw_p1[lane].q);
    end
    dc_input_i_p1 = DC_WIDE_WIDTH'($signed({lane_sum_i_p1, DC_FRACTION'(0)})) >>> cfg.dc_shift;
    dc_input_q_p1 = DC_WIDE_WIDTH'($signed({lane_sum_q_p1, DC_FRACTION'(0)})) >>> cfg.dc_shift;
  end

  mnr_iq8_t [NUM_LANES-1:0] raw_p2;
  logic [NUM_LANES-1:0] clip_p2;
  logic signed [DC_WIDE_WIDTH-1:0] dc_input_i_p2, dc_input_q_p2;

  always_ff @(posedge clk) begin
    if (enable_p1) begin
      raw_p2 <= raw_p1;
      clip_p2 <= clip_p1;
      dc_input_i_p2 <= dc_input_i_p1;
      dc_input_q_p2 <= dc_input_q_p1;
    end
  end

  // Update the DC estimate
  // The loop closes in one clock over the add for 3e, the shift, a three-input add and the
  // saturation, which is the longest path of the unit.
  logic signed [DC_WIDTH-1:0] dc_estimate_i_q, dc_estimate_q_q;
  logic signed [DC_WIDTH-1:0] dc_next_i_p2, dc_next_q_p2;

  function automatic logic signed [DC_WIDTH-1:0] dc_update(
      input logic signed [DC_WIDTH-1:0] estimate, input logic signed [DC_WIDE_WIDTH-1:0] input_term,
      input logic [3:0] shift);
    logic signed [DC_WIDE_WIDTH-1:0] wide, triple, next;
    wide   = DC_WIDE_WIDTH'(estimate);
    triple = wide + (wide <<< 1);
    next   = wide + input_term - (triple >>> shift);

    // Saturate, which only happens for a shift below 2
    if (next > DC_MAX) begin
      return DC_MAX[DC_WIDTH-1:0];
    end else if (next < DC_MIN) begin
      return DC_MIN[DC_WIDTH-1:0];
    end
    return next[DC_WIDTH-1:0];
  endfunction

  assign dc_next_i_p2 = dc_update(dc_estimate_i_q, dc_input_i_p2, cfg.dc_shift);
  assign dc_next_q_p2 = dc_update(dc_estimate_q_q, dc_input_q_p2, cfg.dc_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_estimate_i_q <= '0;
      dc_estimate_q_q <= '0;
    end else if (!enable_p2 || !cfg.dc_enable) begin
      dc_estimate_i_q <= '0;
      dc_estimate_q_q <= '0;
    end else begin
      dc_estimate_i_q <= dc_next_i_p2;
      dc_estimate_q_q <= dc_next_q_p2;
    end
  end

  // Remove DC with the estimate from before the update
  function automatic logic signed [CENTERED_WIDTH-1:0] remove_dc(
      input logic signed [ADC_WIDTH-1:0] raw,
      input logic signed [DC_WIDTH-1:DC_FRACTION-1] estimate);
    logic signed [CENTERED_WIDTH-1:0] rounded;
    rounded = CENTERED_WIDTH'($signed(estimate[DC_WIDTH-1:DC_FRACTION])) +
        CENTERED_WIDTH'({1'b0, estimate[DC_FRACTION-1]});
    return CENTERED_WIDTH'(raw) - rounded;
  endfunction

  centered_t [NUM_LANES-1:0] centered_p2, centered_p3;
  logic [NUM_LANES-1:0] clip_p3;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      centered_p2[lane].i = remove_dc(raw_p2[lane].i, dc_estimate_i_q[DC_WIDTH-1:DC_FRACTION-1]);
      centered_p2[lane].q = remove_dc(raw_p2[lane].q, dc_estimate_q_q[DC_WIDTH-1:DC_FRACTION-1]);
    end
  end

  always_ff @(posedge clk) begin
    if (enable_p2) begin
      centered_p3 <= centered_p2;
      clip_p3 <= clip_p2;
    end
  end

  // Compare the magnitude with the blanking level
  function automatic logic [MAGNITUDE_WIDTH-1:0] magnitude(input centered_t sample);
    logic [MAGNITUDE_WIDTH-1:0] abs_i, abs_q;
    abs_i = sample.i < 0 ? MAGNITUDE_WIDTH'(-sample.i) : MAGNITUDE_WIDTH'(sample.i);
    abs_q = sample.q < 0 ? MAGNITUDE_WIDTH'(-sample.q) : MAGNITUDE_WIDTH'(sample.q);
    return abs_i + abs_q;
  endfunction

  logic [NUM_LANES-1:0] over_p3, over_p4;
  centered_t [NUM_LANES-1:0] centered_p4;
  logic [NUM_LANES-1:0] clip_p4;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      over_p3[lane] = cfg.blank_level != '0 &&
          magnitude(centered_p3[lane]) > MAGNITUDE_WIDTH'(cfg.blank_level);
    end
  end

  always_ff @(posedge clk) begin
    if (enable_p3) begin
      over_p4 <= over_p3;
      centered_p4 <= centered_p3;
      clip_p4 <= clip_p3;
    end
  end

  // Blank lanes above the level and inside the hold count
  logic [HOLD_WIDTH-1:0] hold_q, hold_next_p4;
  logic [NUM_LANES-1:0] blank_p4;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      blank_p4[lane] = over_p4[lane] || hold_q > HOLD_WIDTH'(lane);
      for (int earlier = 0; earlier < lane; earlier++) begin
        if (over_p4[earlier] && cfg.blank_hold >= HOLD_WIDTH'(lane - earlier)) begin
          blank_p4[lane] = 1'b1;
        end
      end
    end

    // The latest lane above the level sets the count
    if (hold_q > HOLD_WIDTH'(NUM_LANES)) begin
      hold_next_p4 = hold_q - HOLD_WIDTH'(NUM_LANES);
    end else begin
      hold_next_p4 = '0;
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (over_p4[lane]) begin
        if (cfg.blank_hold > HOLD_WIDTH'(NUM_LANES - 1 - lane)) begin
          hold_next_p4 = cfg.blank_hold - HOLD_WIDTH'(NUM_LANES - 1 - lane);
        end else begin
          hold_next_p4 = '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else if (!enable_p4) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold_next_p4;
    end
  end

  // Requantize to the symmetric 8-bit range
  function automatic logic signed [SAMPLE_WIDTH-1:0] requantize(
      input logic signed [CENTERED_WIDTH-1:0] value);
    if (value > SAMPLE_MAX) begin
      return SAMPLE_MAX[SAMPLE_WIDTH-1:0];
    end else if (value < SAMPLE_MIN) begin
      return SAMPLE_MIN[SAMPLE_WIDTH-1:0];
    end
    return value[SAMPLE_WIDTH-1:0];
  endfunction

  // Requantize the blanked samples
  // The statistics are taken here, ahead of the notches, so that the AGC sees the interferer
  // that the ADC sees and never raises the gain into clipping on a tone that the notches remove.
  centered_t [NUM_LANES-1:0] blanked_p4;
  mnr_iq8_t [NUM_LANES-1:0] sample_p5;
  logic [NUM_LANES-1:0] clip_p5;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      blanked_p4[lane] = blank_p4[lane] ? '0 : centered_p4[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (enable_p4) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        sample_p5[lane].i <= requantize(blanked_p4[lane].i);
        sample_p5[lane].q <= requantize(blanked_p4[lane].q);
      end
      clip_p5 <= clip_p4;
    end
  end

  // Two notches in cascade with their search
  mnr_notch_cfg_t [1:0] notch_cfg;
  logic [NUM_LANES-1:0] notch_valid_out;
  mnr_notch_iq_t [NUM_LANES-1:0] notch_sample_in, notch_sample_out;
  logic [1:0] notch_found;
  logic [1:0][NOTCH_FREQ_WIDTH-1:0] notch_frequency;

  if (NOTCHES < 1 || NOTCHES > 2) begin : g_notches_check
    $error("mnr_rx_cond: the notch pair holds one or two notches");
  end

  always_comb begin
    for (int notch = 0; notch < 2; notch++) begin
      notch_cfg[notch].enable = cfg.notch_enable[notch];
      notch_cfg[notch].mu_shift = cfg.notch_mu_shift;
      notch_cfg[notch].freq_shift = cfg.notch_freq_shift;
      notch_cfg[notch].find_level = cfg.notch_find_level;
      notch_cfg[notch].lose_level = cfg.notch_lose_level;
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      notch_sample_in[lane].i = sample_p5[lane].i;
      notch_sample_in[lane].q = sample_p5[lane].q;
    end
  end

  mnr_rx_notch_pair #(
      .NOTCHES(NOTCHES)
  ) u_notches (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (notch_cfg),
      .cond_pair_enable_p0  (enable_p5),
      .cond_pair_freeze     (ctl_cond_notch_freeze),
      .cond_pair_valid_p0   ({NUM_LANES{valid_p5}}),
      .cond_pair_sample_p0  (notch_sample_in),
      .pair_cond_valid_p14  (notch_valid_out),
      .pair_cond_sample_p14 (notch_sample_out),
      .pair_cond_restart_q  (cond_agc_notch_restart_q),
      .pair_host_found_q    (notch_found),
      .pair_host_frequency_q(notch_frequency)
  );

  for (genvar notch = 0; notch < NOTCHES; notch++) begin : g_status
    assign cond_host_notch_status_q[notch].found = notch_found[notch];
    assign cond_host_notch_status_q[notch].frequency = notch_frequency[notch];
  end

  // The last notch output is the conditioned output, already in the symmetric range
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      cond_derot_lanes_p19.sample[lane].i = notch_sample_out[lane].i;
      cond_derot_lanes_p19.sample[lane].q = notch_sample_out[lane].q;
    end
    cond_derot_lanes_p19.valid = notch_valid_out;
  end

  // Lane powers and clip count
  function automatic logic [LANE_POWER_WIDTH-1:0] lane_power(input mnr_iq8_t sample);
    logic signed [LANE_POWER_WIDTH-1:0] square_i, square_q;
    square_i = sample.i * sample.i;
    square_q = sample.q * sample.q;
    return square_i + square_q;
  endfunction

  logic [LANE_POWER_WIDTH-1:0] lane_power_p6 [NUM_LANES];
  logic [LANE_COUNT_WIDTH-1:0] clip_count_p6;

  always_ff @(posedge clk) begin
    if (enable_p5) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_power_p6[lane] <= lane_power(sample_p5[lane]);
      end
      clip_count_p6 <= LANE_COUNT_WIDTH'(clip_p5[0]) + LANE_COUNT_WIDTH'(clip_p5[1]) +
          LANE_COUNT_WIDTH'(clip_p5[2]);
    end
  end

  // Window statistics
  logic [WINDOW_WIDTH:0] window_span;
  logic [WINDOW_WIDTH-1:0] window_count_q, window_mask;
  logic window_last;
  logic [CLOCK_POWER_WIDTH-1:0] clock_power_p6;
  logic [POWER_WIDTH-1:0] power_sum_q, power_total;
  logic [CLIP_COUNT_WIDTH-1:0] clip_sum_q, clip_total;
  logic settle_seen_q, settle_total;

  always_comb begin
    window_span = (WINDOW_WIDTH + 1)'(1) << cfg.agc_window;
    window_mask = WINDOW_WIDTH'(window_span - 1'b1);
    window_last = window_count_q >= window_mask;
    clock_power_p6 = CLOCK_POWER_WIDTH'(lane_power_p6[0]) + CLOCK_POWER_WIDTH'(lane_power_p6[1]) +
        CLOCK_POWER_WIDTH'(lane_power_p6[2]);
    power_total = power_sum_q + POWER_WIDTH'(clock_power_p6);
    clip_total = clip_sum_q + CLIP_COUNT_WIDTH'(clip_count_p6);
    settle_total = settle_seen_q || !valid_p6;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= '0;
      power_sum_q <= '0;
      clip_sum_q <= '0;
      settle_seen_q <= 1'b0;
    end else if (!enable_p6) begin
      window_count_q <= '0;
      power_sum_q <= '0;
      clip_sum_q <= '0;
      settle_seen_q <= 1'b0;
    end else if (window_last) begin
      window_count_q <= '0;
      power_sum_q <= '0;
      clip_sum_q <= '0;
      settle_seen_q <= 1'b0;
    end else begin
      window_count_q <= window_count_q + 1'b1;
      power_sum_q <= power_total;
      clip_sum_q <= clip_total;
      settle_seen_q <= settle_total;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_agc_window_done_q <= 1'b0;
      cond_agc_window_settle_q <= 1'b0;
      cond_agc_power_q <= '0;
      cond_agc_clip_count_q <= '0;
    end else begin
      cond_agc_window_done_q <= enable_p6 && window_last;
      if (enable_p6 && window_last) begin
        cond_agc_window_settle_q <= settle_total;
        cond_agc_power_q <= power_total;
        cond_agc_clip_count_q <= clip_total;
      end
    end
  end

endmodule
