// First-path least-squares fit

module mnr_rx_fp_fit
  import mnr_pkg::*;
  import mnr_rx_fp_fit_table_pkg::*;
#(
    parameter  int POWER_WIDTH  = 32,
    localparam int POINT_WIDTH  = $clog2(FIT_POINTS),
    localparam int OFFSET_WIDTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [4:0] cfg_fit_shift,

    input logic                                              fp_fit_flush,
    input logic                                              fp_fit_start,
    input mnr_iq27_t [FIT_WINDOW_TAPS-1:0][NUM_ANTENNAS-1:0] fp_fit_window,
    input logic      [    POWER_WIDTH-1:0]                   fp_fit_floor,

    output logic                    fit_fp_done,
    output logic [ POINT_WIDTH-1:0] fit_fp_point,
    output logic [OFFSET_WIDTH-1:0] fit_fp_offset,
    output logic                    fit_fp_two_paths,
    output logic [ POWER_WIDTH-1:0] fit_fp_residual
);

  localparam int COMPONENTS = 2 * NUM_ANTENNAS;
  localparam int SCALED_WIDTH = 16;
  localparam int SCALE_WIDTH = 6;
  localparam int SPREAD_LIMIT = SCALED_WIDTH - 1;
  localparam int INDEX_WIDTH = $clog2(FIT_WINDOW_TAPS);
  localparam int TAP_INDEX_WIDTH = $clog2(FIT_TEMPLATE_TAPS);
  localparam int FRACTION_WIDTH = $clog2(FIT_FRACTIONS);
  localparam int TABLE_INDEX_WIDTH = FRACTION_WIDTH + POINT_WIDTH;
  localparam int PRODUCT_WIDTH = 2 * SCALED_WIDTH;
  localparam int ACCUMULATOR_WIDTH = SCALED_WIDTH + FIT_TEMPLATE_WIDTH + 3;
  localparam int CORRELATION_SHIFT = 9;
  localparam int HALF_WIDTH = PRODUCT_WIDTH + 1;
  localparam int WINDOW_ENERGY_WIDTH = PRODUCT_WIDTH + 6;
  localparam int ENERGY_SHIFT = 8;
  localparam int TERM_SHIFT = 16;
  localparam int TERM_SUM_WIDTH = PRODUCT_WIDTH + 2;
  localparam int FIT_WIDTH = PRODUCT_WIDTH + 2;
  localparam int GAIN_WIDTH = FIT_WIDTH + 1;
  localparam int GAIN_SHIFT = 7;
  localparam int EXPONENT_WIDTH = 8;
  localparam int NOISE_EXPONENT_BIAS = 5;
  localparam int SHIFT_SPAN = 64;
  localparam int WIDE_WIDTH = GAIN_WIDTH + SHIFT_SPAN;
  localparam int READS = FIT_WINDOW_TAPS + FIT_POINTS * FIT_TEMPLATE_TAPS;
  localparam int READ_COUNT_WIDTH = $clog2(READS + 1);
  localparam logic [POWER_WIDTH-1:0] RESIDUAL_MAX = '1;
  localparam int SIDE_STEPS = 6;
  localparam int SIDE_STEP_WIDTH = $clog2(SIDE_STEPS);
  localparam int CURVE_WIDTH = FIT_WIDTH + 2;
  localparam int QUOTIENT_STEPS = 3;
  localparam int QUOTIENT_WIDTH = QUOTIENT_STEPS + 1;
  localparam int STEP_COUNT_WIDTH = $clog2(QUOTIENT_STEPS + 1);

  typedef enum logic [3:0] {
    FIT_IDLE,
    FIT_SCALE,
    FIT_READ,
    FIT_SEARCH,
    FIT_DRAIN,
    FIT_SIDES,
    FIT_SETTLE,
    FIT_DECIDE,
    FIT_CURVE,
    FIT_DIVIDE,
    FIT_RESIDUAL,
    FIT_DONE
  } fit_state_t;

  typedef logic signed [SCALED_WIDTH-1:0] scaled_t;

  typedef struct packed {
    logic energy;
    logic first;
    logic last;
    logic [POINT_WIDTH-1:0] point;
  } read_tag_t;

  typedef struct packed {
    logic single;
    logic side;
    logic upper;
    logic [POINT_WIDTH-1:0] point;
    logic [POINT_WIDTH-1:0] second;
  } candidate_t;

  typedef struct packed {
    logic signed [FIT_WEIGHT_WIDTH-1:0] first;
    logic signed [FIT_WEIGHT_WIDTH-1:0] second;
    logic signed [FIT_WEIGHT_WIDTH-1:0] mixed;
  } weights_t;

  fit_state_t state_q;
  logic signed [SCALE_WIDTH-1:0] scale_q;
  logic [READ_COUNT_WIDTH-1:0] read_count_q;
  logic [POINT_WIDTH-1:0] read_point_q;
  logic [TAP_INDEX_WIDTH-1:0] read_tap_q;
  logic read_energy;
  logic read_issue;
  logic [INDEX_WIDTH-1:0] read_index;

  logic [EST_WIDTH-1:0] spread;
  logic signed [SCALE_WIDTH-1:0] scale;
  mnr_iq27_t [NUM_ANTENNAS-1:0] tap_raw;
  scaled_t scaled[COMPONENTS];

  logic read_valid_p1;
  read_tag_t read_tag_p1;
  scaled_t sample_p1[COMPONENTS];
  scaled_t factor_p1[COMPONENTS];
  logic read_valid_p2;
  read_tag_t read_tag_p2;
  logic signed [PRODUCT_WIDTH-1:0] read_product_p2[COMPONENTS];
  logic signed [ACCUMULATOR_WIDTH-1:0] accumulator_q[COMPONENTS];
  logic signed [ACCUMULATOR_WIDTH-1:0] accumulator_next[COMPONENTS];
  logic half_valid_p3;
  logic [HALF_WIDTH-1:0] half_p3[2];
  logic [WINDOW_ENERGY_WIDTH-1:0] window_energy_q;
  scaled_t correlation_q[FIT_POINTS][COMPONENTS];

  logic [POINT_WIDTH-1:0] first_point_q;
  logic [POINT_WIDTH-1:0] second_point_q;
  logic single_q;
  logic [SIDE_STEP_WIDTH-1:0] side_step_q;
  logic issue_single;
  logic issue_upper;
  logic [POINT_WIDTH-1:0] issue_first;
  logic [POINT_WIDTH-1:0] issue_second;
  logic issue_valid;
  logic issue_last;
  logic [POINT_WIDTH-1:0] spacing;
  logic [TABLE_INDEX_WIDTH-1:0] table_index;
  candidate_t candidate_p0;
  weights_t weights_p0;

  logic [5:1] search_valid_q;
  candidate_t candidate_p1;
  candidate_t candidate_p2;
  candidate_t candidate_p3;
  candidate_t candidate_p4;
  candidate_t candidate_p5;
  weights_t weights_p1;
  weights_t weights_p2;
  weights_t weights_p3;
  scaled_t own_p1[COMPONENTS];
  scaled_t held_q[COMPONENTS];
  logic signed [PRODUCT_WIDTH-1:0] square_p2[COMPONENTS];
  logic signed [PRODUCT_WIDTH-1:0] cross_p2[COMPONENTS];
  logic signed [TERM_SUM_WIDTH-1:0] square_sum;
  logic signed [TERM_SUM_WIDTH-1:0] cross_sum;
  logic signed [SCALED_WIDTH-1:0] power_p3;
  logic signed [SCALED_WIDTH-1:0] cross_p3;
  logic signed [SCALED_WIDTH-1:0] held_power_q;
  logic signed [PRODUCT_WIDTH-1:0] term_p4[3];
  logic signed [FIT_WIDTH-1:0] fit_p5;

  logic single_found_q;
  logic pair_found_q;
  logic signed [FIT_WIDTH-1:0] single_best_q;
  logic signed [FIT_WIDTH-1:0] pair_best_q;
  logic [POINT_WIDTH-1:0] single_point_q;
  logic [POINT_WIDTH-1:0] pair_point_q;
  logic [POINT_WIDTH-1:0] pair_second_q;
  logic signed [FIT_WIDTH-1:0] single_side_q[2];
  logic signed [FIT_WIDTH-1:0] pair_side_q[2];

  logic signed [EXPONENT_WIDTH-1:0] noise_exponent;
  logic signed [EXPONENT_WIDTH-1:0] residual_exponent;
  logic [WIDE_WIDTH-1:0] noise_wide;
  logic [GAIN_WIDTH-1:0] noise_level;
  logic signed [GAIN_WIDTH-1:0] gain;
  logic signed [FIT_WIDTH-1:0] chosen_fit;
  logic signed [GAIN_WIDTH-1:0] remainder;
  logic [GAIN_WIDTH-1:0] leftover_q;
  logic [WIDE_WIDTH-1:0] residual_wide;

  logic sides_inside;
  logic signed [CURVE_WIDTH-1:0] lower_fit;
  logic signed [CURVE_WIDTH-1:0] upper_fit;
  logic signed [CURVE_WIDTH-1:0] slope;
  logic signed [CURVE_WIDTH-1:0] curvature;
  logic [CURVE_WIDTH:0] doubled;
  logic [CURVE_WIDTH:0] slope_q;
  logic [CURVE_WIDTH:0] curvature_q;
  logic falling_q;
  logic curve_ok_q;
  logic [QUOTIENT_WIDTH-1:0] quotient_q;
  logic [QUOTIENT_WIDTH-1:0] rounded_quotient;
  logic [STEP_COUNT_WIDTH-1:0] divide_step_q;

  // Find the scale that fills 16 bits
  always_comb begin
    spread = '0;
    for (int k = 0; k < FIT_WINDOW_TAPS; k++) begin
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        spread = spread | (fp_fit_window[k][a].i ^ {EST_WIDTH{fp_fit_window[k][a].i[EST_WIDTH-1]}})
            | (fp_fit_window[k][a].q ^ {EST_WIDTH{fp_fit_window[k][a].q[EST_WIDTH-1]}});
      end
    end
    scale = -SCALE_WIDTH'(SPREAD_LIMIT);
    for (int b = 0; b < EST_WIDTH; b++) begin
      if (spread[b]) begin
        scale = SCALE_WIDTH'(b + 1 - SPREAD_LIMIT);
      end
    end
  end

  // Issue window reads, the energy taps first
  assign read_energy = (read_count_q < READ_COUNT_WIDTH'(FIT_WINDOW_TAPS));
  assign read_issue = (state_q == FIT_READ);
  assign read_index = read_energy ? INDEX_WIDTH'(read_count_q) :
      INDEX_WIDTH'(read_point_q[POINT_WIDTH-1:FRACTION_WIDTH]) + INDEX_WIDTH'(read_tap_q);
  assign tap_raw = fp_fit_window[read_index];

  always_comb begin
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      if (scale_q < 0) begin
        scaled[2*a]   = SCALED_WIDTH'(tap_raw[a].i <<< (-scale_q));
        scaled[2*a+1] = SCALED_WIDTH'(tap_raw[a].q <<< (-scale_q));
      end else begin
        scaled[2*a]   = SCALED_WIDTH'(tap_raw[a].i >>> scale_q);
        scaled[2*a+1] = SCALED_WIDTH'(tap_raw[a].q >>> scale_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_tag_p1.energy <= read_energy;
      read_tag_p1.first  <= (read_tap_q == '0);
      read_tag_p1.last   <= (read_tap_q == TAP_INDEX_WIDTH'(FIT_TEMPLATE_TAPS - 1));
      read_tag_p1.point  <= read_point_q;
      for (int c = 0; c < COMPONENTS; c++) begin
        sample_p1[c] <= scaled[c];
        factor_p1[c] <= read_energy ? scaled[c] :
            SCALED_WIDTH'(FIT_TEMPLATE[{read_point_q[FRACTION_WIDTH-1:0], read_tap_q}]);
      end
    end
  end

  // Multiply by the template or by the sample itself
  always_ff @(posedge clk) begin
    if (read_valid_p1) begin
      read_tag_p2 <= read_tag_p1;
      for (int c = 0; c < COMPONENTS; c++) begin
        read_product_p2[c] <= sample_p1[c] * factor_p1[c];
      end
    end
  end

  // Accumulate the correlations
  always_comb begin
    for (int c = 0; c < COMPONENTS; c++) begin
      accumulator_next[c] = (read_tag_p2.first ? ACCUMULATOR_WIDTH'(0) : accumulator_q[c]) + ACCUMULATOR_WIDTH'(read_product_p2[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_p2 && !read_tag_p2.energy) begin
      accumulator_q <= accumulator_next;
      if (read_tag_p2.last) begin
        for (int c = 0; c < COMPONENTS; c++) begin
          correlation_q[read_tag_p2.point][c] <= SCALED_WIDTH'(accumulator_next[c] >>> CORRELATION_SHIFT);
        end
      end
    end
  end

  // Sum the window energy
  always_ff @(posedge clk) begin
    if (read_valid_p2 && read_tag_p2.energy) begin
      half_p3[0] <= HALF_WIDTH'(read_product_p2[0]) + HALF_WIDTH'(read_product_p2[1]);
      half_p3[1] <= HALF_WIDTH'(read_product_p2[2]) + HALF_WIDTH'(read_product_p2[3]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_p1 <= 1'b0;
      read_valid_p2 <= 1'b0;
      half_valid_p3 <= 1'b0;
    end else if (fp_fit_flush) begin
      read_valid_p1 <= 1'b0;
      read_valid_p2 <= 1'b0;
      half_valid_p3 <= 1'b0;
    end else begin
      read_valid_p1 <= read_issue;
      read_valid_p2 <= read_valid_p1;
      half_valid_p3 <= read_valid_p2 && read_tag_p2.energy;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FIT_SCALE) begin
      window_energy_q <= '0;
    end else if (half_valid_p3) begin
      window_energy_q <= window_energy_q + WINDOW_ENERGY_WIDTH'(half_p3[0]) + WINDOW_ENERGY_WIDTH'(half_p3[1]);
    end
  end

  // Walk the candidates, each point alone and then its pairs
  assign issue_last = single_q && (first_point_q == POINT_WIDTH'(FIT_POINTS - 1));

  // Revisit the neighbours of both winners
  // The pair sides go first because their single steps only load the held
  // point, and the single sides of steps 4 and 5 then overwrite what those
  // steps captured.
  always_comb begin
    issue_single = single_q;
    issue_upper  = 1'b0;
    issue_first  = first_point_q;
    issue_second = second_point_q;
    if (state_q == FIT_SIDES) begin
      case (side_step_q)
        SIDE_STEP_WIDTH'(0): begin
          issue_single = 1'b1;
          issue_first  = pair_point_q - 1'b1;
          issue_second = pair_point_q - 1'b1;
        end
        SIDE_STEP_WIDTH'(1): begin
          issue_single = 1'b0;
          issue_first  = pair_point_q - 1'b1;
          issue_second = pair_second_q;
        end
        SIDE_STEP_WIDTH'(2): begin
          issue_single = 1'b1;
          issue_upper  = 1'b1;
          issue_first  = pair_point_q + 1'b1;
          issue_second = pair_point_q + 1'b1;
        end
        SIDE_STEP_WIDTH'(3): begin
          issue_single = 1'b0;
          issue_upper  = 1'b1;
          issue_first  = pair_point_q + 1'b1;
          issue_second = pair_second_q;
        end
        SIDE_STEP_WIDTH'(4): begin
          issue_single = 1'b1;
          issue_first  = single_point_q - 1'b1;
          issue_second = single_point_q - 1'b1;
        end
        default: begin
          issue_single = 1'b1;
          issue_upper  = 1'b1;
          issue_first  = single_point_q + 1'b1;
          issue_second = single_point_q + 1'b1;
        end
      endcase
    end
  end

  assign issue_valid = (state_q == FIT_SEARCH) || (state_q == FIT_SIDES);
  assign spacing = issue_second - issue_first;
  assign table_index = {issue_first[FRACTION_WIDTH-1:0], spacing};

  assign candidate_p0.single = issue_single;
  assign candidate_p0.side = (state_q == FIT_SIDES);
  assign candidate_p0.upper = issue_upper;
  assign candidate_p0.point = issue_first;
  assign candidate_p0.second = issue_second;

  always_comb begin
    if (issue_single) begin
      weights_p0.first  = '0;
      weights_p0.second = FIT_SINGLE[issue_first[FRACTION_WIDTH-1:0]];
      weights_p0.mixed  = '0;
    end else begin
      weights_p0.first  = FIT_PAIR_FIRST[table_index];
      weights_p0.second = FIT_PAIR_SECOND[table_index];
      weights_p0.mixed  = FIT_PAIR_CROSS[table_index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_point_q <= '0;
      second_point_q <= '0;
      single_q <= 1'b1;
    end else if (state_q == FIT_SCALE) begin
      first_point_q <= '0;
      second_point_q <= '0;
      single_q <= 1'b1;
    end else if (state_q == FIT_SEARCH) begin
      if (single_q && (first_point_q < POINT_WIDTH'(FIT_PAIR_FIRST_POINTS))) begin
        single_q <= 1'b0;
        second_point_q <= first_point_q + POINT_WIDTH'(FIT_SPACING_MIN);
      end else if (!single_q && (second_point_q != POINT_WIDTH'(FIT_POINTS - 1))) begin
        second_point_q <= second_point_q + 1'b1;
      end else begin
        single_q <= 1'b1;
        first_point_q <= first_point_q + 1'b1;
        second_point_q <= first_point_q + 1'b1;
      end
    end
  end

  // Read the correlation and the weights
  always_ff @(posedge clk) begin
    if (issue_valid) begin
      candidate_p1 <= candidate_p0;
      weights_p1 <= weights_p0;
      own_p1 <= correlation_q[issue_second];
    end
  end

  // Square the point and cross it with the held one
  // A single candidate reads its own point through the second address and
  // becomes the held point, two clocks before its first pair needs it.
  always_ff @(posedge clk) begin
    if (search_valid_q[1]) begin
      candidate_p2 <= candidate_p1;
      weights_p2   <= weights_p1;
      for (int c = 0; c < COMPONENTS; c++) begin
        square_p2[c] <= own_p1[c] * own_p1[c];
        cross_p2[c]  <= candidate_p1.single ? PRODUCT_WIDTH'(0) : held_q[c] * own_p1[c];
      end
      if (candidate_p1.single) begin
        held_q <= own_p1;
      end
    end
  end

  // Form P and X
  always_comb begin
    square_sum = '0;
    cross_sum  = '0;
    for (int c = 0; c < COMPONENTS; c++) begin
      square_sum = square_sum + TERM_SUM_WIDTH'(square_p2[c]);
      cross_sum  = cross_sum + TERM_SUM_WIDTH'(cross_p2[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (search_valid_q[2]) begin
      candidate_p3 <= candidate_p2;
      weights_p3 <= weights_p2;
      power_p3 <= SCALED_WIDTH'(square_sum >>> TERM_SHIFT);
      cross_p3 <= SCALED_WIDTH'(cross_sum >>> TERM_SHIFT);
    end
  end

  // Weight the terms
  always_ff @(posedge clk) begin
    if (search_valid_q[3]) begin
      candidate_p4 <= candidate_p3;
      term_p4[0]   <= candidate_p3.single ? PRODUCT_WIDTH'(0) : weights_p3.first * held_power_q;
      term_p4[1]   <= weights_p3.second * power_p3;
      term_p4[2]   <= weights_p3.mixed * cross_p3;
      if (candidate_p3.single) begin
        held_power_q <= power_p3;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (search_valid_q[4]) begin
      candidate_p5 <= candidate_p4;
      fit_p5 <= FIT_WIDTH'(term_p4[0]) + FIT_WIDTH'(term_p4[1]) + FIT_WIDTH'(term_p4[2]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_valid_q <= '0;
    end else if (fp_fit_flush) begin
      search_valid_q <= '0;
    end else begin
      search_valid_q <= {search_valid_q[4:1], issue_valid};
    end
  end

  // Keep the best of each kind, the earlier candidate on a tie
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_found_q <= 1'b0;
      pair_found_q   <= 1'b0;
    end else if (fp_fit_flush || (state_q == FIT_SCALE)) begin
      single_found_q <= 1'b0;
      pair_found_q   <= 1'b0;
    end else if (search_valid_q[5] && !candidate_p5.side) begin
      if (candidate_p5.single) begin
        single_found_q <= 1'b1;
      end else begin
        pair_found_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (search_valid_q[5] && !candidate_p5.side) begin
      if (candidate_p5.single && (!single_found_q || (fit_p5 > single_best_q))) begin
        single_best_q  <= fit_p5;
        single_point_q <= candidate_p5.point;
      end
      if (!candidate_p5.single && (!pair_found_q || (fit_p5 > pair_best_q))) begin
        pair_best_q   <= fit_p5;
        pair_point_q  <= candidate_p5.point;
        pair_second_q <= candidate_p5.second;
      end
    end
  end

  // Keep the fits beside each winner
  always_ff @(posedge clk) begin
    if (search_valid_q[5] && candidate_p5.side) begin
      if (candidate_p5.single) begin
        single_side_q[candidate_p5.upper] <= fit_p5;
      end else begin
        pair_side_q[candidate_p5.upper] <= fit_p5;
      end
    end
  end

  // Bring the noise floor into fit units
  assign noise_exponent = $signed(
      EXPONENT_WIDTH'({cfg_fit_shift, 1'b0})
  ) - (EXPONENT_WIDTH'(scale_q) <<< 1) - EXPONENT_WIDTH'(NOISE_EXPONENT_BIAS);
  assign residual_exponent = (EXPONENT_WIDTH'(scale_q) <<< 1) + EXPONENT_WIDTH'(ENERGY_SHIFT) - $signed(
      EXPONENT_WIDTH'({cfg_fit_shift, 1'b0})
  );

  always_comb begin
    if (noise_exponent < 0) begin
      noise_wide = WIDE_WIDTH'(fp_fit_floor) >> (-noise_exponent);
    end else if (noise_exponent >= EXPONENT_WIDTH'(SHIFT_SPAN)) begin
      noise_wide = (fp_fit_floor == '0) ? '0 : '1;
    end else begin
      noise_wide = WIDE_WIDTH'(fp_fit_floor) << noise_exponent;
    end
    noise_level = (noise_wide[WIDE_WIDTH-1:GAIN_WIDTH-1] != '0) ? {1'b0, {(GAIN_WIDTH - 1) {1'b1}}} :
        noise_wide[GAIN_WIDTH-1:0];
  end

  // Decide between one and two paths
  assign gain = GAIN_WIDTH'(pair_best_q) - GAIN_WIDTH'(single_best_q);
  assign chosen_fit = fit_fp_two_paths ? pair_best_q : single_best_q;
  assign remainder = GAIN_WIDTH'(window_energy_q >> ENERGY_SHIFT) - GAIN_WIDTH'(chosen_fit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_fp_two_paths <= 1'b0;
    end else if (state_q == FIT_DECIDE) begin
      fit_fp_two_paths <= (gain > GAIN_WIDTH'(pair_best_q >>> GAIN_SHIFT)) && (gain > $signed(noise_level));
    end
  end

  // Set up the parabola through the winner and its sides
  assign sides_inside = fit_fp_two_paths ?
      ((pair_point_q != '0) && (pair_point_q != POINT_WIDTH'(FIT_PAIR_FIRST_POINTS - 1))
          && ((pair_second_q - pair_point_q) != POINT_WIDTH'(FIT_SPACING_MIN))) :
      ((single_point_q != '0) && (single_point_q != POINT_WIDTH'(FIT_POINTS - 1)));
  assign lower_fit = CURVE_WIDTH'(fit_fp_two_paths ? pair_side_q[0] : single_side_q[0]);
  assign upper_fit = CURVE_WIDTH'(fit_fp_two_paths ? pair_side_q[1] : single_side_q[1]);
  assign slope = upper_fit - lower_fit;
  assign curvature = (CURVE_WIDTH'(chosen_fit) <<< 1) - lower_fit - upper_fit;

  // Divide the slope by the curvature, one quotient bit a clock
  // The sides never exceed the winner, so the slope is at most the curvature
  // and three quotient bits are enough. A slope equal to the curvature gives 7
  // in place of 8, which rounds to the same offset of 4.
  assign doubled = slope_q << 1;

  always_ff @(posedge clk) begin
    if (state_q == FIT_CURVE) begin
      falling_q <= (slope < 0);
      slope_q <= (slope < 0) ? (CURVE_WIDTH + 1)'(-slope) : (CURVE_WIDTH + 1)'(slope);
      curvature_q <= (CURVE_WIDTH + 1)'(curvature);
      curve_ok_q <= sides_inside && (curvature > 0);
      quotient_q <= '0;
    end else if (state_q == FIT_DIVIDE) begin
      if (doubled >= curvature_q) begin
        slope_q <= doubled - curvature_q;
        quotient_q <= {quotient_q[QUOTIENT_WIDTH-2:0], 1'b1};
      end else begin
        slope_q <= doubled;
        quotient_q <= {quotient_q[QUOTIENT_WIDTH-2:0], 1'b0};
      end
    end
  end

  assign rounded_quotient = (quotient_q + 1'b1) >> 1;

  always_ff @(posedge clk) begin
    if (state_q == FIT_RESIDUAL) begin
      fit_fp_point <= fit_fp_two_paths ? pair_point_q : single_point_q;
      leftover_q   <= (remainder < 0) ? '0 : remainder;
      if (!curve_ok_q) begin
        fit_fp_offset <= '0;
      end else if (falling_q) begin
        fit_fp_offset <= -OFFSET_WIDTH'(rounded_quotient);
      end else begin
        fit_fp_offset <= OFFSET_WIDTH'(rounded_quotient);
      end
    end
  end

  // Express the residual in units of p
  always_comb begin
    if (residual_exponent < 0) begin
      residual_wide = WIDE_WIDTH'(leftover_q) >> (-residual_exponent);
    end else begin
      residual_wide = WIDE_WIDTH'(leftover_q) << residual_exponent;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FIT_DONE) begin
      fit_fp_residual <= (residual_wide[WIDE_WIDTH-1:POWER_WIDTH] != '0) ? RESIDUAL_MAX :
          residual_wide[POWER_WIDTH-1:0];
    end
  end

  // Step through the fit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FIT_IDLE;
      read_count_q <= '0;
      read_point_q <= '0;
      read_tap_q <= '0;
      side_step_q <= '0;
      divide_step_q <= '0;
      fit_fp_done <= 1'b0;
    end else if (fp_fit_flush) begin
      state_q <= FIT_IDLE;
      read_count_q <= '0;
      read_point_q <= '0;
      read_tap_q <= '0;
      side_step_q <= '0;
      divide_step_q <= '0;
      fit_fp_done <= 1'b0;
    end else begin
      fit_fp_done <= 1'b0;
      case (state_q)
        FIT_IDLE: begin
          if (fp_fit_start) begin
            state_q <= FIT_SCALE;
          end
        end
        FIT_SCALE: begin
          read_count_q <= '0;
          read_point_q <= '0;
          read_tap_q <= '0;
          side_step_q <= '0;
          state_q <= FIT_READ;
        end
        FIT_READ: begin
          read_count_q <= read_count_q + 1'b1;
          if (!read_energy) begin
            read_tap_q <= read_tap_q + 1'b1;
            if (read_tap_q == TAP_INDEX_WIDTH'(FIT_TEMPLATE_TAPS - 1)) begin
              read_point_q <= read_point_q + 1'b1;
            end
          end
          if (read_count_q == READ_COUNT_WIDTH'(READS - 1)) begin
            state_q <= FIT_SEARCH;
          end
        end
        FIT_SEARCH: begin
          if (issue_last) begin
            state_q <= FIT_DRAIN;
          end
        end
        FIT_DRAIN: begin
          if (search_valid_q == '0) begin
            state_q <= FIT_SIDES;
          end
        end
        FIT_SIDES: begin
          side_step_q <= side_step_q + 1'b1;
          if (side_step_q == SIDE_STEP_WIDTH'(SIDE_STEPS - 1)) begin
            state_q <= FIT_SETTLE;
          end
        end
        FIT_SETTLE: begin
          if (search_valid_q == '0) begin
            state_q <= FIT_DECIDE;
          end
        end
        FIT_DECIDE: state_q <= FIT_CURVE;
        FIT_CURVE: begin
          divide_step_q <= '0;
          state_q <= FIT_DIVIDE;
        end
        FIT_DIVIDE: begin
          divide_step_q <= divide_step_q + 1'b1;
          if (divide_step_q == STEP_COUNT_WIDTH'(QUOTIENT_STEPS - 1)) begin
            state_q <= FIT_RESIDUAL;
          end
        end
        FIT_RESIDUAL: state_q <= FIT_DONE;
        FIT_DONE: begin
          fit_fp_done <= 1'b1;
          state_q <= FIT_IDLE;
        end
        default: state_q <= FIT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FIT_SCALE) begin
      scale_q <= scale;
    end
  end

endmodule
