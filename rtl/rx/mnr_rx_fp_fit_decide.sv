// First-path fit decision

module mnr_rx_fp_fit_decide
  import mnr_pkg::*;
  import mnr_rx_fp_fit_table_pkg::*;
#(
    parameter  int POWER_WIDTH         = 32,
    parameter  int FIT_WIDTH           = 34,
    parameter  int WINDOW_ENERGY_WIDTH = 38,
    parameter  int SCALE_WIDTH         = 6,
    localparam int POINT_WIDTH         = $clog2(FIT_POINTS),
    localparam int OFFSET_WIDTH        = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [4:0] cfg_decide_shift,

    input logic fit_decide_flush,
    input logic fit_decide_clear,
    input logic fit_decide_decide,
    input logic fit_decide_curve,
    input logic fit_decide_divide,
    input logic fit_decide_residual,
    input logic fit_decide_publish,

    input logic                          fit_decide_valid_p5,
    input logic                          fit_decide_single_p5,
    input logic                          fit_decide_side_p5,
    input logic                          fit_decide_upper_p5,
    input logic        [POINT_WIDTH-1:0] fit_decide_point_p5,
    input logic        [POINT_WIDTH-1:0] fit_decide_second_p5,
    input logic signed [  FIT_WIDTH-1:0] fit_decide_fit_p5,

    input logic signed [        SCALE_WIDTH-1:0] fit_decide_scale,
    input logic        [WINDOW_ENERGY_WIDTH-1:0] fit_decide_energy,
    input logic        [        POWER_WIDTH-1:0] fit_decide_floor,

    output logic [ POINT_WIDTH-1:0] decide_fit_single_point,
    output logic [ POINT_WIDTH-1:0] decide_fit_pair_point,
    output logic [ POINT_WIDTH-1:0] decide_fit_pair_second,
    output logic                    decide_fit_two_paths,
    output logic [ POINT_WIDTH-1:0] decide_fit_point,
    output logic [OFFSET_WIDTH-1:0] decide_fit_offset,
    output logic [ POWER_WIDTH-1:0] decide_fit_residual
);

  localparam int ENERGY_SHIFT = 8;
  localparam int GAIN_WIDTH = FIT_WIDTH + 1;
  localparam int GAIN_SHIFT = 7;
  localparam int EXPONENT_WIDTH = 8;
  localparam int NOISE_EXPONENT_BIAS = 5;
  localparam int SHIFT_SPAN = 64;
  localparam int WIDE_WIDTH = GAIN_WIDTH + SHIFT_SPAN;
  localparam logic [POWER_WIDTH-1:0] RESIDUAL_MAX = '1;
  localparam int CURVE_WIDTH = FIT_WIDTH + 2;
  localparam int QUOTIENT_STEPS = 3;
  localparam int QUOTIENT_WIDTH = QUOTIENT_STEPS + 1;

  logic single_found_q;
  logic pair_found_q;
  logic signed [FIT_WIDTH-1:0] single_best_q;
  logic signed [FIT_WIDTH-1:0] pair_best_q;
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

  // Keep the best of each kind, the earlier candidate on a tie
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_found_q <= 1'b0;
      pair_found_q   <= 1'b0;
    end else if (fit_decide_flush || fit_decide_clear) begin
      single_found_q <= 1'b0;
      pair_found_q   <= 1'b0;
    end else if (fit_decide_valid_p5 && !fit_decide_side_p5) begin
      if (fit_decide_single_p5) begin
        single_found_q <= 1'b1;
      end else begin
        pair_found_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fit_decide_valid_p5 && !fit_decide_side_p5) begin
      if (fit_decide_single_p5 && (!single_found_q || (fit_decide_fit_p5 > single_best_q))) begin
        single_best_q <= fit_decide_fit_p5;
        decide_fit_single_point <= fit_decide_point_p5;
      end
      if (!fit_decide_single_p5 && (!pair_found_q || (fit_decide_fit_p5 > pair_best_q))) begin
        pair_best_q <= fit_decide_fit_p5;
        decide_fit_pair_point <= fit_decide_point_p5;
        decide_fit_pair_second <= fit_decide_second_p5;
      end
    end
  end

  // Keep the fits beside each winner
  always_ff @(posedge clk) begin
    if (fit_decide_valid_p5 && fit_decide_side_p5) begin
      if (fit_decide_single_p5) begin
        single_side_q[fit_decide_upper_p5] <= fit_decide_fit_p5;
      end else begin
        pair_side_q[fit_decide_upper_p5] <= fit_decide_fit_p5;
      end
    end
  end

  // Bring the noise floor into fit units
  assign noise_exponent = $signed(
      EXPONENT_WIDTH'({cfg_decide_shift, 1'b0})
  ) - (EXPONENT_WIDTH'(fit_decide_scale) <<< 1) - EXPONENT_WIDTH'(NOISE_EXPONENT_BIAS);
  assign residual_exponent = (EXPONENT_WIDTH'(fit_decide_scale) <<< 1) + EXPONENT_WIDTH'(ENERGY_SHIFT) - $signed(
      EXPONENT_WIDTH'({cfg_decide_shift, 1'b0})
  );

  always_comb begin
    if (noise_exponent < 0) begin
      noise_wide = WIDE_WIDTH'(fit_decide_floor) >> (-noise_exponent);
    end else if (noise_exponent >= EXPONENT_WIDTH'(SHIFT_SPAN)) begin
      noise_wide = (fit_decide_floor == '0) ? '0 : '1;
    end else begin
      noise_wide = WIDE_WIDTH'(fit_decide_floor) << noise_exponent;
    end
    noise_level = (noise_wide[WIDE_WIDTH-1:GAIN_WIDTH-1] != '0) ? {1'b0, {(GAIN_WIDTH - 1) {1'b1}}} :
        noise_wide[GAIN_WIDTH-1:0];
  end

  // Decide between one and two paths
  assign gain = GAIN_WIDTH'(pair_best_q) - GAIN_WIDTH'(single_best_q);
  assign chosen_fit = decide_fit_two_paths ? pair_best_q : single_best_q;
  assign remainder = GAIN_WIDTH'(fit_decide_energy >> ENERGY_SHIFT) - GAIN_WIDTH'(chosen_fit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_fit_two_paths <= 1'b0;
    end else if (fit_decide_decide) begin
      decide_fit_two_paths <= (gain > GAIN_WIDTH'(pair_best_q >>> GAIN_SHIFT)) &&
          (gain > $signed(noise_level));
    end
  end

  // Set up the parabola through the winner and its sides
  assign sides_inside = decide_fit_two_paths ?
      ((decide_fit_pair_point != '0) && (decide_fit_pair_point != POINT_WIDTH'(FIT_PAIR_FIRST_POINTS - 1))
          && ((decide_fit_pair_second - decide_fit_pair_point) != POINT_WIDTH'(FIT_SPACING_MIN))) :
      ((decide_fit_single_point != '0) && (decide_fit_single_point != POINT_WIDTH'(FIT_POINTS - 1)));
  assign lower_fit = CURVE_WIDTH'(decide_fit_two_paths ? pair_side_q[0] : single_side_q[0]);
  assign upper_fit = CURVE_WIDTH'(decide_fit_two_paths ? pair_side_q[1] : single_side_q[1]);
  assign slope = upper_fit - lower_fit;
  assign curvature = (CURVE_WIDTH'(chosen_fit) <<< 1) - lower_fit - upper_fit;

  // Divide the slope by the curvature, one quotient bit a clock
  // The sides never exceed the winner, so the slope is at most the curvature
  // and three quotient bits are enough. A slope equal to the curvature gives 7
  // in place of 8, which rounds to the same offset of 4.
  assign doubled = slope_q << 1;

  always_ff @(posedge clk) begin
    if (fit_decide_curve) begin
      falling_q <= (slope < 0);
      slope_q <= (slope < 0) ? (CURVE_WIDTH + 1)'(-slope) : (CURVE_WIDTH + 1)'(slope);
      curvature_q <= (CURVE_WIDTH + 1)'(curvature);
      curve_ok_q <= sides_inside && (curvature > 0);
      quotient_q <= '0;
    end else if (fit_decide_divide) begin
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
    if (fit_decide_residual) begin
      decide_fit_point <= decide_fit_two_paths ? decide_fit_pair_point : decide_fit_single_point;
      leftover_q <= (remainder < 0) ? '0 : remainder;
      if (!curve_ok_q) begin
        decide_fit_offset <= '0;
      end else if (falling_q) begin
        decide_fit_offset <= -OFFSET_WIDTH'(rounded_quotient);
      end else begin
        decide_fit_offset <= OFFSET_WIDTH'(rounded_quotient);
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
    if (fit_decide_publish) begin
      decide_fit_residual <= (residual_wide[WIDE_WIDTH-1:POWER_WIDTH] != '0) ? RESIDUAL_MAX :
          residual_wide[POWER_WIDTH-1:0];
    end
  end

endmodule
