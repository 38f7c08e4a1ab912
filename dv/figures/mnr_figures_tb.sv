// Figures testbench

module mnr_figures_tb;
  import mnr_pkg::*;
  import mnr_tb_pkg::*;
  import mnr_figures_pkg::*;

  // 332.8 MHz, rounded to a whole picosecond half period
  localparam int HALF_PERIOD_PS = 1502;

  logic clk = 1'b0;
  always #(HALF_PERIOD_PS) clk = ~clk;

  mnr_tb_sys_if sys (.clk(clk));
  mnr_tb_axil_if axil (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  mnr_tb_axi_if #(
      .ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) axi (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  mnr_tb_radio_if radio (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  mnr_tb_harness #(
      .ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) harness (
      .clk  (clk),
      .sys  (sys),
      .axil (axil),
      .axi  (axi),
      .radio(radio)
  );

  // Stop a hung run
  always @(posedge clk) begin
    if (sys.cycle >= mnr_tb_log::watchdog_limit)
      mnr_tb_log::fail($sformatf("watchdog after %0d clocks", sys.cycle));
  end

  initial begin
    longint unsigned limit;
    mnr_tb_env env;
    mnr_figures_radio adc;
    mnr_figures_run run;

    // Power up with the checkers off, then give every flop a reset edge
    $assertoff;
    sys.rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #1 sys.rst_n = 1'b0;
    @(posedge clk);
    #1 $asserton;

    mnr_tb_log::test_name = "figures";
    if ($value$plusargs("watchdog=%d", limit)) mnr_tb_log::watchdog_limit = limit;
    env = new(sys, axil, axi, radio);
    adc = new(radio, sys);
    run = new(env, adc, axil);
    run.main();
    mnr_tb_log::finish();
  end
endmodule
