// Model against the channel model

module mnr_model_channel_tb;

  import mnr_pkg::*;
  import mnr_model_pkg::*;

  localparam int WATCHDOG_CLOCKS = 1000;
  localparam real SAMPLE_RATE = 998.4e6;

  logic clk = 0;
  int clocks = 0;
  int checks = 0;
  int failures = 0;
  string first_failure = "";
  string cases;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG_CLOCKS) begin
      $display("TEST FAILED model_channel: watchdog after %0d clocks", clocks);
      $fatal(1);
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (first_failure == "") first_failure = what;
      $display("[model_channel] FAIL %s", what);
    end
  endfunction

  // Transmit model against the Python frame builder
  task automatic test_tx();
    mnr_model_tx tx = new();
    mnr_model_frame frame = new();
    string path = {cases, "/tx_l31.txt"};
    int fd = $fopen(path, "r");
    string line;
    int mismatches = 0;
    longint n = 0;
    if (fd == 0) begin
      check(0, {"cannot open ", path});
      return;
    end
    frame.cfg.code_len = 31;
    frame.cfg.pre_symbols = 16;
    frame.cfg.tx_header = 16'h1403;
    frame.payload = '{8'h5A, 8'h01, 8'hFF};
    frame.code = '{
        1,
        1,
        1,
        1,
        1,
        -1,
        -1,
        -1,
        1,
        1,
        -1,
        1,
        1,
        1,
        -1,
        1,
        -1,
        1,
        -1,
        -1,
        -1,
        -1,
        1,
        -1,
        -1,
        1,
        -1,
        1,
        1,
        -1,
        -1
    };
    tx.impulses(frame);
    tx.shape();
    void'($fgets(line, fd));
    while ($fgets(
        line, fd
    ) > 0) begin
      logic [47:0] value;
      if ($sscanf(line, "%h", value) != 1) begin
        check(0, $sformatf("%s line %0d does not parse", path, n / 3 + 2));
        break;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        int expected = (n < tx.shaped.size()) ? int'(tx.shaped[n]) : 0;
        if (int'($signed(value[16*l+8+:8])) != expected || value[16*l+:8] != 0) mismatches++;
        n++;
      end
    end
    $fclose(fd);
    check(n >= tx.shaped.size() && n < tx.shaped.size() + 3, $sformatf("DAC sample count %0d", n));
    check(mismatches == 0, $sformatf("DAC samples differ in %0d places", mismatches));
    $display("[model_channel] transmit frame compared over %0d samples", n);
  endtask

  // Receive one stimulus file and compare with its truth
  task automatic test_rx(string name, bit dc_enable, int acq_shift, int delim_shift,
                         longint time_tolerance, bit check_rate);
    mnr_model_adc_file file = new();
    mnr_model_frame frame = new();
    mnr_model_rx rx;
    mnr_model_rx_result result;
    real truth;
    real error;
    string path = {cases, "/", name};

    if (!file.load(path)) begin
      check(0, {name, ": ", file.error});
      return;
    end
    file.code(frame.code);
    frame.cfg.code_len = 7'(frame.code.size());
    frame.cfg.pre_symbols = 13'(file.number("pre_symbols"));
    frame.cfg.dc_enable = dc_enable;
    frame.cfg.cfar_enable = 1;
    frame.cfg.acq_alpha = 16'd256;
    frame.cfg.acq_threshold = 25'd1000;
    frame.cfg.acq_shift = 3'(acq_shift);
    frame.cfg.delim_shift = 5'(delim_shift);
    frame.cfg.fp_noise_offset = 10'(frame.symbol_samples() / 2);
    frame.cfg.fp_peak_fraction = 8'd128;
    frame.cfg.clock_ratio =
        16'($rtoi(65536.0 * SAMPLE_RATE / file.real_value("carrier_hz", 0) + 0.5));

    rx = new(frame);
    foreach (file.clocks[k]) begin
      rx.push_clock(file.clocks[k]);
      if (rx.finished()) break;
    end
    result = rx.result;

    // Timestamp against the true RMARKER of antenna A
    truth = file.real_value("rmarker_a", 0);
    error = real'(mnr_model_math::time_diff(result.timestamp, 40'($rtoi(truth)))) -
        (truth - $floor(truth));
    $display(
        "[model_channel] %s: detect %0d, F %0d, tap %0d, skips %0d, repeats %0d, R %0d, angle %0d, error %.1f units",
        name, result.detect_frame, result.frames, result.fp_tap, result.skips, result.repeats,
        result.carrier_rate, result.angle, error);
    check(result.detected && result.confirmed, {name, ": frame received"});
    if (result.header_done)
      $display(
          "[model_channel] %s: header 0x%04h, CRC %0d", name, result.header_fields, result.crc_ok
      );
    check(!result.header_done || (result.header_ok && result.header_fields == 16'(file.number(
          "payload"))), $sformatf("%s: header 0x%04h", name, result.header_fields));
    check(error <= time_tolerance && error >= -time_tolerance, $sformatf(
          "%s: timestamp error %.1f units", name, error));

    // Carrier rate against the offset
    if (check_rate) begin
      real rate = file.real_value(
          "ppm", 0
      ) * 1e-6 * file.real_value(
          "carrier_hz", 0
      ) / SAMPLE_RATE * 4294967296.0;
      check(real'(result.carrier_rate) > 0.99 * rate && real'(result.carrier_rate) < 1.01 * rate,
            $sformatf("%s: carrier rate %0d against %.0f", name, result.carrier_rate, rate));
      check(result.skips > 0 && result.repeats == 0, {name, ": skips follow a fast transmitter"});

      // CLOCK_RATIO is the sample rate over the carrier, so rho is the offset per sample
      rate = file.real_value("ppm", 0) * 1e-6 * 4294967296.0;
      check(real'(result.clock_rate) > 0.98 * rate && real'(result.clock_rate) < 1.02 * rate,
            $sformatf("%s: clock rate %0d against %.0f", name, result.clock_rate, rate));
    end

    // Phase difference against the angle of arrival
    if (file.real_value("angle_deg", 0) != 0.0) begin
      real expected = file.real_value("angle_turns", 0) * 65536.0;
      real difference = real'(result.angle) - expected;
      check(difference < 400.0 && difference > -400.0, $sformatf(
            "%s: angle %0d against %.0f", name, result.angle, expected));
    end
  endtask

  initial begin
    $display("[model_channel] start");
    if (!$value$plusargs("cases=%s", cases)) begin
      $display(
          "TEST FAILED model_channel: +cases=FOLDER not given (run dv/py/mnr_cases.py FOLDER first)");
      $fatal(1);
    end
    test_tx();
    @(posedge clk);
    test_rx("clean_l31.adc", 0, 3, 4, 64, 0);
    @(posedge clk);
    test_rx("offset_l31.adc", 1, 2, 4, 128, 0);
    @(posedge clk);
    test_rx("drift_l127.adc", 0, 5, 6, 128, 1);
    @(posedge clk);
    test_rx("noisy_l127.adc", 1, 4, 6, 128, 0);
    @(posedge clk);
    $display("[model_channel] %0d checks, %0d failed", checks, failures);
    if (failures == 0) begin
      $display("TEST PASSED model_channel");
      $finish;
    end else begin
      $display("TEST FAILED model_channel: %s", first_failure);
      $fatal(1);
    end
  end

endmodule
