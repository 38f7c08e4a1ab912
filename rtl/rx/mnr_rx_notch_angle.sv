// Notch angle CORDIC

module mnr_rx_notch_angle
  import mnr_pkg::*;
#(
    parameter int IN_WIDTH = 16,
    localparam int ANGLE_WIDTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                       adapt_angle_flush,
    input logic                       adapt_angle_valid,
    input logic signed [IN_WIDTH-1:0] adapt_angle_i,
    input logic signed [IN_WIDTH-1:0] adapt_angle_q,

    output logic                   angle_adapt_valid,
    output logic [ANGLE_WIDTH-1:0] angle_adapt_angle
);

  // One angle is needed per search window of 256 clocks, so a single stage runs the
  // iterations one after another. The result leaves 20 clocks after its request, as from
  // the pipelined CORDIC of the acquisition unit.
  localparam int ITERATIONS = CORDIC_ITERATIONS;
  localparam int PHASE_WIDTH = CORDIC_PHASE_WIDTH;
  localparam int ROUND_BITS = PHASE_WIDTH - ANGLE_WIDTH;
  localparam int WORK_WIDTH = IN_WIDTH + 3;
  localparam int SHIFT_WIDTH = $clog2(IN_WIDTH);
  localparam int STEP_WIDTH = $clog2(ITERATIONS);
  localparam int COUNT_WIDTH = 5;
  localparam logic [COUNT_WIDTH-1:0] LAST_STEP = COUNT_WIDTH'(ITERATIONS);
  localparam logic [COUNT_WIDTH-1:0] ROUND_COUNT = COUNT_WIDTH'(ITERATIONS + 2);
  localparam logic [PHASE_WIDTH-1:0] HALF_TURN = PHASE_WIDTH'(1) << (PHASE_WIDTH - 1);


  // Count leading zeros of the larger magnitude
  logic [IN_WIDTH-1:0] magnitude_i, magnitude_q, magnitude_or;
  logic [SHIFT_WIDTH-1:0] leading_zeros;

  always_comb begin
    magnitude_i = adapt_angle_i[IN_WIDTH-1] ? IN_WIDTH'(-adapt_angle_i) : IN_WIDTH'(adapt_angle_i);
    magnitude_q = adapt_angle_q[IN_WIDTH-1] ? IN_WIDTH'(-adapt_angle_q) : IN_WIDTH'(adapt_angle_q);
    magnitude_or = magnitude_i | magnitude_q;
    leading_zeros = '0;
    for (int bit_index = 0; bit_index < IN_WIDTH; bit_index++) begin
      if (magnitude_or[bit_index]) begin
        leading_zeros = SHIFT_WIDTH'(IN_WIDTH - 1 - bit_index);
      end
    end
  end

  // Sequence the normalization, the fold, the iterations and the rounding
  logic [COUNT_WIDTH-1:0] count_q;
  logic busy_q;
  logic zero_q;
  logic signed [WORK_WIDTH-1:0] x_q, y_q;
  logic [PHASE_WIDTH-1:0] phase_q;
  logic [STEP_WIDTH-1:0] step;
  logic last;

  assign step = STEP_WIDTH'(count_q - 1'b1);
  assign last = busy_q && count_q == ROUND_COUNT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      count_q <= '0;
    end else if (adapt_angle_flush || last) begin
      busy_q  <= 1'b0;
      count_q <= '0;
    end else if (adapt_angle_valid) begin
      busy_q  <= 1'b1;
      count_q <= '0;
    end else if (busy_q) begin
      count_q <= count_q + 1'b1;
    end
  end

  // Clock 0 of a request folds the left half-plane by a half turn, and clocks 1 to 16 rotate
  // towards the positive real axis
  always_ff @(posedge clk) begin
    if (adapt_angle_valid) begin
      zero_q  <= magnitude_or == '0;
      x_q     <= WORK_WIDTH'(adapt_angle_i) <<< leading_zeros;
      y_q     <= WORK_WIDTH'(adapt_angle_q) <<< leading_zeros;
      phase_q <= '0;
    end else if (busy_q && count_q == '0) begin
      if (x_q < 0) begin
        x_q     <= -x_q;
        y_q     <= -y_q;
        phase_q <= HALF_TURN;
      end
    end else if (busy_q && count_q <= LAST_STEP) begin
      if (!y_q[WORK_WIDTH-1]) begin
        x_q     <= x_q + (y_q >>> step);
        y_q     <= y_q - (x_q >>> step);
        phase_q <= phase_q + CORDIC_ATAN_TABLE[step];
      end else begin
        x_q     <= x_q - (y_q >>> step);
        y_q     <= y_q + (x_q >>> step);
        phase_q <= phase_q - CORDIC_ATAN_TABLE[step];
      end
    end
  end

  // Round half up to the output resolution
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_adapt_valid <= 1'b0;
      angle_adapt_angle <= '0;
    end else begin
      angle_adapt_valid <= last && !adapt_angle_flush;
      if (last) begin
        angle_adapt_angle <= zero_q ? '0 : phase_q[PHASE_WIDTH-1:ROUND_BITS] +
            ANGLE_WIDTH'(phase_q[ROUND_BITS-1]);
      end
    end
  end

endmodule
