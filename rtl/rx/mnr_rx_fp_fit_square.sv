// First-path point powers

module mnr_rx_fp_fit_square
  import mnr_pkg::*;
  import mnr_rx_fp_fit_table_pkg::*;
#(
    parameter  int SCALED_WIDTH = 16,
    localparam int POINT_WIDTH  = $clog2(FIT_POINTS),
    localparam int COMPONENTS   = 2 * NUM_ANTENNAS
) (
    input logic clk,
    input logic rst_n,

    input logic                               fit_square_flush,
    input logic                               fit_square_write,
    input logic [            POINT_WIDTH-1:0] fit_square_point,
    input logic [COMPONENTS*SCALED_WIDTH-1:0] fit_square_correlation,

    input logic                   fit_square_read_p2,
    input logic [POINT_WIDTH-1:0] fit_square_read_point_p2,

    output logic signed [SCALED_WIDTH-1:0] square_fit_power_p3
);

  localparam int PRODUCT_WIDTH = 2 * SCALED_WIDTH;
  localparam int SUM_WIDTH = PRODUCT_WIDTH + 2;
  localparam int POWER_SHIFT = SCALED_WIDTH;
  localparam int COUNT_WIDTH = $clog2(COMPONENTS);
  localparam int POWER_DEPTH = 32;
  localparam int POWER_ADDR_WIDTH = $clog2(POWER_DEPTH);
  localparam int POWER_WORD_WIDTH = 46;

  typedef logic signed [SCALED_WIDTH-1:0] scaled_t;

  logic active_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic [POINT_WIDTH-1:0] point_q;
  scaled_t operand_q[COMPONENTS];
  logic valid_p1;
  logic first_p1;
  logic last_p1;
  logic [POINT_WIDTH-1:0] point_p1;
  logic signed [PRODUCT_WIDTH-1:0] product_p1;
  logic signed [SUM_WIDTH-1:0] sum_q;
  logic signed [SUM_WIDTH-1:0] sum_next;
  scaled_t power;
  scaled_t even_power_q;
  logic power_write;
  logic [POWER_WORD_WIDTH-1:0] power_write_word;
  logic odd_p3;
  // Two points fill 32 of the 46 bits of a power word
  // verilator lint_off UNUSEDSIGNAL
  logic [POWER_WORD_WIDTH-1:0] power_read_word;
  // verilator lint_on UNUSEDSIGNAL

  // Step through the four components of a new point
  // A point completes every eight clocks and its squares take six, so the
  // power P of every point is stored before the search reads it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      count_q  <= '0;
      valid_p1 <= 1'b0;
    end else if (fit_square_flush) begin
      active_q <= 1'b0;
      count_q  <= '0;
      valid_p1 <= 1'b0;
    end else begin
      valid_p1 <= active_q;
      if (fit_square_write) begin
        active_q <= 1'b1;
        count_q  <= '0;
      end else if (active_q) begin
        count_q <= count_q + 1'b1;
        if (count_q == COUNT_WIDTH'(COMPONENTS - 1)) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fit_square_write) begin
      point_q <= fit_square_point;
      for (int c = 0; c < COMPONENTS; c++) begin
        operand_q[c] <= fit_square_correlation[c*SCALED_WIDTH+:SCALED_WIDTH];
      end
    end
  end

  // Square one component a clock
  always_ff @(posedge clk) begin
    if (active_q) begin
      product_p1 <= operand_q[count_q] * operand_q[count_q];
      first_p1   <= (count_q == '0);
      last_p1    <= (count_q == COUNT_WIDTH'(COMPONENTS - 1));
      point_p1   <= point_q;
    end
  end

  // Sum the squares a clock behind
  assign sum_next = (first_p1 ? SUM_WIDTH'(0) : sum_q) + SUM_WIDTH'(product_p1);
  assign power = SCALED_WIDTH'(sum_next >>> POWER_SHIFT);

  always_ff @(posedge clk) begin
    if (valid_p1) begin
      sum_q <= sum_next;
    end
  end

  // Store P in pairs of points
  // The register file has no write mask, so an even point waits for its odd
  // neighbour and both are written together.
  assign power_write = valid_p1 && last_p1 && point_p1[0];
  assign power_write_word = POWER_WORD_WIDTH'({power, even_power_q});

  always_ff @(posedge clk) begin
    if (valid_p1 && last_p1 && !point_p1[0]) begin
      even_power_q <= power;
    end
  end

  mnr_ram_1r1w #(
      .DEPTH(POWER_DEPTH),
      .WIDTH(POWER_WORD_WIDTH)
  ) u_power (
      .clk         (clk),
      .read_enable (fit_square_read_p2),
      .read_addr   (POWER_ADDR_WIDTH'(fit_square_read_point_p2 >> 1)),
      .read_data   (power_read_word),
      .write_enable(power_write),
      .write_addr  (POWER_ADDR_WIDTH'(point_p1 >> 1)),
      .write_data  (power_write_word)
  );

  always_ff @(posedge clk) begin
    if (fit_square_read_p2) begin
      odd_p3 <= fit_square_read_point_p2[0];
    end
  end

  assign square_fit_power_p3 = odd_p3 ? power_read_word[SCALED_WIDTH+:SCALED_WIDTH] :
      power_read_word[0+:SCALED_WIDTH];

endmodule
