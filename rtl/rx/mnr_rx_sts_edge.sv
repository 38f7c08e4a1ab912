// Sequence leading-edge search

module mnr_rx_sts_edge #(
    parameter int TAP_WIDTH   = 7,
    parameter int POWER_WIDTH = 32,
    parameter int LEVEL_WIDTH = POWER_WIDTH + 8
) (
    input logic clk,
    input logic rst_n,

    input logic                   chk_edge_clear,
    input logic                   chk_edge_valid_p5,
    input logic                   chk_edge_in_window_p5,
    input logic [  TAP_WIDTH-1:0] chk_edge_tap_p5,
    input logic [POWER_WIDTH-1:0] chk_edge_power_p5,
    input logic [LEVEL_WIDTH-1:0] chk_edge_noise_level,
    input logic [LEVEL_WIDTH-1:0] chk_edge_fraction_level,

    output logic                 edge_chk_found,
    output logic [TAP_WIDTH-1:0] edge_chk_first
);

  localparam int NOISE_FRACTION_BITS = 4;
  localparam int PEAK_FRACTION_BITS = LEVEL_WIDTH - POWER_WIDTH;

  logic qualifies;

  // Compare in sixteenths against the noise level and in 1/256 against the fraction level
  assign qualifies = chk_edge_in_window_p5
      && (LEVEL_WIDTH'({chk_edge_power_p5, NOISE_FRACTION_BITS'(0)}) > chk_edge_noise_level)
      && ({chk_edge_power_p5, PEAK_FRACTION_BITS'(0)} > chk_edge_fraction_level);

  // Keep the earliest qualifying tap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_chk_found <= 1'b0;
      edge_chk_first <= '0;
    end else if (chk_edge_clear) begin
      edge_chk_found <= 1'b0;
    end else if (chk_edge_valid_p5 && qualifies && !edge_chk_found) begin
      edge_chk_found <= 1'b1;
      edge_chk_first <= chk_edge_tap_p5;
    end
  end

endmodule
