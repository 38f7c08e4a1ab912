// Vectoring CORDIC of fixed latency

module mnr_cordic
  import mnr_pkg::*;
#(
    parameter int IN_WIDTH = 24,
    parameter int TAG_WIDTH = 1,
    parameter int LATENCY = CORDIC_ITERATIONS + 4,
    localparam int ANGLE_WIDTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                        client_cordic_flush,
    input logic                        client_cordic_valid,
    input logic signed [ IN_WIDTH-1:0] client_cordic_i,
    input logic signed [ IN_WIDTH-1:0] client_cordic_q,
    input logic        [TAG_WIDTH-1:0] client_cordic_tag,

    output logic                   cordic_client_busy,
    output logic                   cordic_client_valid,
    output logic [ANGLE_WIDTH-1:0] cordic_client_angle,
    output logic [  TAG_WIDTH-1:0] cordic_client_tag
);

  localparam int ITERATIONS = CORDIC_ITERATIONS;
  localparam int ITERATION_WIDTH = $clog2(ITERATIONS);
  localparam int COUNT_WIDTH = $clog2(LATENCY);
  localparam logic [COUNT_WIDTH-1:0] ROUND_COUNT = COUNT_WIDTH'(LATENCY - 1);

  if (LATENCY < ITERATIONS + 1) begin : g_latency_check
    $error("mnr_cordic: LATENCY must cover the load and every iteration");
  end

  // Count the clocks of the angle in flight
  // The load takes the count to 1, the iterations run at counts 1 to 16 and
  // the angle is rounded at the last count. A new input restarts the count,
  // so the client must wait until busy falls.
  logic [COUNT_WIDTH-1:0] count_q;
  logic rotate;
  logic round;

  assign rotate = count_q != '0 && count_q <= COUNT_WIDTH'(ITERATIONS);
  assign round = count_q == ROUND_COUNT;
  assign cordic_client_busy = count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (client_cordic_flush) begin
      count_q <= '0;
    end else if (client_cordic_valid) begin
      count_q <= COUNT_WIDTH'(1);
    end else if (round) begin
      count_q <= '0;
    end else if (count_q != '0) begin
      count_q <= count_q + 1'b1;
    end
  end

  // Hold the tag until the next input
  always_ff @(posedge clk) begin
    if (client_cordic_valid) begin
      cordic_client_tag <= client_cordic_tag;
    end
  end

  // Normalize, fold, rotate and round
  mnr_cordic_stage #(
      .IN_WIDTH(IN_WIDTH)
  ) u_stage (
      .clk                    (clk),
      .client_cordic_load     (client_cordic_valid),
      .client_cordic_i        (client_cordic_i),
      .client_cordic_q        (client_cordic_q),
      .client_cordic_rotate   (rotate),
      .client_cordic_iteration(ITERATION_WIDTH'(count_q - 1'b1)),
      .client_cordic_round    (round),
      .cordic_client_angle    (cordic_client_angle)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_client_valid <= 1'b0;
    end else begin
      cordic_client_valid <= round && !client_cordic_flush;
    end
  end

endmodule
