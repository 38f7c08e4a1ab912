// Adaptive complex notch

module mnr_rx_notch
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input mnr_notch_cfg_t cfg,

    input logic                          cond_notch_enable_p0,
    input logic          [NUM_LANES-1:0] cond_notch_valid_p0,
    input mnr_notch_iq_t [NUM_LANES-1:0] cond_notch_sample_p0,

    output logic          [NUM_LANES-1:0] notch_cond_valid_p10,
    output mnr_notch_iq_t [NUM_LANES-1:0] notch_cond_sample_p10,

    output logic                             notch_host_found_q,
    output logic [NOTCH_FREQUENCY_WIDTH-1:0] notch_host_frequency_q
);

  localparam int ZERO_PRODUCT_WIDTH = NOTCH_COEF_WIDTH + NOTCH_DATA_WIDTH;
  localparam int ZERO_SUM_WIDTH = ZERO_PRODUCT_WIDTH + 2;
  localparam int ZERO_SHIFT = NOTCH_COEF_FRACTION - NOTCH_STATE_FRACTION;
  localparam int PRODUCT_WIDTH = NOTCH_COEF_WIDTH + NOTCH_STATE_WIDTH;
  localparam int PRODUCT_SUM_WIDTH = PRODUCT_WIDTH + 2;
  localparam int ROUNDED_WIDTH = PRODUCT_SUM_WIDTH - NOTCH_COEF_FRACTION;
  localparam int OUTPUT_SUM_WIDTH = NOTCH_SUM_WIDTH - NOTCH_STATE_FRACTION + 1;

  localparam logic signed [ZERO_SUM_WIDTH-1:0] ZERO_ROUND = ZERO_SUM_WIDTH'(1) <<< (ZERO_SHIFT - 1);
  localparam logic [NOTCH_COEF_FRACTION-1:0] HALF_FRACTION = {1'b1, (NOTCH_COEF_FRACTION - 1)'(0)};
  localparam logic signed [PRODUCT_SUM_WIDTH-1:0] PRODUCT_ROUND = PRODUCT_SUM_WIDTH'(1) <<<
      (NOTCH_COEF_FRACTION - 1);
  localparam logic signed [NOTCH_SUM_WIDTH-1:0] OUTPUT_ROUND = NOTCH_SUM_WIDTH'(1) <<<
      (NOTCH_STATE_FRACTION - 1);
  localparam logic signed [NOTCH_STATE_WIDTH-1:0] STATE_MAX = {
    1'b0, {(NOTCH_STATE_WIDTH - 1) {1'b1}}
  };
  localparam logic signed [NOTCH_STATE_WIDTH-1:0] STATE_MIN = {
    1'b1, {(NOTCH_STATE_WIDTH - 1) {1'b0}}
  };
  localparam logic signed [NOTCH_DATA_WIDTH-1:0] DATA_MAX = {1'b0, {(NOTCH_DATA_WIDTH - 1) {1'b1}}};
  localparam logic signed [NOTCH_DATA_WIDTH-1:0] DATA_MIN = {1'b1, {(NOTCH_DATA_WIDTH - 1) {1'b0}}};

  typedef struct packed {
    logic signed [ZERO_PRODUCT_WIDTH-1:0] ii;
    logic signed [ZERO_PRODUCT_WIDTH-1:0] qq;
    logic signed [ZERO_PRODUCT_WIDTH-1:0] iq;
    logic signed [ZERO_PRODUCT_WIDTH-1:0] qi;
  } zero_products_t;

  typedef struct packed {
    logic signed [PRODUCT_WIDTH-1:0] ii;
    logic signed [PRODUCT_WIDTH-1:0] qq;
    logic signed [PRODUCT_WIDTH-1:0] iq;
    logic signed [PRODUCT_WIDTH-1:0] qi;
  } products_t;

  typedef struct packed {
    logic signed [PRODUCT_SUM_WIDTH-1:0] real_first;
    logic signed [PRODUCT_SUM_WIDTH-1:0] real_second;
    logic signed [PRODUCT_SUM_WIDTH-1:0] imag_first;
    logic signed [PRODUCT_SUM_WIDTH-1:0] imag_second;
  } partial_t;

  function automatic products_t multiply(input mnr_notch_coef_t coef,
                                         input mnr_notch_state_iq_t value);
    products_t result;
    result.ii = coef.i * value.i;
    result.qq = coef.q * value.q;
    result.iq = coef.i * value.q;
    result.qi = coef.q * value.i;
    return result;
  endfunction

  function automatic logic signed [NOTCH_STATE_WIDTH-1:0] saturate_state(
      input logic signed [ROUNDED_WIDTH-1:0] value);
    if (value > ROUNDED_WIDTH'(STATE_MAX)) begin
      return STATE_MAX;
    end else if (value < ROUNDED_WIDTH'(STATE_MIN)) begin
      return STATE_MIN;
    end
    return value[NOTCH_STATE_WIDTH-1:0];
  endfunction

  function automatic mnr_notch_state_iq_t saturate_sum(input mnr_notch_sum_iq_t value);
    mnr_notch_state_iq_t result;
    result.i = saturate_state(ROUNDED_WIDTH'(value.i));
    result.q = saturate_state(ROUNDED_WIDTH'(value.q));
    return result;
  endfunction

  function automatic logic signed [NOTCH_DATA_WIDTH-1:0] requantize(
      input logic signed [NOTCH_SUM_WIDTH-1:0] value);
    logic signed [OUTPUT_SUM_WIDTH-1:0] rounded;
    rounded = OUTPUT_SUM_WIDTH'((value + OUTPUT_ROUND) >>> NOTCH_STATE_FRACTION);
    if (rounded > OUTPUT_SUM_WIDTH'(DATA_MAX)) begin
      return DATA_MAX;
    end else if (rounded < OUTPUT_SUM_WIDTH'(DATA_MIN)) begin
      return DATA_MIN;
    end
    return rounded[NOTCH_DATA_WIDTH-1:0];
  endfunction

  // Enable and valid pipeline
  logic [NOTCH_LATENCY-1:1] enable_p;
  logic [NUM_LANES-1:0] valid_p[NOTCH_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_p <= '0;
      for (int stage = 1; stage < NOTCH_LATENCY; stage++) begin
        valid_p[stage] <= '0;
      end
    end else begin
      enable_p   <= {enable_p[NOTCH_LATENCY-2:1], cond_notch_enable_p0};
      valid_p[1] <= cond_notch_enable_p0 ? cond_notch_valid_p0 : '0;
      for (int stage = 2; stage < NOTCH_LATENCY; stage++) begin
        valid_p[stage] <= valid_p[stage-1];
      end
    end
  end

  assign valid_p[0] = '0;

  // Input delay line
  mnr_notch_iq_t [NUM_LANES-1:0] input_p[NOTCH_LATENCY];

  assign input_p[0] = cond_notch_sample_p0;

  always_ff @(posedge clk) begin
    if (cond_notch_enable_p0) begin
      input_p[1] <= cond_notch_sample_p0;
    end
    for (int stage = 2; stage < NOTCH_LATENCY; stage++) begin
      if (enable_p[stage-1]) begin
        input_p[stage] <= input_p[stage-1];
      end
    end
  end

  // Coefficients and adaptation
  mnr_notch_coef_t coef_zero_p11, coef_pole_p13, coef_pole2_p13, coef_pole3_p16, coef_pole6_p17;
  mnr_notch_coef_t coef_adapt_zero_p10;
  logic [NOTCH_ANGLE_WIDTH-1:0] adapt_angle_q;
  logic [3:0] adapt_pole_shift_q;
  mnr_notch_sum_iq_t [NUM_LANES-1:0] sum_p9;
  mnr_notch_iq_t [NUM_LANES-1:0] filter_p9;

  mnr_rx_notch_coef u_coef (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .adapt_coef_angle_q     (adapt_angle_q),
      .adapt_coef_pole_shift_q(adapt_pole_shift_q),
      .coef_adapt_zero_p10    (coef_adapt_zero_p10),
      .coef_notch_zero_p11    (coef_zero_p11),
      .coef_notch_pole_p13    (coef_pole_p13),
      .coef_notch_pole2_p13   (coef_pole2_p13),
      .coef_notch_pole3_p16   (coef_pole3_p16),
      .coef_notch_pole6_p17   (coef_pole6_p17)
  );

  mnr_rx_notch_adapt u_adapt (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .notch_adapt_enable_p9  (enable_p[9]),
      .notch_adapt_valid_p9   (&valid_p[9]),
      .notch_adapt_input_p9   (input_p[9]),
      .notch_adapt_sum_p9     (sum_p9),
      .notch_adapt_filter_p9  (filter_p9),
      .coef_adapt_zero_p10    (coef_adapt_zero_p10),
      .adapt_coef_angle_q     (adapt_angle_q),
      .adapt_coef_pole_shift_q(adapt_pole_shift_q),
      .adapt_host_found_q     (notch_host_found_q),
      .adapt_host_frequency_q (notch_host_frequency_q)
  );

  // Multiply the previous sample by the zero
  mnr_notch_iq_t input_tail_q;
  mnr_notch_iq_t [NUM_LANES-1:0] previous_p1;
  zero_products_t [NUM_LANES-1:0] zero_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_tail_q <= '0;
    end else if (!enable_p[1]) begin
      input_tail_q <= '0;
    end else begin
      input_tail_q <= input_p[1][NUM_LANES-1];
    end
  end

  always_comb begin
    previous_p1[0] = input_tail_q;
    for (int lane = 1; lane < NUM_LANES; lane++) begin
      previous_p1[lane] = input_p[1][lane-1];
    end
  end

  always_ff @(posedge clk) begin
    if (enable_p[1]) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        zero_p2[lane].ii <= coef_zero_p11.i * previous_p1[lane].i;
        zero_p2[lane].qq <= coef_zero_p11.q * previous_p1[lane].q;
        zero_p2[lane].iq <= coef_zero_p11.i * previous_p1[lane].q;
        zero_p2[lane].qi <= coef_zero_p11.q * previous_p1[lane].i;
      end
    end
  end

  // Subtract and round to the state format
  mnr_notch_state_iq_t [NUM_LANES-1:0] zeroed_p3;

  always_ff @(posedge clk) begin
    if (enable_p[2]) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        zeroed_p3[lane].i <= NOTCH_STATE_WIDTH'((
            (ZERO_SUM_WIDTH'(input_p[2][lane].i) <<< NOTCH_COEF_FRACTION) -
            ZERO_SUM_WIDTH'(zero_p2[lane].ii) + ZERO_SUM_WIDTH'(zero_p2[lane].qq) + ZERO_ROUND)
            >>> ZERO_SHIFT);
        zeroed_p3[lane].q <= NOTCH_STATE_WIDTH'((
            (ZERO_SUM_WIDTH'(input_p[2][lane].q) <<< NOTCH_COEF_FRACTION) -
            ZERO_SUM_WIDTH'(zero_p2[lane].iq) - ZERO_SUM_WIDTH'(zero_p2[lane].qi) + ZERO_ROUND)
            >>> ZERO_SHIFT);
      end
    end
  end

  // Scale the look-ahead terms
  mnr_notch_state_iq_t [NUM_LANES-1:1] zeroed_tail_q;
  mnr_notch_state_iq_t [NUM_LANES-1:0] last_p3, before_p3, zeroed_p4;
  products_t [NUM_LANES-1:0] last_p4, before_p4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zeroed_tail_q <= '0;
    end else if (!enable_p[3]) begin
      zeroed_tail_q <= '0;
    end else begin
      zeroed_tail_q <= zeroed_p3[NUM_LANES-1:1];
    end
  end

  always_comb begin
    last_p3[0]   = zeroed_tail_q[2];
    before_p3[0] = zeroed_tail_q[1];
    last_p3[1]   = zeroed_p3[0];
    before_p3[1] = zeroed_tail_q[2];
    last_p3[2]   = zeroed_p3[1];
    before_p3[2] = zeroed_p3[0];
  end

  always_ff @(posedge clk) begin
    if (enable_p[3]) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        last_p4[lane]   <= multiply(coef_pole_p13, last_p3[lane]);
        before_p4[lane] <= multiply(coef_pole2_p13, before_p3[lane]);
      end
      zeroed_p4 <= zeroed_p3;
    end
  end

  // Add the terms in two steps
  partial_t [NUM_LANES-1:0] partial_p5;

  always_ff @(posedge clk) begin
    if (enable_p[4]) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        partial_p5[lane].real_first <= PRODUCT_SUM_WIDTH'(last_p4[lane].ii) -
            PRODUCT_SUM_WIDTH'(last_p4[lane].qq);
        partial_p5[lane].real_second <= PRODUCT_SUM_WIDTH'(before_p4[lane].ii) -
            PRODUCT_SUM_WIDTH'(before_p4[lane].qq) +
            PRODUCT_SUM_WIDTH'($signed(
            {zeroed_p4[lane].i, HALF_FRACTION}
        ));
        partial_p5[lane].imag_first <= PRODUCT_SUM_WIDTH'(last_p4[lane].iq) +
            PRODUCT_SUM_WIDTH'(last_p4[lane].qi);
        partial_p5[lane].imag_second <= PRODUCT_SUM_WIDTH'(before_p4[lane].iq) +
            PRODUCT_SUM_WIDTH'(before_p4[lane].qi) +
            PRODUCT_SUM_WIDTH'($signed(
            {zeroed_p4[lane].q, HALF_FRACTION}
        ));
      end
    end
  end

  mnr_notch_state_iq_t [NUM_LANES-1:0] triple_p6;

  always_ff @(posedge clk) begin
    if (enable_p[5]) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        triple_p6[lane].i <= saturate_state(
            ROUNDED_WIDTH'(
            (partial_p5[lane].real_first + partial_p5[lane].real_second) >>> NOTCH_COEF_FRACTION)
        );
        triple_p6[lane].q <= saturate_state(
            ROUNDED_WIDTH'(
            (partial_p5[lane].imag_first + partial_p5[lane].imag_second) >>> NOTCH_COEF_FRACTION)
        );
      end
    end
  end

  // Six-sample look-ahead term, pole cubed times the same lane one clock earlier
  mnr_notch_state_iq_t [NUM_LANES-1:0] triple_tail_q, triple_p7;
  products_t [NUM_LANES-1:0] cube_p7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      triple_tail_q <= '0;
    end else if (!enable_p[6]) begin
      triple_tail_q <= '0;
    end else begin
      triple_tail_q <= triple_p6;
    end
  end

  always_ff @(posedge clk) begin
    if (enable_p[6]) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        cube_p7[lane] <= multiply(coef_pole3_p16, triple_tail_q[lane]);
      end
      triple_p7 <= triple_p6;
    end
  end

  mnr_notch_sum_iq_t [NUM_LANES-1:0] six_p8;

  always_ff @(posedge clk) begin
    if (enable_p[7]) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        six_p8[lane].i <= NOTCH_SUM_WIDTH'(triple_p7[lane].i) + NOTCH_SUM_WIDTH'(
            (PRODUCT_SUM_WIDTH'(cube_p7[lane].ii) - PRODUCT_SUM_WIDTH'(cube_p7[lane].qq) +
             PRODUCT_ROUND) >>> NOTCH_COEF_FRACTION);
        six_p8[lane].q <= NOTCH_SUM_WIDTH'(triple_p7[lane].q) + NOTCH_SUM_WIDTH'(
            (PRODUCT_SUM_WIDTH'(cube_p7[lane].iq) + PRODUCT_SUM_WIDTH'(cube_p7[lane].qi) +
             PRODUCT_ROUND) >>> NOTCH_COEF_FRACTION);
      end
    end
  end

  // Recursion over two clocks, multiply in one stage and add in the next
  mnr_notch_sum_iq_t [NUM_LANES-1:0] recursion_q;
  products_t [NUM_LANES-1:0] feedback_p8;

  always_ff @(posedge clk) begin
    if (enable_p[7]) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        feedback_p8[lane] <= multiply(coef_pole6_p17, saturate_sum(recursion_q[lane]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recursion_q <= '0;
    end else if (!enable_p[8]) begin
      recursion_q <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        recursion_q[lane].i <= NOTCH_SUM_WIDTH'((PRODUCT_SUM_WIDTH'(feedback_p8[lane].ii) -
            PRODUCT_SUM_WIDTH'(feedback_p8[lane].qq) +
            PRODUCT_SUM_WIDTH'($signed(
            {six_p8[lane].i, HALF_FRACTION}
        ))) >>> NOTCH_COEF_FRACTION);
        recursion_q[lane].q <= NOTCH_SUM_WIDTH'((PRODUCT_SUM_WIDTH'(feedback_p8[lane].iq) +
            PRODUCT_SUM_WIDTH'(feedback_p8[lane].qi) +
            PRODUCT_SUM_WIDTH'($signed(
            {six_p8[lane].q, HALF_FRACTION}
        ))) >>> NOTCH_COEF_FRACTION);
      end
    end
  end

  assign sum_p9 = recursion_q;

  // Round to the sample format and select the bypass
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      filter_p9[lane].i = requantize(sum_p9[lane].i);
      filter_p9[lane].q = requantize(sum_p9[lane].q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notch_cond_valid_p10  <= '0;
      notch_cond_sample_p10 <= '0;
    end else if (!enable_p[9]) begin
      notch_cond_valid_p10  <= '0;
      notch_cond_sample_p10 <= '0;
    end else begin
      notch_cond_valid_p10  <= valid_p[9];
      notch_cond_sample_p10 <= cfg.bypass ? input_p[9] : filter_p9;
    end
  end

endmodule
