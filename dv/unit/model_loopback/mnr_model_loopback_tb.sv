// Model noiseless loopback test

module mnr_model_loopback_tb;

  import mnr_pkg::*;
  import mnr_model_pkg::*;

  localparam int WATCHDOG_CLOCKS = 1000;
  localparam string CODE_31 = "+++++---++-+++-+-+----+--+-++--";
  localparam string CODE_127 = {
    "+++++++------+-----++----+-+---++++--+---+-++--+++-+-+--+++++-+",
    "----+++---+--+--++-++-+-++-++++-++---++-+--+-+++-+++--++--+-+-+-"
  };
  localparam int TX_ANT_DELAY = 100;
  localparam int RX_ANT_DELAY = 37;

  logic clk = 0;
  int clocks = 0;
  int checks = 0;
  int failures = 0;
  string first_failure = "";

  always #1 clk = ~clk;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG_CLOCKS) begin
      $display("TEST FAILED model_loopback: watchdog after %0d clocks", clocks);
      $fatal(1);
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (first_failure == "") first_failure = what;
      $display("[model_loopback] FAIL %s", what);
    end
  endfunction

  // Transmit a frame, delay it and receive it
  task automatic run_case(string name, string code_text, int pre_symbols, int acq_block,
                          int acq_shift, int p_ref, int delay, logic [TIME_WIDTH-1:0] tx_now,
                          logic [TIME_WIDTH-1:0] rx_start);
    mnr_model_frame frame = new();
    mnr_model_tx tx = new();
    mnr_model_rx rx;
    mnr_model_rx_result result;
    mnr_model_dac_clock_t dac[$];
    logic [TIME_WIDTH-1:0] launch;
    logic [TIME_WIDTH-1:0] tx_stamp;
    longint expected_gap;
    longint gap;
    int code_len = code_text.len();
    int taps = SAMPLES_PER_ELEMENT * code_len;
    longint peak_y = 0;
    mnr_model_complex_t h;

    // Configure both ends
    frame.cfg.code_len = 7'(code_len);
    frame.cfg.pre_symbols = 13'(pre_symbols);
    frame.cfg.dc_enable = 0;
    frame.cfg.cfar_enable = 1;
    frame.cfg.acq_alpha = 16'd256;
    frame.cfg.acq_threshold = 25'd1000;
    frame.cfg.acq_block = 6'(acq_block);
    frame.cfg.acq_shift = 3'(acq_shift);
    frame.cfg.p_ref = 10'(p_ref);
    frame.cfg.tx_ant_delay = 16'(TX_ANT_DELAY);
    frame.cfg.rx_ant_delay = 16'(RX_ANT_DELAY);
    frame.cfg.fp_peak_fraction = 8'd128;
    frame.cfg.delim_shift = (code_len > 64) ? 5'd6 : 5'd4;
    frame.cfg.fp_noise_offset = 10'(taps / 2);
    for (int k = 0; k < code_len; k++) begin
      frame.code.push_back((code_text[k] == "+") ? 1 : -1);
      peak_y += 63;
    end

    // Transmit
    tx.predict_tx_samples(frame, tx_now, dac);
    launch   = tx.launch_time(frame, tx_now);
    tx_stamp = tx.tx_timestamp(frame, launch);
    check(dac.size() > 0, {name, ": frame transmitted"});

    // Receive through a delay of whole samples
    rx = new(frame);
    for (int k = 0; k < 200000 && !rx.finished(); k++) begin
      mnr_model_adc_clock_t adc;
      adc.time_base = mnr_model_math::time_add(rx_start, longint'(UNITS_PER_CLOCK) * k);
      for (int l = 0; l < NUM_LANES; l++) begin
        longint offset = mnr_model_math::time_diff(
            adc.time_base, launch
        ) / UNITS_PER_SAMPLE + l - delay;
        mnr_iq8_t sample = '0;
        if (offset >= 0 && offset < tx.shaped.size()) sample.i = tx.shaped[offset];
        for (int a = 0; a < NUM_ANTENNAS; a++) adc.sample[a][l] = sample;
      end
      rx.push_clock(adc);
    end
    result = rx.result;

    $display(
        "[model_loopback] %s: detect frame %0d tap %0d angle %0d, jump frame %0d, F %0d, last delimiter frame %0d",
        name, result.detect_frame, result.acq_peak_tap, result.acq_angle, result.jump_frame,
        result.frames, result.last_delim_frame);
    check(result.detected && result.detect_frame == acq_block, {
          name, ": detection in the first block"});
    check(result.acq_angle == 0 && result.carrier_rate == 0 && result.clock_rate == 0, {
          name, ": zero rates"});
    check(result.confirmed, {name, ": delimiter confirmed"});
    if (!result.confirmed) return;

    // Timestamps differ by the delay less both antenna delays
    expected_gap = 64 * delay - TX_ANT_DELAY - RX_ANT_DELAY;
    gap = mnr_model_math::time_diff(result.timestamp, tx_stamp);
    $display("[model_loopback] %s: first path tap %0d, receive minus transmit %0d, expected %0d",
             name, result.fp_tap, gap, expected_gap);
    check(gap == expected_gap, {name, ": timestamp difference"});
    check(result.fp_tap == p_ref, {name, ": first path on P_REF"});

    // The delimiter symbols cancel in H
    h = result.estimate[0][p_ref];
    check(h.i == (result.frames - DELIM_SYMBOLS) * peak_y && h.q == 0, $sformatf(
          "%s: H at P_REF %0d, expected %0d", name, h.i, (result.frames - DELIM_SYMBOLS) * peak_y));
    check(result.estimate[1][p_ref] == h, {name, ": antennas agree"});
    check(result.angle == 0, {name, ": zero phase difference"});
  endtask

  initial begin
    $display("[model_loopback] start");
    run_case("L31 delay 1000", CODE_31, 32, 8, 3, 64, 1000, 40'd0, 40'd192);
    @(posedge clk);
    run_case("L31 delay 1001", CODE_31, 32, 8, 3, 64, 1001, 40'd0, 40'd192);
    @(posedge clk);
    run_case("L31 delay 1002 P_REF 200", CODE_31, 32, 8, 3, 200, 1002, 40'd0, 40'd192);
    @(posedge clk);
    run_case("L31 across the wrap", CODE_31, 24, 4, 3, 10, 777, 40'hFF_FFFF_F000, 40'hFF_FFFF_F0C0);
    @(posedge clk);
    run_case("L127 delay 2000", CODE_127, 40, 4, 5, 64, 2000, 40'd0, 40'd960);
    @(posedge clk);
    $display("[model_loopback] %0d checks, %0d failed", checks, failures);
    if (failures == 0) begin
      $display("TEST PASSED model_loopback");
      $finish;
    end else begin
      $display("TEST FAILED model_loopback: %s", first_failure);
      $fatal(1);
    end
  end

endmodule
