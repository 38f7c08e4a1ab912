// Correlator lane adder tree

module mnr_rx_corr_lane
  import mnr_pkg::*;
#(
    parameter int MAX_CODE_LENGTH = CODE_LEN_MAX
) (
    input logic clk,
    input logic rst_n,
    input mnr_iq8_t line_lane_window_p1[MAX_CODE_LENGTH],
    input logic line_lane_valid_p1,
    input logic [CODE_LEN_MAX-1:0] code_lane_nonzero,
    input logic [CODE_LEN_MAX-1:0] code_lane_negative,
    input logic [CODE_LEN_WIDTH-1:0] code_lane_minus_count,
    output mnr_iq15_t lane_corr_y_p5,
    output logic lane_corr_valid_p5
);

  localparam int TREE_LEAVES = 128;
  localparam int LEAF_WIDTH = SAMPLE_WIDTH + 1;
  localparam int SUMS_P2 = TREE_LEAVES / 4;
  localparam int SUMS_P3 = SUMS_P2 / 4;
  localparam int SUMS_P4 = SUMS_P3 / 4;
  localparam int WIDTH_P2 = LEAF_WIDTH + 2;
  localparam int WIDTH_P3 = WIDTH_P2 + 2;
  localparam int WIDTH_P4 = WIDTH_P3 + 2;

  logic signed [LEAF_WIDTH-1:0] leaf_i[TREE_LEAVES];
  logic signed [LEAF_WIDTH-1:0] leaf_q[TREE_LEAVES];
  logic signed [WIDTH_P2-1:0] sum_i_p2[SUMS_P2];
  logic signed [WIDTH_P2-1:0] sum_q_p2[SUMS_P2];
  logic signed [WIDTH_P3-1:0] sum_i_p3[SUMS_P3];
  logic signed [WIDTH_P3-1:0] sum_q_p3[SUMS_P3];
  logic signed [WIDTH_P4-1:0] sum_i_p4[SUMS_P4];
  logic signed [WIDTH_P4-1:0] sum_q_p4[SUMS_P4];
  logic [2:0] valid_q;

  // Form ternary leaves
  // A minus element contributes the inverted sample here, and the +1 that
  // completes each negation is added once for the whole code through the
  // last leaf, to avoid an incrementer per element.
  for (genvar k = 0; k < MAX_CODE_LENGTH; k++) begin : g_leaf
    assign leaf_i[k] = (LEAF_WIDTH'(line_lane_window_p1[k].i) ^ {LEAF_WIDTH{code_lane_negative[k]}})
        & {LEAF_WIDTH{code_lane_nonzero[k]}};
    assign leaf_q[k] = (LEAF_WIDTH'(line_lane_window_p1[k].q) ^ {LEAF_WIDTH{code_lane_negative[k]}})
        & {LEAF_WIDTH{code_lane_nonzero[k]}};
  end

  for (genvar k = MAX_CODE_LENGTH; k < TREE_LEAVES - 1; k++) begin : g_empty_leaf
    assign leaf_i[k] = '0;
    assign leaf_q[k] = '0;
  end

  assign leaf_i[TREE_LEAVES-1] = LEAF_WIDTH'({1'b0, code_lane_minus_count});
  assign leaf_q[TREE_LEAVES-1] = LEAF_WIDTH'({1'b0, code_lane_minus_count});

  // Add leaves in fours
  always_ff @(posedge clk) begin
    for (int s = 0; s < SUMS_P2; s++) begin
      sum_i_p2[s] <= (WIDTH_P2'(leaf_i[4*s]) + WIDTH_P2'(leaf_i[4*s+1]))
          + (WIDTH_P2'(leaf_i[4*s+2]) + WIDTH_P2'(leaf_i[4*s+3]));
      sum_q_p2[s] <= (WIDTH_P2'(leaf_q[4*s]) + WIDTH_P2'(leaf_q[4*s+1]))
          + (WIDTH_P2'(leaf_q[4*s+2]) + WIDTH_P2'(leaf_q[4*s+3]));
    end
  end

  // Add second level
  always_ff @(posedge clk) begin
    for (int s = 0; s < SUMS_P3; s++) begin
      sum_i_p3[s] <= (WIDTH_P3'(sum_i_p2[4*s]) + WIDTH_P3'(sum_i_p2[4*s+1]))
          + (WIDTH_P3'(sum_i_p2[4*s+2]) + WIDTH_P3'(sum_i_p2[4*s+3]));
      sum_q_p3[s] <= (WIDTH_P3'(sum_q_p2[4*s]) + WIDTH_P3'(sum_q_p2[4*s+1]))
          + (WIDTH_P3'(sum_q_p2[4*s+2]) + WIDTH_P3'(sum_q_p2[4*s+3]));
    end
  end

  // Add third level
  always_ff @(posedge clk) begin
    for (int s = 0; s < SUMS_P4; s++) begin
      sum_i_p4[s] <= (WIDTH_P4'(sum_i_p3[4*s]) + WIDTH_P4'(sum_i_p3[4*s+1]))
          + (WIDTH_P4'(sum_i_p3[4*s+2]) + WIDTH_P4'(sum_i_p3[4*s+3]));
      sum_q_p4[s] <= (WIDTH_P4'(sum_q_p3[4*s]) + WIDTH_P4'(sum_q_p3[4*s+1]))
          + (WIDTH_P4'(sum_q_p3[4*s+2]) + WIDTH_P4'(sum_q_p3[4*s+3]));
    end
  end

  // Add final pair
  // The true sum is within 127 x 128, so dropping the carry out of 15 bits
  // loses nothing.
  always_ff @(posedge clk) begin
    lane_corr_y_p5.i <= CORR_WIDTH'(sum_i_p4[0] + sum_i_p4[1]);
    lane_corr_y_p5.q <= CORR_WIDTH'(sum_q_p4[0] + sum_q_p4[1]);
  end

  // Delay window validity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      lane_corr_valid_p5 <= 1'b0;
    end else begin
      valid_q <= {valid_q[1:0], line_lane_valid_p1};
      lane_corr_valid_p5 <= valid_q[2];
    end
  end

endmodule
