// First-path fit candidates

module mnr_rx_fp_fit_walk
  import mnr_rx_fp_fit_table_pkg::*;
#(
    localparam int POINT_WIDTH = $clog2(FIT_POINTS)
) (
    input logic clk,
    input logic rst_n,

    input logic                   fit_walk_restart,
    input logic                   fit_walk_search,
    input logic                   fit_walk_sides,
    input logic [POINT_WIDTH-1:0] fit_walk_single_point,
    input logic [POINT_WIDTH-1:0] fit_walk_pair_point,
    input logic [POINT_WIDTH-1:0] fit_walk_pair_second,

    output logic                               walk_fit_last,
    output logic                               walk_fit_sides_last,
    output logic                               walk_fit_single,
    output logic                               walk_fit_upper,
    output logic        [     POINT_WIDTH-1:0] walk_fit_first,
    output logic        [     POINT_WIDTH-1:0] walk_fit_second,
    output logic signed [FIT_WEIGHT_WIDTH-1:0] walk_fit_weight_first,
    output logic signed [FIT_WEIGHT_WIDTH-1:0] walk_fit_weight_second,
    output logic signed [FIT_WEIGHT_WIDTH-1:0] walk_fit_weight_mixed
);

  localparam int FRACTION_WIDTH = $clog2(FIT_FRACTIONS);
  localparam int TABLE_INDEX_WIDTH = FRACTION_WIDTH + POINT_WIDTH;
  localparam int SIDE_STEPS = 6;
  localparam int SIDE_STEP_WIDTH = $clog2(SIDE_STEPS);

  logic [POINT_WIDTH-1:0] first_point_q;
  logic [POINT_WIDTH-1:0] second_point_q;
  logic single_q;
  logic [SIDE_STEP_WIDTH-1:0] side_step_q;
  logic issue_single;
  logic issue_upper;
  logic [POINT_WIDTH-1:0] issue_first;
  logic [POINT_WIDTH-1:0] issue_second;
  logic [POINT_WIDTH-1:0] spacing;
  logic [TABLE_INDEX_WIDTH-1:0] table_index;

  // Walk the grid, each point alone and then its pairs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_point_q <= '0;
      second_point_q <= '0;
      single_q <= 1'b1;
    end else if (fit_walk_restart) begin
      first_point_q <= '0;
      second_point_q <= '0;
      single_q <= 1'b1;
    end else if (fit_walk_search) begin
      if (single_q && (first_point_q < POINT_WIDTH'(FIT_PAIR_FIRST_POINTS))) begin
        single_q <= 1'b0;
        second_point_q <= first_point_q + POINT_WIDTH'(FIT_SPACING_MIN);
      end else if (!single_q && (second_point_q != POINT_WIDTH'(FIT_POINTS - 1))) begin
        second_point_q <= second_point_q + 1'b1;
      end else begin
        single_q <= 1'b1;
        first_point_q <= first_point_q + 1'b1;
        second_point_q <= first_point_q + 1'b1;
      end
    end
  end


  assign walk_fit_last = single_q && (first_point_q == POINT_WIDTH'(FIT_POINTS - 1));

  // Count the six side candidates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_step_q <= '0;
    end else if (fit_walk_restart) begin
      side_step_q <= '0;
    end else if (fit_walk_sides) begin
      side_step_q <= side_step_q + 1'b1;
    end
  end

  assign walk_fit_sides_last = (side_step_q == SIDE_STEP_WIDTH'(SIDE_STEPS - 1));

  // Revisit the neighbours of both winners
  // The pair sides go first because their single steps only load the held
  // point, and the single sides of steps 4 and 5 then overwrite what those
  // steps captured.
  always_comb begin
    issue_single = single_q;
    issue_upper  = 1'b0;
    issue_first  = first_point_q;
    issue_second = second_point_q;
    if (fit_walk_sides) begin
      case (side_step_q)
        SIDE_STEP_WIDTH'(0): begin
          issue_single = 1'b1;
          issue_first  = fit_walk_pair_point - 1'b1;
          issue_second = fit_walk_pair_point - 1'b1;
        end
        SIDE_STEP_WIDTH'(1): begin
          issue_single = 1'b0;
          issue_first  = fit_walk_pair_point - 1'b1;
          issue_second = fit_walk_pair_second;
        end
        SIDE_STEP_WIDTH'(2): begin
          issue_single = 1'b1;
          issue_upper  = 1'b1;
          issue_first  = fit_walk_pair_point + 1'b1;
          issue_second = fit_walk_pair_point + 1'b1;
        end
        SIDE_STEP_WIDTH'(3): begin
          issue_single = 1'b0;
          issue_upper  = 1'b1;
          issue_first  = fit_walk_pair_point + 1'b1;
          issue_second = fit_walk_pair_second;
        end
        SIDE_STEP_WIDTH'(4): begin
          issue_single = 1'b1;
          issue_first  = fit_walk_single_point - 1'b1;
          issue_second = fit_walk_single_point - 1'b1;
        end
        default: begin
          issue_single = 1'b1;
          issue_upper  = 1'b1;
          issue_first  = fit_walk_single_point + 1'b1;
          issue_second = fit_walk_single_point + 1'b1;
        end
      endcase
    end
  end

  assign walk_fit_single = issue_single;
  assign walk_fit_upper = issue_upper;
  assign walk_fit_first = issue_first;
  assign walk_fit_second = issue_second;

  // Look up the weights
  assign spacing = issue_second - issue_first;
  assign table_index = {issue_first[FRACTION_WIDTH-1:0], spacing};

  always_comb begin
    if (issue_single) begin
      walk_fit_weight_first  = '0;
      walk_fit_weight_second = FIT_SINGLE[issue_first[FRACTION_WIDTH-1:0]];
      walk_fit_weight_mixed  = '0;
    end else begin
      walk_fit_weight_first  = FIT_PAIR_FIRST[table_index];
      walk_fit_weight_second = FIT_PAIR_SECOND[table_index];
      walk_fit_weight_mixed  = FIT_PAIR_CROSS[table_index];
    end
  end

endmodule
