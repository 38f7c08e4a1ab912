// Shift-and-add multiplier

module mnr_rx_sts_multiply #(
    parameter int A_WIDTH = 40,
    parameter int B_WIDTH = 32
) (
    input logic clk,
    input logic rst_n,

    input  logic                       mul_start,
    input  logic                       mul_abort,
    input  logic [        A_WIDTH-1:0] mul_a,
    input  logic [        B_WIDTH-1:0] mul_b,
    output logic                       mul_done,
    output logic [A_WIDTH+B_WIDTH-1:0] mul_product
);

  localparam int STEP_WIDTH = $clog2(B_WIDTH + 1);

  logic busy_q;
  logic [STEP_WIDTH-1:0] steps_q;
  logic [A_WIDTH-1:0] a_q;
  logic [A_WIDTH:0] high_q;
  logic [B_WIDTH-1:0] low_q;
  logic [A_WIDTH:0] high_added;

  // Add the multiplicand for a set multiplier bit, then shift right
  // One bit a clock keeps the adder at the multiplicand width.
  assign high_added = low_q[0] ? high_q + (A_WIDTH + 1)'(a_q) : high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      steps_q  <= '0;
      mul_done <= 1'b0;
    end else if (mul_abort) begin
      busy_q   <= 1'b0;
      steps_q  <= '0;
      mul_done <= 1'b0;
    end else begin
      mul_done <= 1'b0;
      if (mul_start) begin
        busy_q  <= 1'b1;
        steps_q <= STEP_WIDTH'(B_WIDTH);
      end else if (busy_q) begin
        steps_q <= steps_q - 1'b1;
        if (steps_q == STEP_WIDTH'(1)) begin
          busy_q   <= 1'b0;
          mul_done <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mul_start) begin
      a_q <= mul_a;
      high_q <= '0;
      low_q <= mul_b;
    end else if (busy_q) begin
      {high_q, low_q} <= {high_added, low_q} >> 1;
    end
  end

  assign mul_product = {high_q[A_WIDTH-1:0], low_q};

endmodule
