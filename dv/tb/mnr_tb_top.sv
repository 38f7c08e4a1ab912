// Menorca-UWB testbench top

module mnr_tb_top;
  import mnr_pkg::*;
  import mnr_tb_pkg::*;
  import mnr_top_tests_pkg::*;

  // 332.8 MHz, rounded to a whole picosecond half period at the default 1 ps unit
  localparam int HALF_PERIOD_PS = 1502;

  logic clk = 1'b0;
  logic peer_clk = 1'b0;
  logic peer_enable = 1'b0;

  // One clock alone, or under +peer two clocks with offsets of their own (+ppm_a=N and +ppm_b=N
  // in ppm, +skew_ps=N for the peer's first edge). Each edge is placed from its own absolute time,
  // so that rounding to the picosecond never accumulates.
  initial begin
    int ppm_a;
    int ppm_b;
    int skew_ps;
    peer_enable = $test$plusargs("peer");
    if (!peer_enable) forever #(HALF_PERIOD_PS) clk = ~clk;
    if (!$value$plusargs("ppm_a=%d", ppm_a)) ppm_a = 0;
    if (!$value$plusargs("ppm_b=%d", ppm_b)) ppm_b = 0;
    if (!$value$plusargs("skew_ps=%d", skew_ps)) skew_ps = 0;
    mnr_tb_channel::set_clock(0, real'(ppm_a), 0.0);
    mnr_tb_channel::set_clock(1, real'(ppm_b), real'(skew_ps));
    $display("[0] tb: clocks at %0d and %0d ppm, peer's first edge %0d ps later", ppm_a, ppm_b,
             skew_ps);
    fork
      for (longint unsigned half = 1;; half++) begin
        #(mnr_tb_channel::edge_ps(0, half) - $time);
        clk = ~clk;
      end
      for (longint unsigned half = 1;; half++) begin
        #(mnr_tb_channel::edge_ps(1, half) - $time);
        peer_clk = ~peer_clk;
      end
    join_none
  end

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

  // Leave out the tracking probe on the netlist
  // The gate-level build makes every unit a hierarchical block, and no module
  // outside a block can reach the nets inside it.
`ifndef MNR_GLS
  mnr_tb_track_probe track_probe (.clk(clk));
`endif

  // Second instance for two-way rounds, clocked only under +peer
  mnr_tb_sys_if peer_sys (.clk(peer_clk));
  mnr_tb_axil_if peer_axil (
      .clk  (peer_clk),
      .rst_n(peer_sys.rst_n)
  );
  mnr_tb_axi_if #(
      .ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) peer_axi (
      .clk  (peer_clk),
      .rst_n(peer_sys.rst_n)
  );
  mnr_tb_radio_if peer_radio (
      .clk  (peer_clk),
      .rst_n(peer_sys.rst_n)
  );

  mnr_tb_harness #(
      .ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) peer_harness (
      .clk  (peer_clk),
      .sys  (peer_sys),
      .axil (peer_axil),
      .axi  (peer_axi),
      .radio(peer_radio)
  );

  // Stop a hung test
  always @(posedge clk) begin
    if (sys.cycle >= mnr_tb_log::watchdog_limit)
      mnr_tb_log::fail($sformatf("watchdog after %0d clocks", sys.cycle));
  end

  initial begin
    string test_name;
    int seed;
    longint unsigned limit;
    mnr_tb_env env;
    mnr_tb_test test;

    // Power up with the checkers off. An asynchronous reset acts on its edge in
    // simulation, so let the synchronizer fill with ones first, then assert
    // reset to give every flop a falling reset edge from its random state.
    $assertoff;
    sys.rst_n = 1'b1;
    peer_sys.rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #1 sys.rst_n = 1'b0;
    peer_sys.rst_n = 1'b0;
    @(posedge clk);
    #1 $asserton;

    // Pick the test and seed
    if (!$value$plusargs("test=%s", test_name)) begin
      mnr_tb_log::test_name = "none";
      mnr_tb_log::fail("no +test=NAME given");
    end
    mnr_tb_log::test_name = test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("watchdog=%d", limit)) mnr_tb_log::watchdog_limit = limit;
    process::self().srandom(seed);
    $display("[0] tb: test %s, seed %0d, watchdog %0d clocks", test_name, seed,
             mnr_tb_log::watchdog_limit);

    env = new(sys, axil, axi, radio);
    if (peer_enable) begin
      mnr_test_round_base::peer = new(peer_sys, peer_axil, peer_axi, peer_radio);
      mnr_test_round_base::peer.start();
    end
    test = create_test(test_name, env);
    if (test == null) mnr_tb_log::fail($sformatf("unknown test %s", test_name));
    test.choice.srandom(seed);

    // Run it from a clean reset
    env.start();
    fork
      env.reset(8);
      if (peer_enable) mnr_test_round_base::peer.reset(8);
    join
    test.run();
    mnr_tb_log::finish();
  end
endmodule
