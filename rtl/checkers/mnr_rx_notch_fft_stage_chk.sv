// Notch search FFT stage checker

module mnr_rx_notch_fft_stage_chk
  import mnr_rx_notch_pkg::*;
#(
    parameter int STAGE = 0,
    parameter int PRODUCT_WIDTH = 21
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            fft_stage_restart,
    input logic                            fft_stage_advance,
    input logic signed [PRODUCT_WIDTH-1:0] rounded_i,
    input logic signed [PRODUCT_WIDTH-1:0] rounded_q
);

  localparam int BOUND = 1500;
  localparam int STAGE_REGISTERS = 2;

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Wait until the stage holds only words of blocks fed since the last restart
  // A restart in mid-block realigns the halves, so a stored difference can meet a sum and leave
  // the bound. The search takes no output of such a block, and the delay lines have no reset.
  localparam int CLEAN_ADVANCES = clean_advances(STAGE);
  localparam int COUNT_WIDTH = $clog2(CLEAN_ADVANCES + 1);

  function automatic int clean_advances(input int stage);
    int lead = 0;
    for (int earlier = 0; earlier <= stage; earlier++) begin
      lead += (NOTCH_FFT_POINTS >> (earlier + 1)) + STAGE_REGISTERS;
    end
    return lead;
  endfunction

  logic [COUNT_WIDTH-1:0] advances_q;
  logic clean;

  assign clean = advances_q == COUNT_WIDTH'(CLEAN_ADVANCES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advances_q <= '0;
    end else if (fft_stage_restart) begin
      advances_q <= '0;
    end else if (fft_stage_advance && !clean) begin
      advances_q <= advances_q + 1'b1;
    end
  end

  // Every component stays within the bound, so the 12-bit words never wrap
  component_bound :
  assert property (fft_stage_advance && clean |->
      rounded_i <= PRODUCT_WIDTH'(BOUND) && rounded_i >= -PRODUCT_WIDTH'(BOUND) &&
      rounded_q <= PRODUCT_WIDTH'(BOUND) && rounded_q >= -PRODUCT_WIDTH'(BOUND))
  else $error("notch search FFT component %0d,%0d beyond +/-%0d", rounded_i, rounded_q, BOUND);

endmodule

bind mnr_rx_notch_fft_stage mnr_rx_notch_fft_stage_chk #(
    .STAGE        (STAGE),
    .PRODUCT_WIDTH(PRODUCT_WIDTH)
) u_notch_fft_stage_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .fft_stage_restart(fft_stage_restart),
    .fft_stage_advance(fft_stage_advance),
    .rounded_i        (rounded_i),
    .rounded_q        (rounded_q)
);
