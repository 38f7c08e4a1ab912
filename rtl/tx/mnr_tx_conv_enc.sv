// Convolutional encoder, K = 7

module mnr_tx_conv_enc
  import mnr_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       clear_p0,
    input  logic       step_p0,
    input  logic       bit_p0,
    output logic [1:0] coded_p0
);

  localparam int MEMORY = $bits(CONV_G0) - 1;

  logic [MEMORY-1:0] history_q;
  logic [  MEMORY:0] window;

  // Newest bit on the generator MSB
  assign window = {bit_p0, history_q};
  assign coded_p0[0] = ^(window & CONV_G0);
  assign coded_p0[1] = ^(window & CONV_G1);

  // Shift in the bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (clear_p0) begin
      history_q <= '0;
    end else if (step_p0) begin
      history_q <= window[MEMORY:1];
    end
  end

endmodule
