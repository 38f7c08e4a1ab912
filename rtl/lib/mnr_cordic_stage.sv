// Vectoring CORDIC stage

module mnr_cordic_stage
  import mnr_pkg::*;
#(
    parameter int IN_WIDTH = 24,
    localparam int ITERATION_WIDTH = $clog2(CORDIC_ITERATIONS),
    localparam int ANGLE_WIDTH = 16
) (
    input logic clk,

    input logic                              client_cordic_load,
    input logic signed [       IN_WIDTH-1:0] client_cordic_i,
    input logic signed [       IN_WIDTH-1:0] client_cordic_q,
    input logic                              client_cordic_rotate,
    input logic        [ITERATION_WIDTH-1:0] client_cordic_iteration,
    input logic                              client_cordic_round,

    output logic [ANGLE_WIDTH-1:0] cordic_client_angle
);

  localparam int PHASE_WIDTH = CORDIC_PHASE_WIDTH;
  localparam int ROUND_BITS = PHASE_WIDTH - ANGLE_WIDTH;
  localparam int SHIFT_WIDTH = $clog2(IN_WIDTH);

  // Normalized input fits IN_WIDTH + 1 bits, the gain of 1.65 and the fold add two more
  localparam int WORK_WIDTH = IN_WIDTH + 3;

  localparam logic [PHASE_WIDTH-1:0] HALF_TURN = PHASE_WIDTH'(1) << (PHASE_WIDTH - 1);

  typedef logic signed [WORK_WIDTH-1:0] work_t;

  // Count leading zeros of the larger magnitude
  logic [IN_WIDTH-1:0] magnitude_i, magnitude_q, magnitude_or;
  logic [SHIFT_WIDTH-1:0] leading_zeros;

  always_comb begin
    magnitude_i = client_cordic_i[IN_WIDTH-1] ?
        IN_WIDTH'(-client_cordic_i) : IN_WIDTH'(client_cordic_i);
    magnitude_q = client_cordic_q[IN_WIDTH-1] ?
        IN_WIDTH'(-client_cordic_q) : IN_WIDTH'(client_cordic_q);
    magnitude_or = magnitude_i | magnitude_q;
    leading_zeros = '0;
    for (int bit_index = 0; bit_index < IN_WIDTH; bit_index++) begin
      if (magnitude_or[bit_index]) begin
        leading_zeros = SHIFT_WIDTH'(IN_WIDTH - 1 - bit_index);
      end
    end
  end

  // Fold the left half-plane by a half turn
  // The fold is decided on the sign of I before the shift, which keeps the
  // sign, so the negation runs beside the leading-zero count.
  logic fold;
  work_t folded_i, folded_q;

  assign fold = client_cordic_i[IN_WIDTH-1];
  assign folded_i = fold ? -work_t'(client_cordic_i) : work_t'(client_cordic_i);
  assign folded_q = fold ? -work_t'(client_cordic_q) : work_t'(client_cordic_q);

  // Rotate towards the positive real axis
  logic zero_q;
  work_t x_q, y_q, x_next, y_next;
  logic [PHASE_WIDTH-1:0] phase_q, phase_next;

  always_comb begin
    x_next = x_q;
    y_next = y_q;
    phase_next = phase_q;
    if (client_cordic_rotate) begin
      if (!y_q[WORK_WIDTH-1]) begin
        x_next = x_q + (y_q >>> client_cordic_iteration);
        y_next = y_q - (x_q >>> client_cordic_iteration);
        phase_next = phase_q + CORDIC_ATAN_TABLE[client_cordic_iteration];
      end else begin
        x_next = x_q - (y_q >>> client_cordic_iteration);
        y_next = y_q + (x_q >>> client_cordic_iteration);
        phase_next = phase_q - CORDIC_ATAN_TABLE[client_cordic_iteration];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (client_cordic_load) begin
      zero_q  <= magnitude_or == '0;
      x_q     <= folded_i <<< leading_zeros;
      y_q     <= folded_q <<< leading_zeros;
      phase_q <= fold ? HALF_TURN : '0;
    end else if (client_cordic_rotate) begin
      x_q     <= x_next;
      y_q     <= y_next;
      phase_q <= phase_next;
    end
  end

  // Round half up to the output resolution
  always_ff @(posedge clk) begin
    if (client_cordic_round) begin
      cordic_client_angle <= zero_q ? '0 :
          phase_next[PHASE_WIDTH-1:ROUND_BITS] + ANGLE_WIDTH'(phase_next[ROUND_BITS-1]);
    end
  end

endmodule
