// Notch search FFT stage checker

module mnr_rx_notch_fft_stage_chk
  import mnr_rx_notch_pkg::*;
#(
    parameter int PRODUCT_WIDTH = 21
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            fft_stage_advance,
    input logic signed [PRODUCT_WIDTH-1:0] rounded_i,
    input logic signed [PRODUCT_WIDTH-1:0] rounded_q
);

  localparam int BOUND = 1500;

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Wait until the stage holds no word from before the reset
  // The delay lines have no reset, so the first advances after it carry arbitrary words.
  localparam int PRIME_ADVANCES = 2 * NOTCH_FFT_POINTS;

  logic [$clog2(PRIME_ADVANCES):0] advances_q;
  logic primed;

  assign primed = advances_q == ($clog2(PRIME_ADVANCES) + 1)'(PRIME_ADVANCES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advances_q <= '0;
    end else if (fft_stage_advance && !primed) begin
      advances_q <= advances_q + 1'b1;
    end
  end

  // Every component stays within the bound, so the 12-bit words never wrap
  component_bound :
  assert property (fft_stage_advance && primed |->
      rounded_i <= PRODUCT_WIDTH'(BOUND) && rounded_i >= -PRODUCT_WIDTH'(BOUND) &&
      rounded_q <= PRODUCT_WIDTH'(BOUND) && rounded_q >= -PRODUCT_WIDTH'(BOUND))
  else $error("notch search FFT component %0d,%0d beyond +/-%0d", rounded_i, rounded_q, BOUND);

endmodule

bind mnr_rx_notch_fft_stage mnr_rx_notch_fft_stage_chk #(
    .PRODUCT_WIDTH(PRODUCT_WIDTH)
) u_notch_fft_stage_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .fft_stage_advance(fft_stage_advance),
    .rounded_i        (rounded_i),
    .rounded_q        (rounded_q)
);
