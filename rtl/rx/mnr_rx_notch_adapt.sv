// Notch frequency adaptation

module mnr_rx_notch_adapt
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The bypass bit is read by the datapath only.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_notch_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    input logic                              notch_adapt_enable_p9,
    input logic                              notch_adapt_valid_p9,
    input mnr_notch_iq_t     [NUM_LANES-1:0] notch_adapt_input_p9,
    input mnr_notch_sum_iq_t [NUM_LANES-1:0] notch_adapt_sum_p9,
    input mnr_notch_iq_t     [NUM_LANES-1:0] notch_adapt_filter_p9,

    input mnr_notch_coef_t coef_adapt_zero_p10,

    output logic [    NOTCH_ANGLE_WIDTH-1:0] adapt_coef_angle_q,
    output logic [                      3:0] adapt_coef_pole_shift_q,
    output logic                             adapt_host_found_q,
    output logic [NOTCH_FREQUENCY_WIDTH-1:0] adapt_host_frequency_q
);

  localparam int RESIDUAL_WIDTH = NOTCH_DATA_WIDTH + 1;
  localparam int GRADIENT_PRODUCT_WIDTH = NOTCH_STATE_WIDTH + NOTCH_DATA_WIDTH;
  localparam int GRADIENT_WIDTH = GRADIENT_PRODUCT_WIDTH + 3;
  localparam int LAG_PRODUCT_WIDTH = 2 * RESIDUAL_WIDTH;
  localparam int LAG_WIDTH = LAG_PRODUCT_WIDTH + 3;
  localparam int RESIDUAL_POWER_WIDTH = LAG_PRODUCT_WIDTH + 3;
  localparam int INPUT_POWER_WIDTH = 2 * NOTCH_DATA_WIDTH + 2;
  localparam int AVERAGE_FRACTION = 12;
  localparam int AVERAGE_WIDTH = RESIDUAL_POWER_WIDTH + AVERAGE_FRACTION;
  localparam int DETECT_WIDTH = AVERAGE_WIDTH + 7;
  localparam int MSB_WIDTH = 5;
  localparam int LAG_LIFT = 14;
  localparam int LAG_LIFTED_WIDTH = LAG_WIDTH + LAG_LIFT;
  localparam int GRADIENT_LIFT = 20;
  localparam int GRADIENT_LIFTED_WIDTH = GRADIENT_WIDTH + GRADIENT_LIFT;
  localparam int ERROR_PRODUCT_WIDTH = 2 * NOTCH_COEF_WIDTH;
  localparam int ERROR_WIDTH = ERROR_PRODUCT_WIDTH + 1;
  localparam int COUNT_WIDTH = 12;
  localparam int TRACK_LOG2_EXTRA = 2;

  localparam logic signed [NOTCH_STATE_WIDTH-1:0] STATE_MAX = {
    1'b0, {(NOTCH_STATE_WIDTH - 1) {1'b1}}
  };
  localparam logic signed [NOTCH_STATE_WIDTH-1:0] STATE_MIN = {
    1'b1, {(NOTCH_STATE_WIDTH - 1) {1'b0}}
  };

  typedef struct packed {
    logic signed [RESIDUAL_WIDTH-1:0] i;
    logic signed [RESIDUAL_WIDTH-1:0] q;
  } residual_t;

  typedef struct packed {
    logic signed [GRADIENT_PRODUCT_WIDTH-1:0] qi;
    logic signed [GRADIENT_PRODUCT_WIDTH-1:0] iq;
  } gradient_products_t;

  typedef struct packed {
    logic signed [LAG_PRODUCT_WIDTH-1:0] ii;
    logic signed [LAG_PRODUCT_WIDTH-1:0] qq;
    logic signed [LAG_PRODUCT_WIDTH-1:0] qi;
    logic signed [LAG_PRODUCT_WIDTH-1:0] iq;
    logic [LAG_PRODUCT_WIDTH-1:0] residual_power;
    logic [INPUT_POWER_WIDTH-1:0] input_power;
  } lane_products_t;

  function automatic logic signed [NOTCH_STATE_WIDTH-1:0] saturate_state(
      input logic signed [NOTCH_SUM_WIDTH-1:0] value);
    if (value > NOTCH_SUM_WIDTH'(STATE_MAX)) begin
      return STATE_MAX;
    end else if (value < NOTCH_SUM_WIDTH'(STATE_MIN)) begin
      return STATE_MIN;
    end
    return value[NOTCH_STATE_WIDTH-1:0];
  endfunction

  function automatic logic [MSB_WIDTH-1:0] leading_one(
      input logic [RESIDUAL_POWER_WIDTH-1:0] value);
    logic [MSB_WIDTH-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < RESIDUAL_POWER_WIDTH; bit_index++) begin
      if (value[bit_index]) begin
        position = MSB_WIDTH'(bit_index);
      end
    end
    return position;
  endfunction

  // Enable and valid pipeline
  logic [15:10] enable_p, valid_p;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_p <= '0;
      valid_p  <= '0;
    end else begin
      enable_p <= {enable_p[14:10], notch_adapt_enable_p9};
      valid_p  <= {valid_p[14:10], notch_adapt_enable_p9 && notch_adapt_valid_p9};
    end
  end

  // Gradient products and residual
  gradient_products_t [NUM_LANES-1:0] gradient_p10;
  residual_t [NUM_LANES-1:0] residual_p10;
  mnr_notch_iq_t [NUM_LANES-1:0] input_p10;

  always_ff @(posedge clk) begin
    if (notch_adapt_enable_p9) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        gradient_p10[lane].qi <= saturate_state(
            notch_adapt_sum_p9[lane].q
        ) * notch_adapt_input_p9[lane].i;
        gradient_p10[lane].iq <= saturate_state(
            notch_adapt_sum_p9[lane].i
        ) * notch_adapt_input_p9[lane].q;
        residual_p10[lane].i <= RESIDUAL_WIDTH'(notch_adapt_input_p9[lane].i) -
            RESIDUAL_WIDTH'(notch_adapt_filter_p9[lane].i);
        residual_p10[lane].q <= RESIDUAL_WIDTH'(notch_adapt_input_p9[lane].q) -
            RESIDUAL_WIDTH'(notch_adapt_filter_p9[lane].q);
      end
      input_p10 <= notch_adapt_input_p9;
    end
  end

  // Keep the last residual of the previous clock
  residual_t residual_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residual_tail_q <= '0;
    end else if (!enable_p[10]) begin
      residual_tail_q <= '0;
    end else begin
      residual_tail_q <= residual_p10[NUM_LANES-1];
    end
  end

  // Lag products and powers
  function automatic logic [LAG_PRODUCT_WIDTH-1:0] residual_square(input residual_t value);
    logic signed [LAG_PRODUCT_WIDTH-1:0] square_i, square_q;
    square_i = value.i * value.i;
    square_q = value.q * value.q;
    return square_i + square_q;
  endfunction

  function automatic logic [INPUT_POWER_WIDTH-1:0] input_square(input mnr_notch_iq_t value);
    logic signed [INPUT_POWER_WIDTH-1:0] square_i, square_q;
    square_i = value.i * value.i;
    square_q = value.q * value.q;
    return square_i + square_q;
  endfunction

  residual_t [NUM_LANES-1:0] earlier_p10;
  logic signed [GRADIENT_WIDTH-1:0] gradient_p11, gradient_p12;
  lane_products_t [NUM_LANES-1:0] products_p11;

  always_comb begin
    earlier_p10[0] = residual_tail_q;
    for (int lane = 1; lane < NUM_LANES; lane++) begin
      earlier_p10[lane] = residual_p10[lane-1];
    end
  end

  always_ff @(posedge clk) begin
    if (enable_p[10]) begin
      gradient_p11 <= GRADIENT_WIDTH'(gradient_p10[0].qi) - GRADIENT_WIDTH'(gradient_p10[0].iq) +
          GRADIENT_WIDTH'(gradient_p10[1].qi) - GRADIENT_WIDTH'(gradient_p10[1].iq) +
          GRADIENT_WIDTH'(gradient_p10[2].qi) - GRADIENT_WIDTH'(gradient_p10[2].iq);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        products_p11[lane].ii <= residual_p10[lane].i * earlier_p10[lane].i;
        products_p11[lane].qq <= residual_p10[lane].q * earlier_p10[lane].q;
        products_p11[lane].qi <= residual_p10[lane].q * earlier_p10[lane].i;
        products_p11[lane].iq <= residual_p10[lane].i * earlier_p10[lane].q;
        products_p11[lane].residual_power <= residual_square(residual_p10[lane]);
        products_p11[lane].input_power <= input_square(input_p10[lane]);
      end
    end
  end

  // Sum the lanes
  logic signed [LAG_WIDTH-1:0] lag_i_p12, lag_q_p12;
  logic [RESIDUAL_POWER_WIDTH-1:0] residual_power_p12;
  logic [RESIDUAL_POWER_WIDTH-1:0] input_power_p12;

  always_ff @(posedge clk) begin
    if (enable_p[11]) begin
      gradient_p12 <= gradient_p11;
      lag_i_p12 <= LAG_WIDTH'(products_p11[0].ii) + LAG_WIDTH'(products_p11[0].qq) +
          LAG_WIDTH'(products_p11[1].ii) + LAG_WIDTH'(products_p11[1].qq) +
          LAG_WIDTH'(products_p11[2].ii) + LAG_WIDTH'(products_p11[2].qq);
      lag_q_p12 <= LAG_WIDTH'(products_p11[0].qi) - LAG_WIDTH'(products_p11[0].iq) +
          LAG_WIDTH'(products_p11[1].qi) - LAG_WIDTH'(products_p11[1].iq) +
          LAG_WIDTH'(products_p11[2].qi) - LAG_WIDTH'(products_p11[2].iq);
      residual_power_p12 <= RESIDUAL_POWER_WIDTH'(products_p11[0].residual_power) +
          RESIDUAL_POWER_WIDTH'(products_p11[1].residual_power) +
          RESIDUAL_POWER_WIDTH'(products_p11[2].residual_power);
      input_power_p12 <= RESIDUAL_POWER_WIDTH'(products_p11[0].input_power) +
          RESIDUAL_POWER_WIDTH'(products_p11[1].input_power) +
          RESIDUAL_POWER_WIDTH'(products_p11[2].input_power);
    end
  end

  // Normalize both errors by the leading one of their power
  function automatic logic signed [NOTCH_STATE_WIDTH-1:0] normalize_lag(
      input logic signed [LAG_WIDTH-1:0] value, input logic [MSB_WIDTH-1:0] shift);
    logic signed [LAG_LIFTED_WIDTH-1:0] scaled;
    scaled = (LAG_LIFTED_WIDTH'(value) <<< LAG_LIFT) >>> shift;
    if (scaled > LAG_LIFTED_WIDTH'(STATE_MAX)) begin
      return STATE_MAX;
    end else if (scaled < LAG_LIFTED_WIDTH'(STATE_MIN)) begin
      return STATE_MIN;
    end
    return scaled[NOTCH_STATE_WIDTH-1:0];
  endfunction

  logic [MSB_WIDTH-1:0] residual_msb_p12, input_msb_p12;
  logic [MSB_WIDTH:0] gradient_shift_p12;
  // The step magnitude stays below 2^28, so its upper bits are dropped.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [GRADIENT_LIFTED_WIDTH-1:0] gradient_step_p12;
  // verilator lint_on UNUSEDSIGNAL
  mnr_notch_coef_t lag_p13;
  logic signed [NOTCH_PHASE_WIDTH-1:0] gradient_step_p13;
  logic residual_zero_p13, input_zero_p13;

  assign residual_msb_p12 = leading_one(residual_power_p12);
  assign input_msb_p12 = leading_one(input_power_p12);
  assign gradient_shift_p12 = (MSB_WIDTH + 1)'(input_msb_p12) + (MSB_WIDTH + 1)'(cfg.track_gain);
  assign gradient_step_p12 = (GRADIENT_LIFTED_WIDTH'(gradient_p12) <<< GRADIENT_LIFT) >>>
      gradient_shift_p12;

  always_ff @(posedge clk) begin
    if (enable_p[12]) begin
      lag_p13.i <= normalize_lag(lag_i_p12, residual_msb_p12);
      lag_p13.q <= normalize_lag(lag_q_p12, residual_msb_p12);
      gradient_step_p13 <= NOTCH_PHASE_WIDTH'(gradient_step_p12);
      residual_zero_p13 <= residual_power_p12 == '0;
      input_zero_p13 <= input_power_p12 == '0;
    end
  end

  // Average the input and residual powers
  logic [AVERAGE_WIDTH-1:0] input_average_q, residual_average_q;
  logic [3:0] average_lift;

  assign average_lift = 4'(AVERAGE_FRACTION) - cfg.power_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_average_q <= '0;
      residual_average_q <= '0;
    end else if (!enable_p[12]) begin
      input_average_q <= '0;
      residual_average_q <= '0;
    end else if (valid_p[12]) begin
      input_average_q <= input_average_q - (input_average_q >> cfg.power_shift) +
          (AVERAGE_WIDTH'(input_power_p12) << average_lift);
      residual_average_q <= residual_average_q - (residual_average_q >> cfg.power_shift) +
          (AVERAGE_WIDTH'(residual_power_p12) << average_lift);
    end
  end

  // Frequency error of the residual and the detection compare
  logic signed [ERROR_PRODUCT_WIDTH-1:0] error_qi_p14, error_iq_p14;
  logic signed [NOTCH_PHASE_WIDTH-1:0] gradient_step_p14, gradient_step_p15;
  logic residual_zero_p14, input_zero_p14, residual_zero_p15, input_zero_p15;
  logic found_p14, found_p15;
  logic signed [ERROR_WIDTH-1:0] search_error_p14;
  logic signed [NOTCH_PHASE_WIDTH-1:0] search_step_p15;

  always_ff @(posedge clk) begin
    if (enable_p[13]) begin
      error_qi_p14 <= lag_p13.q * coef_adapt_zero_p10.i;
      error_iq_p14 <= lag_p13.i * coef_adapt_zero_p10.q;
      gradient_step_p14 <= gradient_step_p13;
      residual_zero_p14 <= residual_zero_p13;
      input_zero_p14 <= input_zero_p13;
      found_p14 <= (DETECT_WIDTH'(residual_average_q) << cfg.detect_shift) >=
          DETECT_WIDTH'(input_average_q);
    end
  end

  assign search_error_p14 = ERROR_WIDTH'(error_qi_p14) - ERROR_WIDTH'(error_iq_p14);

  always_ff @(posedge clk) begin
    if (enable_p[14]) begin
      search_step_p15 <= NOTCH_PHASE_WIDTH'(search_error_p14 >>> cfg.search_gain);
      gradient_step_p15 <= gradient_step_p14;
      residual_zero_p15 <= residual_zero_p14;
      input_zero_p15 <= input_zero_p14;
      found_p15 <= found_p14;
    end
  end

  // Search and track
  mnr_notch_state_t state_q;
  logic [NOTCH_PHASE_WIDTH-1:0] phase_q;
  logic [COUNT_WIDTH-1:0] count_q, search_last, track_last;
  logic update;

  assign search_last = COUNT_WIDTH'((COUNT_WIDTH'(1) << cfg.search_log2) - 1'b1);
  assign track_last = COUNT_WIDTH'((COUNT_WIDTH'(1) << (5'(cfg.search_log2) + 5'(TRACK_LOG2_EXTRA))) - 1'b1);
  assign update = valid_p[15] && cfg.adapt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= NOTCH_SEARCH;
      phase_q <= '0;
      count_q <= '0;
    end else if (!enable_p[15]) begin
      state_q <= cfg.adapt ? NOTCH_SEARCH : NOTCH_TRACK;
      phase_q <= {cfg.start_frequency, (NOTCH_PHASE_WIDTH - NOTCH_FREQUENCY_WIDTH)'(0)};
      count_q <= '0;
    end else if (update && state_q == NOTCH_SEARCH) begin
      if (!residual_zero_p15) begin
        phase_q <= phase_q + search_step_p15;
      end
      if (count_q == search_last) begin
        state_q <= NOTCH_TRACK;
        count_q <= '0;
      end else begin
        count_q <= count_q + 1'b1;
      end
    end else if (update) begin
      if (!input_zero_p15) begin
        phase_q <= phase_q + gradient_step_p15;
      end
      if (found_p15) begin
        count_q <= '0;
      end else if (count_q == track_last) begin
        state_q <= NOTCH_SEARCH;
        count_q <= '0;
      end else begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_host_found_q <= 1'b0;
    end else begin
      adapt_host_found_q <= enable_p[15] && state_q == NOTCH_TRACK && found_p15;
    end
  end

  assign adapt_coef_angle_q = phase_q[NOTCH_PHASE_WIDTH-1-:NOTCH_ANGLE_WIDTH];
  assign adapt_coef_pole_shift_q = state_q == NOTCH_SEARCH ? cfg.search_pole_shift : cfg.pole_shift;
  assign adapt_host_frequency_q = phase_q[NOTCH_PHASE_WIDTH-1-:NOTCH_FREQUENCY_WIDTH];

endmodule
