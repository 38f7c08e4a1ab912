// First-path phase difference

module mnr_rx_fp_angle
  import mnr_pkg::*;
#(
    parameter type estimate_t = mnr_iq27_t,
    parameter int NORM_WIDTH = 16,
    localparam int ANGLE_WIDTH = 16,
    localparam int ESTIMATE_WIDTH = $bits(estimate_t) / 2
) (
    input logic clk,
    input logic rst_n,

    input logic                         stamp_angle_flush,
    input logic                         stamp_angle_start,
    input estimate_t [NUM_ANTENNAS-1:0] stamp_angle_h,

    output logic                   angle_stamp_valid,
    output logic [ANGLE_WIDTH-1:0] angle_stamp_angle
);

  localparam int NORM_SHIFT_WIDTH = $clog2(ESTIMATE_WIDTH);
  localparam int PRODUCT_WIDTH = 2 * NORM_WIDTH;
  localparam int IN_WIDTH = PRODUCT_WIDTH + 1;
  localparam int WORK_WIDTH = IN_WIDTH + 3;
  localparam int LEAD_WIDTH = $clog2(IN_WIDTH);
  localparam int ITERATIONS = CORDIC_ITERATIONS;
  localparam int ITERATION_WIDTH = $clog2(ITERATIONS);
  localparam int PHASE_WIDTH = CORDIC_PHASE_WIDTH;
  localparam int ROUND_BITS = PHASE_WIDTH - ANGLE_WIDTH;
  localparam logic [PHASE_WIDTH-1:0] HALF_TURN = PHASE_WIDTH'(1) << (PHASE_WIDTH - 1);

  // Steps of one angle, one a clock
  localparam int STEP_PRODUCT_II = 0;
  localparam int STEP_PRODUCT_QQ = 1;
  localparam int STEP_PRODUCT_QI = 2;
  localparam int STEP_PRODUCT_IQ = 3;
  localparam int STEP_SUBTRACT = 4;
  localparam int STEP_NORMALIZE = 5;
  localparam int STEP_FOLD = 6;
  localparam int STEP_ROTATE = 7;
  localparam int STEP_RESULT = STEP_ROTATE + ITERATIONS;
  localparam int STEP_WIDTH = $clog2(STEP_RESULT + 1);

  logic [NUM_ANTENNAS-1:0][ESTIMATE_WIDTH-1:0] spread;
  logic [NUM_ANTENNAS-1:0][NORM_SHIFT_WIDTH-1:0] norm_shift;
  logic active_q;
  logic [STEP_WIDTH-1:0] step_q;
  logic signed [NORM_WIDTH-1:0] norm_i_q[NUM_ANTENNAS];
  logic signed [NORM_WIDTH-1:0] norm_q_q[NUM_ANTENNAS];
  logic signed [NORM_WIDTH-1:0] left;
  logic signed [NORM_WIDTH-1:0] right;
  logic signed [PRODUCT_WIDTH-1:0] product_q;
  logic signed [IN_WIDTH-1:0] real_q;
  logic signed [IN_WIDTH-1:0] imaginary_q;
  logic [IN_WIDTH-1:0] magnitude_real;
  logic [IN_WIDTH-1:0] magnitude_imaginary;
  logic [IN_WIDTH-1:0] magnitude_or;
  logic [LEAD_WIDTH-1:0] leading_zeros;
  logic [LEAD_WIDTH-1:0] lead_shift_q;
  logic zero_q;
  logic signed [WORK_WIDTH-1:0] shifted_x;
  logic signed [WORK_WIDTH-1:0] shifted_y;
  logic signed [WORK_WIDTH-1:0] x_q;
  logic signed [WORK_WIDTH-1:0] y_q;
  logic [PHASE_WIDTH-1:0] phase_q;
  logic [ITERATION_WIDTH-1:0] iteration;
  logic signed [WORK_WIDTH-1:0] x_step;
  logic signed [WORK_WIDTH-1:0] y_step;
  logic [ANGLE_WIDTH-1:0] rounded_angle;

  // Find the shift that brings each antenna into 16 bits
  // Each antenna is scaled on its own, which keeps the angle of the product.
  always_comb begin
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      spread[a] = (stamp_angle_h[a].i ^ {ESTIMATE_WIDTH{stamp_angle_h[a].i[ESTIMATE_WIDTH-1]}})
                | (stamp_angle_h[a].q ^ {ESTIMATE_WIDTH{stamp_angle_h[a].q[ESTIMATE_WIDTH-1]}});
      norm_shift[a] = '0;
      for (int b = NORM_WIDTH - 1; b < ESTIMATE_WIDTH; b++) begin
        if (spread[a][b]) begin
          norm_shift[a] = NORM_SHIFT_WIDTH'(b - NORM_WIDTH + 2);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stamp_angle_start) begin
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        norm_i_q[a] <= NORM_WIDTH'(stamp_angle_h[a].i >>> norm_shift[a]);
        norm_q_q[a] <= NORM_WIDTH'(stamp_angle_h[a].q >>> norm_shift[a]);
      end
    end
  end

  // Step sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      step_q   <= '0;
    end else if (stamp_angle_flush) begin
      active_q <= 1'b0;
      step_q   <= '0;
    end else if (stamp_angle_start) begin
      active_q <= 1'b1;
      step_q   <= '0;
    end else if (active_q) begin
      step_q <= step_q + 1'b1;
      if (step_q == STEP_WIDTH'(STEP_RESULT)) begin
        active_q <= 1'b0;
      end
    end
  end

  // Multiply antenna 0 by the conjugate of antenna 1, one product a clock
  always_comb begin
    left  = norm_q_q[0];
    right = norm_q_q[1];
    case (step_q)
      STEP_WIDTH'(STEP_PRODUCT_II): begin
        left  = norm_i_q[0];
        right = norm_i_q[1];
      end
      STEP_WIDTH'(STEP_PRODUCT_QI): begin
        right = norm_i_q[1];
      end
      STEP_WIDTH'(STEP_PRODUCT_IQ): begin
        left = norm_i_q[0];
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (active_q && (step_q <= STEP_WIDTH'(STEP_PRODUCT_IQ))) begin
      product_q <= left * right;
    end
  end

  // Sum the products a clock behind the multiplier
  always_ff @(posedge clk) begin
    if (active_q) begin
      case (step_q)
        STEP_WIDTH'(STEP_PRODUCT_QQ): real_q <= IN_WIDTH'(product_q);
        STEP_WIDTH'(STEP_PRODUCT_QI): real_q <= real_q + IN_WIDTH'(product_q);
        STEP_WIDTH'(STEP_PRODUCT_IQ): imaginary_q <= IN_WIDTH'(product_q);
        STEP_WIDTH'(STEP_SUBTRACT): imaginary_q <= imaginary_q - IN_WIDTH'(product_q);
        default: ;
      endcase
    end
  end

  // Count leading zeros of the larger magnitude
  always_comb begin
    magnitude_real = real_q[IN_WIDTH-1] ? IN_WIDTH'(-real_q) : IN_WIDTH'(real_q);
    magnitude_imaginary = imaginary_q[IN_WIDTH-1] ? IN_WIDTH'(-imaginary_q) : IN_WIDTH'(imaginary_q);
    magnitude_or = magnitude_real | magnitude_imaginary;
    leading_zeros = '0;
    for (int bit_index = 0; bit_index < IN_WIDTH; bit_index++) begin
      if (magnitude_or[bit_index]) begin
        leading_zeros = LEAD_WIDTH'(IN_WIDTH - 1 - bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (active_q && (step_q == STEP_WIDTH'(STEP_NORMALIZE))) begin
      lead_shift_q <= leading_zeros;
      zero_q <= (magnitude_or == '0);
    end
  end

  // Shift up to full scale and fold the left half-plane by a half turn
  assign shifted_x = WORK_WIDTH'(real_q) <<< lead_shift_q;
  assign shifted_y = WORK_WIDTH'(imaginary_q) <<< lead_shift_q;

  // Rotate towards the positive real axis, one iteration a clock
  assign iteration = ITERATION_WIDTH'(step_q - STEP_WIDTH'(STEP_ROTATE));
  assign x_step = x_q >>> iteration;
  assign y_step = y_q >>> iteration;

  always_ff @(posedge clk) begin
    if (active_q && (step_q == STEP_WIDTH'(STEP_FOLD))) begin
      if (shifted_x < 0) begin
        x_q <= -shifted_x;
        y_q <= -shifted_y;
        phase_q <= HALF_TURN;
      end else begin
        x_q <= shifted_x;
        y_q <= shifted_y;
        phase_q <= '0;
      end
    end else if (active_q && (step_q >= STEP_WIDTH'(STEP_ROTATE)) && (step_q < STEP_WIDTH'(STEP_RESULT))) begin
      if (!y_q[WORK_WIDTH-1]) begin
        x_q <= x_q + y_step;
        y_q <= y_q - x_step;
        phase_q <= phase_q + CORDIC_ATAN_TABLE[iteration];
      end else begin
        x_q <= x_q - y_step;
        y_q <= y_q + x_step;
        phase_q <= phase_q - CORDIC_ATAN_TABLE[iteration];
      end
    end
  end

  // Round half up to the output resolution
  assign rounded_angle = phase_q[PHASE_WIDTH-1:ROUND_BITS] + ANGLE_WIDTH'(phase_q[ROUND_BITS-1]);

  assign angle_stamp_valid = active_q && (step_q == STEP_WIDTH'(STEP_RESULT));
  assign angle_stamp_angle = zero_q ? '0 : rounded_angle;

endmodule
