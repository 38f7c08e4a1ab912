// Vectoring CORDIC of acquisition, one stage reused

module mnr_rx_acq_cordic
  import mnr_pkg::*;
#(
    parameter int IN_WIDTH = 24,
    parameter int TAG_WIDTH = 1,
    localparam int ANGLE_WIDTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                        acq_cordic_flush,
    input logic                        acq_cordic_valid,
    input logic signed [ IN_WIDTH-1:0] acq_cordic_i,
    input logic signed [ IN_WIDTH-1:0] acq_cordic_q,
    input logic        [TAG_WIDTH-1:0] acq_cordic_tag,

    output logic                   cordic_acq_busy,
    output logic                   cordic_acq_valid,
    output logic [ANGLE_WIDTH-1:0] cordic_acq_angle,
    output logic [  TAG_WIDTH-1:0] cordic_acq_tag
);

  localparam int ITERATIONS = CORDIC_ITERATIONS;
  localparam int PHASE_WIDTH = CORDIC_PHASE_WIDTH;
  localparam int ROUND_BITS = PHASE_WIDTH - ANGLE_WIDTH;
  localparam int SHIFT_WIDTH = $clog2(IN_WIDTH);
  localparam int ITERATION_WIDTH = $clog2(ITERATIONS + 1);
  localparam int STEP_WIDTH = $clog2(ITERATIONS);

  // Normalized input fits IN_WIDTH + 1 bits, the gain of 1.65 and the fold add two more
  localparam int WORK_WIDTH = IN_WIDTH + 3;

  localparam logic [PHASE_WIDTH-1:0] HALF_TURN = PHASE_WIDTH'(1) << (PHASE_WIDTH - 1);


  typedef struct packed {
    logic zero;
    logic signed [IN_WIDTH-1:0] i;
    logic signed [IN_WIDTH-1:0] q;
    logic [SHIFT_WIDTH-1:0] shift;
    logic [TAG_WIDTH-1:0] tag;
  } norm_stage_t;

  typedef struct packed {
    logic zero;
    logic signed [WORK_WIDTH-1:0] x;
    logic signed [WORK_WIDTH-1:0] y;
    logic [PHASE_WIDTH-1:0] phase;
    logic [TAG_WIDTH-1:0] tag;
  } rotate_stage_t;

  logic          [       IN_WIDTH-1:0] magnitude_i;
  logic          [       IN_WIDTH-1:0] magnitude_q;
  logic          [       IN_WIDTH-1:0] magnitude_or;
  logic          [    SHIFT_WIDTH-1:0] leading_zeros;
  norm_stage_t                         norm_p1;
  rotate_stage_t                       shift_p2;
  rotate_stage_t                       fold_p3;
  rotate_stage_t                       work_q;
  logic          [ITERATION_WIDTH-1:0] iteration_q;
  logic                                norm_valid_p1;
  logic                                shift_valid_p2;
  logic                                fold_valid_p3;
  logic          [    ANGLE_WIDTH-1:0] rounded_angle;

  // Count leading zeros of the larger magnitude
  always_comb begin
    magnitude_i   = acq_cordic_i[IN_WIDTH-1] ? IN_WIDTH'(-acq_cordic_i) : IN_WIDTH'(acq_cordic_i);
    magnitude_q   = acq_cordic_q[IN_WIDTH-1] ? IN_WIDTH'(-acq_cordic_q) : IN_WIDTH'(acq_cordic_q);
    magnitude_or  = magnitude_i | magnitude_q;
    leading_zeros = '0;
    for (int bit_index = 0; bit_index < IN_WIDTH; bit_index++) begin
      if (magnitude_or[bit_index]) begin
        leading_zeros = SHIFT_WIDTH'(IN_WIDTH - 1 - bit_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_p1 <= 1'b0;
    end else begin
      norm_valid_p1 <= acq_cordic_valid && !acq_cordic_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (acq_cordic_valid) begin
      norm_p1.zero  <= magnitude_or == '0;
      norm_p1.i     <= acq_cordic_i;
      norm_p1.q     <= acq_cordic_q;
      norm_p1.shift <= leading_zeros;
      norm_p1.tag   <= acq_cordic_tag;
    end
  end

  // Shift both components up to full scale
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_valid_p2 <= 1'b0;
    end else begin
      shift_valid_p2 <= norm_valid_p1 && !acq_cordic_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (norm_valid_p1) begin
      shift_p2.zero  <= norm_p1.zero;
      shift_p2.x     <= WORK_WIDTH'(norm_p1.i) <<< norm_p1.shift;
      shift_p2.y     <= WORK_WIDTH'(norm_p1.q) <<< norm_p1.shift;
      shift_p2.phase <= '0;
      shift_p2.tag   <= norm_p1.tag;
    end
  end

  // Fold the left half-plane by a half turn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_valid_p3 <= 1'b0;
    end else begin
      fold_valid_p3 <= shift_valid_p2 && !acq_cordic_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (shift_valid_p2) begin
      fold_p3.zero <= shift_p2.zero;
      fold_p3.tag  <= shift_p2.tag;
      if (shift_p2.x < 0) begin
        fold_p3.x     <= -shift_p2.x;
        fold_p3.y     <= -shift_p2.y;
        fold_p3.phase <= HALF_TURN;
      end else begin
        fold_p3.x     <= shift_p2.x;
        fold_p3.y     <= shift_p2.y;
        fold_p3.phase <= shift_p2.phase;
      end
    end
  end

  // Rotate towards the positive real axis, one iteration a clock
  // The iterations reuse one stage, so a new input must wait until the
  // previous angle is out. Acquisition decides at most once per frame.
  function automatic rotate_stage_t rotate(input rotate_stage_t value,
                                           input logic [STEP_WIDTH-1:0] step);
    rotate_stage_t result;
    result = value;
    if (!value.y[WORK_WIDTH-1]) begin
      result.x     = value.x + (value.y >>> step);
      result.y     = value.y - (value.x >>> step);
      result.phase = value.phase + CORDIC_ATAN_TABLE[step];
    end else begin
      result.x     = value.x - (value.y >>> step);
      result.y     = value.y + (value.x >>> step);
      result.phase = value.phase - CORDIC_ATAN_TABLE[step];
    end
    return result;
  endfunction

  assign cordic_acq_busy = norm_valid_p1 || shift_valid_p2 || fold_valid_p3 || iteration_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iteration_q <= '0;
    end else if (acq_cordic_flush) begin
      iteration_q <= '0;
    end else if (fold_valid_p3) begin
      iteration_q <= ITERATION_WIDTH'(1);
    end else if (iteration_q == ITERATION_WIDTH'(ITERATIONS)) begin
      iteration_q <= '0;
    end else if (iteration_q != '0) begin
      iteration_q <= iteration_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fold_valid_p3) begin
      work_q <= rotate(fold_p3, '0);
    end else if (iteration_q != '0 && iteration_q != ITERATION_WIDTH'(ITERATIONS)) begin
      work_q <= rotate(work_q, STEP_WIDTH'(iteration_q));
    end
  end

  // Round half up to the output resolution
  assign rounded_angle = work_q.phase[PHASE_WIDTH-1:ROUND_BITS] +
      ANGLE_WIDTH'(work_q.phase[ROUND_BITS-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_acq_valid <= 1'b0;
    end else begin
      cordic_acq_valid <= iteration_q == ITERATION_WIDTH'(ITERATIONS) && !acq_cordic_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (iteration_q == ITERATION_WIDTH'(ITERATIONS)) begin
      cordic_acq_angle <= work_q.zero ? '0 : rounded_angle;
      cordic_acq_tag   <= work_q.tag;
    end
  end

endmodule
