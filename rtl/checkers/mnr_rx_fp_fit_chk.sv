// First-path fit assertions

module mnr_rx_fp_fit_chk
  import mnr_rx_fp_fit_table_pkg::*;
#(
    localparam int POINT_WIDTH = $clog2(FIT_POINTS)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   fit_flush,
    input logic                   fit_restart,
    input logic                   read_lane,
    input logic                   search_lane,
    input logic                   correlation_write,
    input logic [POINT_WIDTH-1:0] correlation_write_point,
    input logic                   correlation_read,
    input logic [POINT_WIDTH-1:0] correlation_read_point,
    input logic                   square_active,
    input logic                   power_write,
    input logic [POINT_WIDTH-1:0] power_write_point,
    input logic                   power_read,
    input logic [POINT_WIDTH-1:0] power_read_point
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  logic [FIT_POINTS-1:0] correlation_stored_q;
  logic [FIT_POINTS-1:0] power_stored_q;

  // Points stored in this fit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      correlation_stored_q <= '0;
      power_stored_q <= '0;
    end else if (fit_flush || fit_restart) begin
      correlation_stored_q <= '0;
      power_stored_q <= '0;
    end else begin
      if (correlation_write) begin
        correlation_stored_q[correlation_write_point] <= 1'b1;
      end
      if (power_write) begin
        power_stored_q[{power_write_point[POINT_WIDTH-1:1], 1'b0}] <= 1'b1;
        power_stored_q[{power_write_point[POINT_WIDTH-1:1], 1'b1}] <= 1'b1;
      end
    end
  end

  // Shared multipliers
  a_lanes_one_owner :
  assert property (!(read_lane && search_lane));

  a_squares_keep_up :
  assert property (correlation_write |-> !square_active);

  // Register files
  a_correlation_before_read :
  assert property (correlation_read |-> correlation_stored_q[correlation_read_point]);

  a_power_before_read :
  assert property (power_read |-> power_stored_q[power_read_point]);

  a_power_pair_complete :
  assert property (power_write |-> power_write_point[0]);

  a_correlation_no_collision :
  assert property ((correlation_write && correlation_read) |-> (correlation_write_point != correlation_read_point));

endmodule

bind mnr_rx_fp_fit mnr_rx_fp_fit_chk u_mnr_rx_fp_fit_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .fit_flush              (fp_fit_flush),
    .fit_restart            (state_q == FIT_SCALE),
    .read_lane              (read_valid_p1),
    .search_lane            (search_valid_q[1]),
    .correlation_write      (correlation_write),
    .correlation_write_point(read_tag_p2.point),
    .correlation_read       (issue_valid),
    .correlation_read_point (candidate_p0.second),
    .square_active          (u_square.active_q),
    .power_write            (u_square.power_write),
    .power_write_point      (u_square.point_p1),
    .power_read             (search_valid_q[2]),
    .power_read_point       (candidate_p2.second)
);
