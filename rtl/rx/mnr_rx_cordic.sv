// Vectoring CORDIC

module mnr_rx_cordic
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

    output logic                   cordic_acq_valid,
    output logic [ANGLE_WIDTH-1:0] cordic_acq_angle,
    output logic [  TAG_WIDTH-1:0] cordic_acq_tag
);

  localparam int ITERATIONS = CORDIC_ITERATIONS;
  localparam int PHASE_WIDTH = CORDIC_PHASE_WIDTH;
  localparam int ROUND_BITS = PHASE_WIDTH - ANGLE_WIDTH;
  localparam int SHIFT_WIDTH = $clog2(IN_WIDTH);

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

  logic          [   IN_WIDTH-1:0] magnitude_i;
  logic          [   IN_WIDTH-1:0] magnitude_q;
  logic          [   IN_WIDTH-1:0] magnitude_or;
  logic          [SHIFT_WIDTH-1:0] leading_zeros;
  norm_stage_t                     norm_p1;
  rotate_stage_t                   shift_p2;
  rotate_stage_t                   fold_p3;
  rotate_stage_t [   ITERATIONS:0] iter_p;
  logic          [   ITERATIONS:0] iter_valid_p;
  logic                            norm_valid_p1;
  logic                            shift_valid_p2;
  logic                            fold_valid_p3;
  logic          [ANGLE_WIDTH-1:0] rounded_angle;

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

  assign iter_p[0] = fold_p3;
  assign iter_valid_p[0] = fold_valid_p3;

  // Rotate towards the positive real axis, one iteration a stage
  for (genvar step = 0; step < ITERATIONS; step++) begin : g_iteration
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        iter_valid_p[step+1] <= 1'b0;
      end else begin
        iter_valid_p[step+1] <= iter_valid_p[step] && !acq_cordic_flush;
      end
    end

    always_ff @(posedge clk) begin
      if (iter_valid_p[step]) begin
        iter_p[step+1].zero <= iter_p[step].zero;
        iter_p[step+1].tag  <= iter_p[step].tag;
        if (!iter_p[step].y[WORK_WIDTH-1]) begin
          iter_p[step+1].x     <= iter_p[step].x + (iter_p[step].y >>> step);
          iter_p[step+1].y     <= iter_p[step].y - (iter_p[step].x >>> step);
          iter_p[step+1].phase <= iter_p[step].phase + CORDIC_ATAN_TABLE[step];
        end else begin
          iter_p[step+1].x     <= iter_p[step].x - (iter_p[step].y >>> step);
          iter_p[step+1].y     <= iter_p[step].y + (iter_p[step].x >>> step);
          iter_p[step+1].phase <= iter_p[step].phase - CORDIC_ATAN_TABLE[step];
        end
      end
    end
  end

  // Round half up to the output resolution
  assign rounded_angle = iter_p[ITERATIONS].phase[PHASE_WIDTH-1:ROUND_BITS] +
      ANGLE_WIDTH'(iter_p[ITERATIONS].phase[ROUND_BITS-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_acq_valid <= 1'b0;
    end else begin
      cordic_acq_valid <= iter_valid_p[ITERATIONS] && !acq_cordic_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (iter_valid_p[ITERATIONS]) begin
      cordic_acq_angle <= iter_p[ITERATIONS].zero ? '0 : rounded_angle;
      cordic_acq_tag   <= iter_p[ITERATIONS].tag;
    end
  end

endmodule
