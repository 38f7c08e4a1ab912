// Header RAKE combiner

module mnr_rx_header_rake
  import mnr_pkg::*;
  import mnr_rx_header_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                             hdr_rake_flush,
    input  logic                             hdr_rake_weights_ready,
    input  rake_weights_t [NUM_ANTENNAS-1:0] hdr_rake_weights,
    input  logic                             hdr_rake_sums_valid,
    input  bit_sums_t                        hdr_rake_sums,
    output logic                             rake_hdr_pop,

    output logic                         rake_hdr_soft_valid,
    output logic signed [SOFT_WIDTH-1:0] rake_hdr_soft
);

  localparam int TERMS = NUM_ANTENNAS * RAKE_TAPS;
  localparam int TERM_INDEX_WIDTH = $clog2(TERMS);
  localparam int PRODUCT_WIDTH = SAMPLE_WIDTH + TAP_SUM_WIDTH;
  localparam int TERM_WIDTH = PRODUCT_WIDTH + 1;

  logic active_q;
  logic [TERM_INDEX_WIDTH-1:0] index_q;
  logic last_issue;
  mnr_iq8_t weight;
  tap_sum_t sum;

  logic product_valid_p1;
  logic product_first_p1;
  logic product_last_p1;
  logic signed [PRODUCT_WIDTH-1:0] product_i_p1;
  logic signed [PRODUCT_WIDTH-1:0] product_q_p1;
  logic term_valid_p2;
  logic term_first_p2;
  logic term_last_p2;
  logic signed [TERM_WIDTH-1:0] term_p2;
  logic signed [SOFT_WIDTH-1:0] total_q;
  logic signed [SOFT_WIDTH-1:0] total_next;

  // Walk the 16 tap sums of the bit at the head of the FIFO
  assign last_issue   = active_q && (index_q == TERM_INDEX_WIDTH'(TERMS - 1));
  assign rake_hdr_pop = last_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      index_q  <= '0;
    end else if (hdr_rake_flush) begin
      active_q <= 1'b0;
      index_q  <= '0;
    end else if (active_q) begin
      index_q <= index_q + 1'b1;
      if (last_issue) begin
        active_q <= 1'b0;
      end
    end else if (hdr_rake_sums_valid && hdr_rake_weights_ready) begin
      active_q <= 1'b1;
      index_q  <= '0;
    end
  end

  assign weight = hdr_rake_weights[index_q[TERM_INDEX_WIDTH-1:RAKE_INDEX_WIDTH]]
                                  [index_q[RAKE_INDEX_WIDTH-1:0]];
  assign sum = hdr_rake_sums[index_q[TERM_INDEX_WIDTH-1:RAKE_INDEX_WIDTH]]
                            [index_q[RAKE_INDEX_WIDTH-1:0]];

  // Multiply by the conjugate weight, real part only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_p1 <= 1'b0;
      term_valid_p2 <= 1'b0;
      rake_hdr_soft_valid <= 1'b0;
    end else if (hdr_rake_flush) begin
      product_valid_p1 <= 1'b0;
      term_valid_p2 <= 1'b0;
      rake_hdr_soft_valid <= 1'b0;
    end else begin
      product_valid_p1 <= active_q;
      term_valid_p2 <= product_valid_p1;
      rake_hdr_soft_valid <= term_valid_p2 && term_last_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (active_q) begin
      product_first_p1 <= (index_q == '0);
      product_last_p1 <= last_issue;
      product_i_p1 <= weight.i * sum.i;
      product_q_p1 <= weight.q * sum.q;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid_p1) begin
      term_first_p2 <= product_first_p1;
      term_last_p2 <= product_last_p1;
      term_p2 <= TERM_WIDTH'(product_i_p1) + TERM_WIDTH'(product_q_p1);
    end
  end

  // Accumulate the terms of one bit
  assign total_next = (term_first_p2 ? '0 : total_q) + SOFT_WIDTH'(term_p2);

  always_ff @(posedge clk) begin
    if (term_valid_p2) begin
      total_q <= total_next;
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid_p2 && term_last_p2) begin
      rake_hdr_soft <= total_next;
    end
  end

endmodule
