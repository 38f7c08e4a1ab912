// Estimate dump testbench

module mnr_fp_dump_tb;
  import mnr_pkg::*;
  import mnr_rx_engine_pkg::*;

  localparam int MAX_CLOCKS = 200_000;
  localparam int SEQUENCE_WORDS = 2 * 128;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic stub_rst_n = 1'b0;
  mnr_cfg_t cfg;
  logic start;
  logic abort;
  logic busy;
  logic done;
  logic read_start;
  logic [NUM_ANTENNAS-1:0] read_valid;
  logic [NUM_ANTENNAS-1:0][TAP_WIDTH-1:0] read_tap;
  logic [NUM_ANTENNAS-1:0][ENGINE_WORD_WIDTH-1:0] read_word;
  logic read_ready;
  logic dump_valid;
  logic [AXI_DATA_WIDTH-1:0] dump_word;
  logic dump_ready;
  logic [TAP_WIDTH-1:0] taps;
  int gap_percent;
  int stall_percent;

  mnr_rx_dump u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .ctl_dump_start     (start),
      .ctl_dump_sequence  (1'b0),
      .ctl_dump_abort     (abort),
      .dump_ctl_busy      (busy),
      .dump_ctl_done      (done),
      .dump_eng_read_start(read_start),
      .eng_dump_read_valid(read_valid),
      .eng_dump_read_tap  (read_tap),
      .eng_dump_read_word (read_word),
      .dump_eng_read_ready(read_ready),
      .dump_acc_read_start(),
      .acc_dump_read_valid('0),
      .acc_dump_read_tap  ('0),
      .acc_dump_read_word ('0),
      .dump_acc_read_ready(),
      .rx_dma_dump_valid  (dump_valid),
      .rx_dma_dump_word   (dump_word),
      .dma_rx_dump_ready  (dump_ready)
  );

  mnr_fp_engine_stub u_engine (
      .clk        (clk),
      .rst_n      (stub_rst_n),
      .taps       (taps),
      .gap_percent(gap_percent),
      .read_start (read_start),
      .read_valid (read_valid),
      .read_tap   (read_tap),
      .read_word  (read_word),
      .read_ready (read_ready)
  );

  always #1 clk = ~clk;

  int errors = 0;
  int cycle = 0;
  int received = 0;
  int dones = 0;
  logic [AXI_DATA_WIDTH-1:0] expected[$];

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $display("[dump] clock %0d: %s", cycle, message);
  endfunction

  // Expected words from the interface guide's dump layout
  function automatic void predict();
    expected.delete();
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int t = 0; t < int'(taps); t++) begin
        longint i = longint'(u_engine.estimate[a][t].i);
        longint q = longint'(u_engine.estimate[a][t].q);
        expected.push_back({32'(q), 32'(i)});
      end
    end
    for (int k = 0; k < SEQUENCE_WORDS; k++) expected.push_back('0);
  endfunction

  function automatic void fill();
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int t = 0; t < TAPS_MAX; t++) begin
        u_engine.estimate[a][t].i = EST_WIDTH'($urandom);
        u_engine.estimate[a][t].q = EST_WIDTH'($urandom);
      end
    end
  endfunction

  // DMA side with random stalls, checking every word
  always @(posedge clk) begin
    cycle <= cycle + 1;
    dump_ready <= (int'($urandom_range(99)) >= stall_percent);
    // Words taken in an abort clock are left out of the check
    if (rst_n && !abort && dump_valid && dump_ready) begin
      if (expected.size() == 0) begin
        fail("word beyond the dump");
      end else begin
        logic [AXI_DATA_WIDTH-1:0] want;
        want = expected.pop_front();
        if (dump_word !== want) fail($sformatf("word %0d: %h, expected %h", received, dump_word, want));
      end
      received++;
    end
    if (rst_n && done) begin
      dones++;
      if (expected.size() != 0) fail($sformatf("done with %0d words missing", expected.size()));
    end
  end

  // A valid word must stay until it is taken
  logic held_valid = 1'b0;
  logic [AXI_DATA_WIDTH-1:0] held_word;
  always @(posedge clk) begin
    if (rst_n && held_valid && !abort && (!dump_valid || dump_word !== held_word))
      fail("word changed before it was taken");
    held_valid <= rst_n && !abort && dump_valid && !dump_ready;
    held_word <= dump_word;
  end

  task automatic run_dump(string label, int length, int gaps, int stalls, bit at_release = 0);
    int begin_cycle;
    int words;
    cfg = '0;
    cfg.code_len = CODE_LEN_WIDTH'(length);
    taps = TAP_WIDTH'(8 * length);
    gap_percent = gaps;
    stall_percent = stalls;
    fill();
    predict();
    words = expected.size();
    received = 0;
    dones = 0;
    if (!at_release) @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    begin_cycle = cycle;
    while (dones == 0) @(posedge clk);
    @(posedge clk);
    if (received != words) fail($sformatf("%s: %0d words, expected %0d", label, received, words));
    if (busy) fail($sformatf("%s: busy after done", label));
    $display("[dump] %s: L = %0d, %0d words in %0d clocks, gaps %0d%%, stalls %0d%%", label,
             length, received, cycle - begin_cycle, gaps, stalls);
  endtask

  initial begin
    #(2 * MAX_CLOCKS);
    $display("TEST FAILED fp_dump: watchdog after %0d clocks", MAX_CLOCKS);
    $fatal(1);
  end

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("[dump] seed %0d", seed);
    start = 1'b0;
    abort = 1'b0;
    cfg = '0;
    taps = TAP_WIDTH'(8 * 31);
    gap_percent = 0;
    stall_percent = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    stub_rst_n = 1'b1;
    repeat (2) @(posedge clk);

    run_dump("no stalls", 127, 0, 0);
    run_dump("stalls", 31, 0, 50);
    run_dump("gaps", 64, 40, 0);
    run_dump("gaps and stalls", 127, 30, 70);
    run_dump("rare ready", 31, 10, 95);

    // Abort in the first antenna, then a whole dump
    cfg.code_len = CODE_LEN_WIDTH'(31);
    taps = TAP_WIDTH'(8 * 31);
    fill();
    predict();
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat (100) @(posedge clk);
    $display("[dump] abort in antenna 0");
    abort <= 1'b1;
    stub_rst_n <= 1'b0;
    @(posedge clk);
    expected.delete();
    abort <= 1'b0;
    stub_rst_n <= 1'b1;
    @(posedge clk);
    if (busy || dump_valid) fail("busy or valid after abort");
    run_dump("after abort", 31, 20, 20);

    // Reset in the zero words, then a dump from the first clock after it
    cfg.code_len = CODE_LEN_WIDTH'(31);
    fill();
    predict();
    received = 0;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat (600) @(posedge clk);
    $display("[dump] reset with %0d words sent", received);
    rst_n <= 1'b0;
    stub_rst_n <= 1'b0;
    @(posedge clk);
    expected.delete();
    if (dump_valid || busy) fail("valid or busy in reset");
    rst_n <= 1'b1;
    stub_rst_n <= 1'b1;
    run_dump("after reset", 31, 0, 30, 1);

    repeat (10) @(posedge clk);
    if (u_engine.overlapping_starts != 0) fail("read start during a stream");
    if (errors != 0) begin
      $display("TEST FAILED fp_dump: %0d mismatches", errors);
      $fatal(1);
    end
    $display("TEST PASSED fp_dump");
    $finish;
  end

endmodule
