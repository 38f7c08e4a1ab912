// Ranging sequence tests

class mnr_test_sts_base extends mnr_test_rx_base;
  // Key, nonce and counter of the channel-model files that prepare_top.sh writes
  localparam logic [127:0] FILE_KEY = 128'h3c4fcf098815f7aba6d2ae2816157e2b;
  localparam logic [95:0] FILE_NONCE = 96'ha5a5a5a5_00000001_deadbeef;
  localparam logic [31:0] FILE_COUNTER = 32'h0000_7FF0;

  // TRACK_CONFIG with the loops off and the other fields at their reset values
  localparam logic [31:0] TRACK_OFF = 32'h0804_0804;

  // OP_CTRL bits
  localparam logic [31:0] OP_DC_ENABLE = 32'h10;
  localparam logic [31:0] OP_DUMP_ENABLE = 32'h4;
  localparam logic [31:0] OP_AGC_ENABLE = 32'h40;

  // RX_STATUS bits
  localparam int STATUS_VALID = 0;
  localparam int STATUS_HEADER_OK = 1;
  localparam int STATUS_STS_CHECKED = 3;
  localparam int STATUS_TAMPER = 4;
  localparam int STATUS_UNVERIFIED = 5;
  localparam int STATUS_TS_VALID = 6;

  localparam int LOOPBACK_GAIN = 96;
  localparam int RX_START_SYMBOLS = 2;
  localparam int FAILED_HEADER_WINDOW = 64;

  // ACQ_SHIFT of 6 keeps the acquisition words of L = 127 at this gain below sat9. At the reset
  // value of 4 the peak and its neighbours saturate, and a strong sidelobe of a random code can
  // tie with them and win as the earliest tap, which moves the path far off P_REF.
  localparam int ACQ_SHIFT_LONG = 6;
  localparam int LATENCY_LIMIT_CLOCKS = 6656;

  // Clock of the last rise of the interrupt pin that watch_irq saw, 0 for none
  longint unsigned irq_rise;

  // Configuration and code of the frame being checked
  mnr_cfg_t expected_cfg;
  int expected_code[$];

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // The model has no tracking loops, so bit-exact comparisons run with them off
  task automatic tracking_off();
    logic [1:0] resp;
    mnr_tb_axil_status_e status;
    env.host.write(REG_TRACK_CONFIG, TRACK_OFF, 4'hF, resp, status);
    if (status != AXIL_DONE || resp != 2'b00)
      info("TRACK_CONFIG is not writable, so the design is taken to have no tracking loops");
    else info("tracking loops off");
  endtask

  function logic [127:0] random_key();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function logic [95:0] random_nonce();
    return {$urandom(), $urandom(), $urandom()};
  endfunction

  // Write the shadow key and nonce and commit them with a starting counter
  task automatic commit_key(logic [127:0] key, logic [95:0] nonce, logic [31:0] counter,
                            string what);
    longint unsigned effect;
    load_key(key, nonce, counter);
    env.command(1 << CMD_KEY_COMMIT, effect);
    env.expect_reg(REG_COUNTER, counter, $sformatf("%s: COUNTER after KEY_COMMIT", what));
  endtask

  task automatic load_key(logic [127:0] key, logic [95:0] nonce, logic [31:0] counter);
    for (int word = 0; word < 4; word++) env.write(REG_KEY0 + 12'(4 * word), key[127-32*word-:32]);
    for (int word = 0; word < 3; word++)
      env.write(REG_NONCE0 + 12'(4 * word), nonce[95-32*word-:32]);
    env.write(REG_COUNTER_BASE, counter);
  endtask

  // Frame with a ranging sequence under a given key
  function mnr_model_pkg::mnr_model_frame sts_frame(int code_len, int pre_symbols, int pulses,
                                                    int payload_len, logic [127:0] key,
                                                    logic [95:0] nonce, logic [31:0] counter);
    mnr_model_pkg::mnr_model_frame frame = make_frame(code_len, pre_symbols, payload_len);
    frame.cfg.sts_pulses = SYMBOL_COUNT_WIDTH'(pulses);
    if (code_len > 64) frame.cfg.acq_shift = 3'(ACQ_SHIFT_LONG);
    frame.key = key;
    frame.nonce = nonce;
    frame.counter = counter;
    return frame;
  endfunction

  // Same frame as the receiver sees it, with the receiver's own key and counter
  function mnr_model_pkg::mnr_model_frame receiver_frame(mnr_model_pkg::mnr_model_frame sent,
                                                         logic [127:0] key, logic [95:0] nonce,
                                                         logic [31:0] counter);
    mnr_model_pkg::mnr_model_frame frame = new();
    frame.cfg = sent.cfg;
    frame.code = sent.code;
    frame.payload = sent.payload;
    frame.key = key;
    frame.nonce = nonce;
    frame.counter = counter;
    return frame;
  endfunction

  // ADC clock holding a sample of the looped-back frame
  function longint arrival_clock(longint delay, longint sample);
    return (longint'(launch_index) + delay + sample) / longint'(NUM_LANES);
  endfunction

  // Enable the receiver inside the preamble. A preamble that starts inside an acquisition block
  // can be detected on a partial correlation at a wrong tap, in the design and the model alike,
  // which loses the frame and says nothing about the sequence.
  function longint unsigned rx_start_clock(mnr_model_pkg::mnr_model_frame frame, longint delay);
    return longint'(arrival_clock(delay, longint'(RX_START_SYMBOLS) * frame.symbol_samples()));
  endfunction

  // Record the next rise of the interrupt pin. The watcher is left waiting if the pin stays low,
  // because disable fork would also stop the environment's own processes.
  task automatic watch_irq();
    irq_rise = 0;
    @(posedge env.host.vif.irq);
    irq_rise = env.sys.cycle;
  endtask

  // Print the rates and the timing correction next to the model's
  task automatic report_rates(mnr_model_pkg::mnr_model_rx_result expected, string what);
    logic [31:0] track;
    logic [31:0] carrier;
    logic [31:0] clock;
    logic [31:0] correction;
    env.read(REG_TRACK_CONFIG, track);
    env.read(REG_RX_CARRIER_RATE, carrier);
    env.read(REG_RX_CLOCK_RATE, clock);
    env.read(REG_RX_TIMING_CORRECTION, correction);
    info($sformatf(
         "%s: TRACK_CONFIG 0x%08h, RX_CARRIER_RATE %0d (model %0d), RX_CLOCK_RATE %0d (model %0d), RX_TIMING_CORRECTION %0d",
         what,
         track,
         $signed(
             carrier
         ),
         $signed(
             expected.carrier_rate
         ),
         $signed(
             clock
         ),
         $signed(
             expected.clock_rate
         ),
         $signed(
             correction
         )
         ));
    if (carrier != expected.carrier_rate)
      error($sformatf(
            "%s: RX_CARRIER_RATE %0d, model %0d",
            what,
            $signed(
                carrier
            ),
            $signed(
                expected.carrier_rate
            )
            ));
  endtask

  task automatic wait_rx_done(longint timeout, output bit done, output logic [31:0] irq);
    env.wait_irq(32'h1 << IRQ_RX_DONE, timeout, irq);
    done = irq[IRQ_RX_DONE];
  endtask

  // Print what the model expects of the sequence
  function void report_sequence(mnr_model_pkg::mnr_model_rx_result expected, string what);
    info($sformatf(
         "%s: model first path %0d, sequence first path %0d (peak u %0d), %0d skips and %0d repeats in the sequence, power ratio %0.3f, %s%s%s%s",
         what,
         expected.fp_tap,
         expected.sts_tap,
         expected.sts_peak_tap,
         expected.sts_skips,
         expected.sts_repeats,
         expected.sts_power_ratio,
         string'(expected.tamper ? "flagged" : "clean"),
         string'(expected.sts_early ? " EARLY" : ""),
         string'(expected.sts_late ? " LATE" : ""),
         string'(expected.sts_low_power ? " WEAK" : "")
         ));
  endfunction

  // Compare the sequence part of RX_STATUS, the sequence first path and its power
  task automatic check_sequence(bit expect_tamper, mnr_model_pkg::mnr_model_rx_result expected,
                                string what);
    logic [31:0] status;
    logic [31:0] first_path;
    logic [31:0] sequence_path;
    logic [31:0] sequence_power;

    env.read(REG_RX_STATUS, status);
    env.read(REG_RX_FIRST_PATH, first_path);
    env.read(REG_RX_STS_FIRST_PATH, sequence_path);
    env.read(REG_RX_STS_POWER, sequence_power);
    info($sformatf(
         "%s: RX_STATUS 0x%02h, first path %0d, sequence first path %0d, RX_STS_POWER %0d",
         what,
         status,
         first_path[9:0],
         sequence_path[9:0],
         sequence_power
         ));
    if (!status[STATUS_STS_CHECKED])
      error($sformatf("%s: RX_STATUS 0x%02h without STS_CHECKED", what, status));
    if (status[STATUS_TAMPER] != expect_tamper)
      error($sformatf("%s: RX_STATUS 0x%02h, TAMPER expected %0d", what, status, expect_tamper));
    if (status[STATUS_UNVERIFIED])
      error($sformatf("%s: RX_STATUS 0x%02h claims UNVERIFIED", what, status));
    if (!status[STATUS_TS_VALID])
      error($sformatf("%s: RX_STATUS 0x%02h without TS_VALID", what, status));
    if (expected.tamper != expect_tamper)
      error($sformatf(
            "%s: the model %s the frame", what, string'(expected.tamper ? "flags" : "passes")));
    if (int'(sequence_path[9:0]) != expected.sts_tap)
      error($sformatf(
            "%s: RX_STS_FIRST_PATH %0d, model %0d", what, sequence_path[9:0], expected.sts_tap));
    if (sequence_power != 32'(expected.sts_power))
      error($sformatf("%s: RX_STS_POWER %0d, model %0d", what, sequence_power, expected.sts_power));
    check_given_first_path(status, first_path, sequence_power, expected, what);
  endtask

  // Apply the check to the design's own preamble first path, so that a fault in the sequence
  // unit is told apart from a first path that differs from the model's
  task automatic check_given_first_path(logic [31:0] status, logic [31:0] first_path,
                                        logic [31:0] sequence_power,
                                        mnr_model_pkg::mnr_model_rx_result expected, string what);
    mnr_model_pkg::mnr_model_frame frame = new();
    mnr_model_pkg::mnr_model_sts rules;
    logic [31:0] fp_power;
    logic [31:0] frames;
    int tap = int'(first_path[9:0]);

    if (tap == expected.fp_tap) return;
    env.read(REG_RX_FP_POWER, fp_power);
    env.read(REG_RX_FRAMES, frames);
    frame.cfg = expected_cfg;
    frame.code = expected_code;
    rules = new(frame);
    foreach (rules.estimate[a, u]) rules.estimate[a][u] = expected.sts_estimate[a][u];
    rules.check(expected_cfg, int'(frames), tap, expected.fp_early_tap, longint'(fp_power));
    info($sformatf(
         "%s: with the design's first path %0d (p %0d, F %0d) the rules give RX_STS_POWER %0d, %s",
         what,
         tap,
         fp_power,
         frames,
         rules.sequence_power,
         string'(rules.tamper ? "TAMPER" : "no flag")
         ));
    if (sequence_power != 32'(rules.sequence_power) || status[STATUS_TAMPER] != rules.tamper)
      error($sformatf(
            "%s: given the design's first path, RX_STS_POWER %0d and TAMPER %0d, expected %0d and %0d",
            what,
            sequence_power,
            status[STATUS_TAMPER],
            rules.sequence_power,
            rules.tamper
            ));
  endtask
endclass

class mnr_test_sts_polarity extends mnr_test_sts_base;
  localparam int KEY_FILES = 3;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Expected-bits file of mnr_keystream.py
  function bit read_bits(string path, output logic [127:0] key, output logic [95:0] nonce,
                         output logic [31:0] counter, ref bit bits[$]);
    int fd = $fopen(path, "r");
    string line;
    int pulses;
    bits.delete();
    if (fd == 0) begin
      error($sformatf("cannot open %s", path));
      return 0;
    end
    void'($fgets(line, fd));
    if ($sscanf(
            line, "# key=%h nonce=%h counter=%d pulses=%d", key, nonce, counter, pulses
        ) != 4) begin
      error($sformatf("%s: header not understood: %s", path, line));
      $fclose(fd);
      return 0;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      for (int n = 0; n < line.len(); n++) begin
        if (line[n] == 8'h30) bits.push_back(1'b0);
        else if (line[n] == 8'h31) bits.push_back(1'b1);
      end
    end
    $fclose(fd);
    if (bits.size() != pulses) begin
      error($sformatf("%s: %0d bits for %0d pulses", path, bits.size(), pulses));
      return 0;
    end
    return 1;
  endfunction

  virtual task run();
    string  folder = "inputs";
    longint error_units;

    void'($value$plusargs("inputs=%s", folder));
    env.calibrate_time(error_units);
    for (int file = 0; file < KEY_FILES; file++) begin
      string path = $sformatf("%s/sts_bits_%0d.txt", folder, file);
      logic [127:0] key;
      logic [95:0] nonce;
      logic [31:0] counter;
      bit bits[$];
      mnr_model_pkg::mnr_model_frame frame;
      logic [TIME_WIDTH-1:0] tx_stamp;
      longint first;
      int wrong = 0;

      // Send a frame under the file's key
      if (!read_bits(path, key, nonce, counter, bits)) continue;
      info($sformatf("%s: P %0d, counter 0x%08h, key 0x%032h", path, bits.size(), counter, key));
      frame = sts_frame(31, 16, bits.size(), 0, key, nonce, counter);
      commit_key(key, nonce, counter, path);
      send(frame, tx_stamp);
      env.expect_reg(REG_COUNTER, counter + 32, $sformatf("%s: COUNTER after the frame", path));

      // Read each pulse's peak from the DAC port
      first = longint'(launch_index) + env.board.tx_model.sequence_start(frame) +
          longint'(PULSE_TAPS / 2);
      foreach (bits[p]) begin
        logic signed [7:0] expected = bits[p] ? -8'sd63 : 8'sd63;
        logic signed [7:0] seen = env.dac.sample_at(first + longint'(STS_PULSE_SPACING) * p);
        if (seen != expected) begin
          if (wrong < 5)
            error($sformatf("%s: pulse %0d peaks at %0d, keystream bit %0d", path, p, seen, bits[p]
                  ));
          wrong++;
        end
      end
      if (wrong != 0)
        error($sformatf("%s: %0d of %0d polarities differ", path, wrong, bits.size()));
      else info($sformatf("%s: all %0d polarities match", path, bits.size()));
    end
  endtask
endclass

class mnr_test_sts_loopback extends mnr_test_sts_base;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // A failed header leaves the sequence verdict of the timestamp group as it was
  task automatic check_failed_header(mnr_model_pkg::mnr_model_rx_result expected, bit wrong_key,
                                     string what);
    logic [31:0] status;
    env.read(REG_RX_STATUS, status);
    info($sformatf(
         "%s: RX_STATUS 0x%02h, model check: early %0d, late %0d, weak %0d",
         what,
         status,
         expected.sts_early,
         expected.sts_late,
         expected.sts_low_power
         ));
    if (expected.header_ok) error($sformatf("%s: the model decodes the inverted header", what));
    if (wrong_key && !expected.tamper)
      error($sformatf("%s: the model passes a sequence under the wrong key", what));
    if (status[STATUS_HEADER_OK])
      error($sformatf("%s: RX_STATUS 0x%02h claims HEADER_OK", what, status));
    if (status[STATUS_STS_CHECKED] != expected.sts_checked ||
        status[STATUS_TAMPER] != expected.tamper)
      error($sformatf(
            "%s: RX_STATUS 0x%02h, model STS_CHECKED %0d and TAMPER %0d",
            what,
            status,
            expected.sts_checked,
            expected.tamper
            ));
    if (!status[STATUS_VALID] || !status[STATUS_TS_VALID])
      error($sformatf("%s: RX_STATUS 0x%02h without VALID and TS_VALID", what, status));
  endtask

  virtual task run();
    int pulses = 128;
    int ppm = 0;
    int rounds = 1;
    int code_len = 127;
    int pre_symbols = 64;
    int compared = 0;
    int flip_bit = -1;
    bit wrong_key = $test$plusargs("wrong_key");
    longint error_units;

    void'($value$plusargs("pulses=%d", pulses));
    void'($value$plusargs("flip_header=%d", flip_bit));
    void'($value$plusargs("ppm=%d", ppm));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("code_len=%d", code_len));
    void'($value$plusargs("pre_symbols=%d", pre_symbols));
    env.calibrate_time(error_units);
    if (!$test$plusargs("track")) tracking_off();
    for (int round = 0; round < rounds; round++) begin
      logic [127:0] key = random_key();
      logic [95:0] nonce = random_nonce();
      logic [31:0] counter = $urandom();
      mnr_model_pkg::mnr_model_frame frame = sts_frame(
          code_len, pre_symbols, pulses, payload_bytes(), key, nonce, counter
      );
      mnr_model_pkg::mnr_model_rx_result expected;
      logic [TIME_WIDTH-1:0] tx_stamp;
      logic [31:0] start_counts[NUM_COUNTERS];
      int increments[NUM_COUNTERS];
      longint unsigned handshakes[$];
      longint unsigned effect;
      longint unsigned rx_cycle;
      logic [31:0] irq;
      logic [31:0] low;
      logic [31:0] high;
      longint delay;
      longint clocks;
      longint difference;
      int bursts;
      bit done;
      string what = $sformatf("round %0d", round);

      // Send, then receive with the transmitter's counter
      info($sformatf("%s: P %0d, %0d ppm, counter 0x%08h", what, pulses, ppm, counter));
      commit_key(key, nonce, counter, what);
      send(frame, tx_stamp);
      env.expect_reg(REG_COUNTER, counter + 32, $sformatf("%s: COUNTER after the frame", what));

      // Receive under the inverted key where the line asks for a sequence that cannot match
      if (wrong_key) frame.key = ~key;
      commit_key(frame.key, nonce, counter, what);

      // Play it back from a random phase
      delay = env.board.tx_model.frame_samples(frame) + 9000 + $urandom_range(0, 2000);
      env.adc.set_loopback(delay, LOOPBACK_GAIN);
      env.adc.set_offset(real'(ppm), 8179, longint'(launch_index) + delay - $urandom_range(0, 3000
                         ));
      // Close the window before the header of an inverted bit, so that the failed header ends the
      // receive and its timestamp group and sequence verdict stand
      frame.cfg.rx_window = 16'((flip_bit >= 0) ? FAILED_HEADER_WINDOW : 1024);
      rx_config(int'(frame.cfg.rx_window), 4112, 1);
      env.write(REG_ACQ_CONFIG, {21'd0, frame.cfg.acq_shift, 2'd0, frame.cfg.acq_block});

      // Invert one header bit on the way back
      env.adc.flip_first.delete();
      env.adc.flip_last.delete();
      if (flip_bit >= 0) begin
        longint header = longint'(env.board.tx_model.header_start(frame));
        longint first = longint'(launch_index) + header +
            longint'(flip_bit) * HEADER_PERIODS_PER_BIT * DATA_PERIOD_SAMPLES;
        env.adc.add_flip(first, first + HEADER_PERIODS_PER_BIT * DATA_PERIOD_SAMPLES - 1);
        info($sformatf("%s: header bit %0d inverted", what, flip_bit));
      end
      rx_cycle = rx_start_clock(frame, delay);
      clocks = arrival_clock(delay, env.board.tx_model.frame_samples(frame)) - longint'(rx_cycle);
      frame.cfg.rx_delayed = 1'b1;
      frame.cfg.dump_enable = 1'b1;
      env.read_counters(start_counts);
      bursts = env.memory.write_bursts;

      // Fill the buffer with the inverted payload, so that only a written byte can match
      foreach (frame.payload[n]) env.memory.write_byte(rx_buffer + 64'(n), ~frame.payload[n]);
      start_rx_at(rx_cycle, effect);
      info($sformatf("%s: receive from clock %0d, delay %0d samples", what, rx_cycle, delay));
      wait_rx_done(((clocks < receive_end_clocks(frame)) ? receive_end_clocks(frame) : clocks) + 40000,
                   done, irq);
      if (!done) begin
        error($sformatf("%s: RX_DONE not raised (IRQ_STATUS 0x%02h)", what, irq));
        recover(what);
        continue;
      end

      // Predict from the driven stream
      rf_handshakes(handshakes);
      expected = predict(frame, rx_cycle, clocks, handshakes);
      info($sformatf(
           "%s: model detects in frame %0d, %0d frames, %0d skips, %0d repeats, header %s",
           what,
           expected.detect_frame,
           expected.frames,
           expected.skips,
           expected.repeats,
           string'(expected.header_ok ? "good" : "bad")
           ));
      report_sequence(expected, what);
      if (!expected.sts_checked) error($sformatf("%s: the model made no sequence check", what));

      // Compare the timestamp with the delay and the model
      env.read(REG_RX_TS_LO, low);
      env.read(REG_RX_TS_HI, high);
      difference = longint'(mnr_pkg::time_diff({high[7:0], low}, tx_stamp));
      info($sformatf(
           "%s: receive minus transmit %0d units, delay %0d units", what, difference, 64 * delay));
      if (ppm == 0 && (difference < 64 * delay - 1 || difference > 64 * delay + 1))
        error(
            $sformatf(
            "%s: receive minus transmit %0d units, expected %0d +/- 1", what, difference, 64 * delay
            ));
      if ({high[7:0], low} != expected.timestamp)
        error($sformatf(
              "%s: RX_TS 0x%02h%08h, model 0x%010h", what, high[7:0], low, expected.timestamp));

      report_rates(expected, what);
      if (expected.sts_slips != "")
        info($sformatf("%s: model slips in the window:%s", what, expected.sts_slips));

      // Compare the dump, the status and the counters
      compare_dump(expected, what, bursts);
      if (expected.header_ok) compared++;
      if (expected.header_ok) check_payload_bytes(frame, what);
      expected_cfg  = frame.cfg;
      expected_code = frame.code;
      if (flip_bit >= 0) check_failed_header(expected, wrong_key, what);
      else check_sequence(wrong_key, expected, what);
      increments = '{default: 0};
      increments[CNT_HEADER_ERROR] = expected.header_errors;
      increments[CNT_RX_TIMEOUT] = int'(expected.receive_timeout);
      increments[CNT_DELIM_TIMEOUT] = expected.delim_timeouts;
      increments[CNT_TAMPER] = int'(expected.tamper && expected.header_ok);
      env.expect_counters(start_counts, increments, what);
      clear_irq();
      env.adc.flip_first.delete();
      env.adc.flip_last.delete();
      env.adc.mode = ADC_SILENT;
    end
    if (compared == 0 && flip_bit < 0) error("no round had a good header, so no dump was compared");
  endtask
endclass

class mnr_test_sts_tamper extends mnr_test_sts_base;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    mnr_model_pkg::mnr_model_adc_file reader = new();
    mnr_model_pkg::mnr_model_frame frame = new();
    mnr_model_pkg::mnr_model_rx_result expected;
    longint unsigned handshakes[$];
    logic [31:0] code_words[8];
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    logic [31:0] irq;
    longint unsigned rx_cycle;
    longint unsigned effect;
    longint error_units;
    string path;
    string moved;
    int advance = 0;
    int p_ref = 64;
    int tamper = -1;
    int bursts;
    bit expect_tamper;
    bit done;

    // Load the stimulus and the copy's geometry
    if (!$value$plusargs("stimulus=%s", path)) mnr_tb_log::fail("no +stimulus=FILE given");
    if (!$value$plusargs("tamper=%d", tamper)) mnr_tb_log::fail("no +tamper=0 or 1 given");
    void'($value$plusargs("advance=%d", advance));
    void'($value$plusargs("p_ref=%d", p_ref));
    if (!reader.load(path)) mnr_tb_log::fail($sformatf("stimulus %s: %s", path, reader.error));
    reader.code(frame.code);
    frame.cfg.code_len = CODE_LEN_WIDTH'(frame.code.size());
    frame.cfg.pre_symbols = SYMBOL_COUNT_WIDTH'(reader.number("pre_symbols"));
    frame.cfg.sts_pulses = SYMBOL_COUNT_WIDTH'(reader.number("sts_pulses"));
    frame.cfg.p_ref = TAP_WIDTH'(p_ref);
    frame.cfg.rx_delayed = 1'b1;
    frame.cfg.dump_enable = 1'b1;
    frame.key = FILE_KEY;
    frame.nonce = FILE_NONCE;
    frame.counter = FILE_COUNTER;

    expect_tamper = (tamper != 0);
    info($sformatf(
         "%s: P %0d, P_REF %0d, copy %0d taps early, %s expected",
         path,
         frame.cfg.sts_pulses,
         p_ref,
         advance,
         string'(expect_tamper ? "TAMPER" : "no flag")
         ));

    // Program the receiver and play the file from its enable
    env.calibrate_time(error_units);
    tracking_off();
    code_words = '{default: '0};
    foreach (frame.code[k])
      code_words[k/16][2*(k%16)+:2] = (frame.code[k] > 0) ? 2'd1 : (frame.code[k] < 0) ? 2'd3 : 2'd0;
    for (int word = 0; word < 8; word++) env.write(REG_CODE0 + 12'(4 * word), code_words[word]);
    env.write(REG_CODE_LEN, 32'(frame.cfg.code_len));
    env.write(REG_PRE_SYMBOLS, 32'(frame.cfg.pre_symbols));
    env.write(REG_STS_PULSES, 32'(frame.cfg.sts_pulses));
    env.write(REG_P_REF, 32'(p_ref));
    commit_key(FILE_KEY, FILE_NONCE, FILE_COUNTER, path);
    rx_config(1024, 4112, 1);
    rx_cycle = env.sys.cycle + 400;
    void'(env.adc.load_file(path, rx_cycle));
    env.read_counters(start_counts);
    bursts = env.memory.write_bursts;
    start_rx_at(rx_cycle, effect);
    wait_rx_done(longint'(reader.clocks.size()) + 40000, done, irq);
    if (!done) begin
      error($sformatf("RX_DONE not raised (IRQ_STATUS 0x%02h)", irq));
      recover("stimulus");
      return;
    end

    // Predict from the file and compare
    rf_handshakes(handshakes);
    expected = predict(frame, rx_cycle, longint'(reader.clocks.size()), handshakes);
    report_sequence(expected, "stimulus");
    moved_counters(start_counts, moved);
    info($sformatf("IRQ_STATUS 0x%02h, counted:%s", irq, moved));
    compare_dump(expected, "stimulus", bursts);
    expected_cfg  = frame.cfg;
    expected_code = frame.code;
    check_sequence(expect_tamper, expected, "stimulus");
    increments = '{default: 0};
    increments[CNT_TAMPER] = int'(expect_tamper);
    increments[CNT_HEADER_ERROR] = int'(!expected.header_ok);
    env.expect_counters(start_counts, increments, "stimulus");
    clear_irq();
    env.adc.mode = ADC_SILENT;
  endtask
endclass

class mnr_test_sts_key_change extends mnr_test_sts_base;
  localparam int FRAMES = 3;
  localparam int GAP_SYMBOLS = 60;
  localparam int COMMIT_AFTER_CLOCKS = 2000;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    logic [127:0] keys[2];
    logic [95:0] nonces[2];
    logic [31:0] counters[2];
    mnr_model_pkg::mnr_model_frame frames[FRAMES];
    longint launches[FRAMES];
    longint first_index;
    longint delay;
    longint error_units;

    env.calibrate_time(error_units);
    tracking_off();
    foreach (keys[k]) begin
      keys[k] = random_key();
      nonces[k] = random_nonce();
      counters[k] = $urandom();
    end

    // Frame 1 uses the old key, frames 2 and 3 the new one from its stored counter
    frames[0] = sts_frame(31, 32, 128, 0, keys[0], nonces[0], counters[0]);
    frames[1] = sts_frame(31, 32, 128, 0, keys[1], nonces[1], counters[1]);
    frames[2] = sts_frame(31, 32, 128, 0, keys[1], nonces[1], counters[1] + 32);
    commit_key(keys[0], nonces[0], counters[0], "transmit");
    foreach (frames[n]) begin
      transmit_one(frames, n, launches, keys[1], nonces[1], counters[1]);
      if (n == 0) first_index = longint'(launch_index);
    end

    // Receive the three frames back
    delay = launches[FRAMES-1] - first_index + env.board.tx_model.frame_samples(frames[FRAMES-1]) +
        9000;
    env.adc.set_loopback(delay, LOOPBACK_GAIN);
    env.adc.set_offset(0.0, 8179, 0);
    commit_key(keys[0], nonces[0], counters[0], "receive");
    foreach (frames[n]) receive_one(frames, n, launches, delay, keys, nonces, counters);
    env.adc.mode = ADC_SILENT;
  endtask

  // Send frame n, committing the new key during the first frame
  task automatic transmit_one(mnr_model_pkg::mnr_model_frame frames[FRAMES], int n,
                              ref longint launches[FRAMES], input logic [127:0] new_key,
                              input logic [95:0] new_nonce, input logic [31:0] new_counter);
    mnr_model_pkg::mnr_model_frame frame = frames[n];
    longint unsigned effect;
    logic [31:0] irq;
    logic [TIME_WIDTH-1:0] launch;
    string what = $sformatf("transmit %0d", n + 1);

    // Launch the later frames a fixed gap after the one before
    frame.cfg.tx_delayed = (n != 0);
    if (n != 0) begin
      longint next = launches[n-1] + env.board.tx_model.frame_samples(
          frames[n-1]
      ) + longint'(GAP_SYMBOLS) * frame.symbol_samples();
      frame.cfg.tx_time = mnr_model_pkg::mnr_model_math::time_add(
          env.time_at(longint'(next / NUM_LANES)), UNITS_PER_SAMPLE * (next % NUM_LANES));
    end
    env.set_op_ctrl(OP_DC_ENABLE | (frame.cfg.tx_delayed ? 32'h1 : 32'h0));
    env.load_frame(frame, 64'h1000);
    env.command(1 << CMD_TX_START, effect);
    launch = env.board.tx_model.launch_time(frame, env.time_at(effect));
    launch_index = 3 * env.cycle_at(launch) + (launch - env.time_at(env.cycle_at(launch))) / 64;
    launches[n] = longint'(launch_index);
    info($sformatf("%s: launch at sample %0d, counter 0x%08h", what, launches[n], frame.counter));

    // Commit the next key while the first frame is on the air
    if (n == 0) begin
      env.wait_clocks(COMMIT_AFTER_CLOCKS + longint'(env.cycle_at(launch
                      )) - longint'(env.sys.cycle));
      commit_key(new_key, new_nonce, new_counter, "commit during frame 1");
    end
    env.wait_irq(32'h1 << IRQ_TX_DONE, longint'(env.cycle_at(launch
                 )) - longint'(env.sys.cycle) + frame_clocks(frame) + 2000, irq);
    if (!irq[IRQ_TX_DONE]) begin
      error($sformatf("%s: TX_DONE not raised (IRQ_STATUS 0x%02h)", what, irq));
      return;
    end
    env.wait_clocks(8);
    void'(env.board.check_tx(frame, effect, env.sys.cycle, what));

    // The commit cancels the advance of frame 1
    env.expect_reg(REG_COUNTER, (n == 0) ? new_counter : frame.counter + 32, $sformatf(
                   "%s: COUNTER", what));
    clear_irq();
  endtask

  // Receive frame n with the key the receiver holds for it
  task automatic receive_one(mnr_model_pkg::mnr_model_frame frames[FRAMES], int n,
                             longint launches[FRAMES], longint delay, logic [127:0] keys[2],
                             logic [95:0] nonces[2], logic [31:0] counters[2]);
    mnr_model_pkg::mnr_model_frame frame;
    mnr_model_pkg::mnr_model_rx_result expected;
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    longint unsigned handshakes[$];
    longint unsigned rx_cycle;
    longint unsigned effect;
    longint clocks;
    logic [31:0] irq;
    bit done;
    bit expect_tamper = (n == 2);
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] code_words[8];
    string what = $sformatf("receive %0d", n + 1);

    // Frame 3 is received with frame 2's counter, a negative control that must be flagged
    if (n == 2) commit_key(keys[1], nonces[1], counters[1], "wrong counter for frame 3");
    if (n == 0) frame = receiver_frame(frames[n], keys[0], nonces[0], counters[0]);
    else frame = receiver_frame(frames[n], keys[1], nonces[1], counters[1]);
    frame.cfg.rx_delayed = 1'b1;
    launch_index = longint'(launches[n]);
    rx_cycle = rx_start_clock(frame, delay);
    clocks = arrival_clock(delay, env.board.tx_model.frame_samples(frame)) - longint'(rx_cycle);
    if (longint'(rx_cycle) < longint'(env.sys.cycle) + 200)
      error($sformatf("%s: the frame arrives at clock %0d, too soon to start", what, rx_cycle));

    // Load this frame's own code, because every frame was sent with a code of its own
    code_words = '{default: '0};
    foreach (frame.code[k])
      code_words[k/16][2*(k%16)+:2] = (frame.code[k] > 0) ? 2'd1 : (frame.code[k] < 0) ? 2'd3 : 2'd0;
    for (int word = 0; word < 8; word++) env.write(REG_CODE0 + 12'(4 * word), code_words[word]);
    rx_config(1024, 4112, 0);
    env.read_counters(start_counts);
    start_rx_at(rx_cycle, effect);
    info($sformatf(
         "%s: receive from clock %0d, %s expected",
         what,
         rx_cycle,
         string'(expect_tamper ? "TAMPER" : "no flag")
         ));

    // Commit the new key while frame 1 is received
    if (n == 0) begin
      env.wait_clocks(longint'(rx_cycle) + COMMIT_AFTER_CLOCKS - longint'(env.sys.cycle));
      commit_key(keys[1], nonces[1], counters[1], "commit during receive 1");
    end
    wait_rx_done(longint'(rx_cycle) + clocks + 40000 - longint'(env.sys.cycle), done, irq);
    if (!done) begin
      error($sformatf("%s: RX_DONE not raised (IRQ_STATUS 0x%02h)", what, irq));
      recover(what);
      return;
    end

    // Predict with the receiver's key and compare the timestamp and the flags
    rf_handshakes(handshakes);
    expected = predict(frame, rx_cycle, clocks, handshakes, 0);
    report_sequence(expected, what);
    env.read(REG_RX_TS_LO, low);
    env.read(REG_RX_TS_HI, high);
    if ({high[7:0], low} != expected.timestamp)
      error($sformatf(
            "%s: RX_TS 0x%02h%08h, model 0x%010h (last delimiter frame %0d)",
            what,
            high[7:0],
            low,
            expected.timestamp,
            expected.last_delim_frame
            ));
    expected_cfg  = frame.cfg;
    expected_code = frame.code;
    check_sequence(expect_tamper, expected, what);
    increments = '{default: 0};
    increments[CNT_TAMPER] = int'(expect_tamper);
    increments[CNT_HEADER_ERROR] = int'(!expected.header_ok);
    env.expect_counters(start_counts, increments, what);
    env.expect_reg(REG_COUNTER, (n == 0) ? counters[1] : counters[1] + 32, $sformatf(
                   "%s: COUNTER", what));
    clear_irq();
  endtask
endclass

class mnr_test_sts_commit_advance extends mnr_test_sts_base;
  localparam int SWEEP = 6;
  localparam int SWEEP_NONE = -1000;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    logic [127:0] key = random_key();
    logic [95:0] nonce = random_nonce();
    logic [31:0] counter = $urandom();
    mnr_model_pkg::mnr_model_frame frame;
    longint unsigned effect;
    longint done_offset;
    logic [31:0] irq;
    logic [31:0] last_counter;
    int only_shift = SWEEP_NONE;
    longint error_units;

    env.calibrate_time(error_units);

    // Find the clock of TX_DONE relative to the command on a reference frame
    frame = sts_frame(31, 16, 128, 0, key, nonce, counter);
    commit_key(key, nonce, counter, "reference");
    env.set_op_ctrl(OP_DC_ENABLE);
    env.load_frame(frame, 64'h1000);
    clear_irq();
    env.write(REG_IRQ_ENABLE, 32'h1 << IRQ_TX_DONE);
    fork
      watch_irq();
    join_none
    env.command(1 << CMD_TX_START, effect);
    env.wait_irq(32'h1 << IRQ_TX_DONE, frame_clocks(frame) + 2000, irq);
    if (!irq[IRQ_TX_DONE] || irq_rise == 0) begin
      error($sformatf("reference: TX_DONE not raised (IRQ_STATUS 0x%02h)", irq));
      return;
    end
    done_offset = longint'(irq_rise) - longint'(effect);
    info($sformatf("reference: interrupt %0d clocks after the command", done_offset));
    env.expect_reg(REG_COUNTER, counter + 32, "reference: COUNTER");
    clear_irq();

    // Commit around the end of the frame, where the counter advance falls, or on one clock only
    void'($value$plusargs("shift=%d", only_shift));
    last_counter = counter;
    for (int shift = -SWEEP; shift <= SWEEP; shift++) begin
      logic [31:0] base = $urandom();
      longint unsigned actual;
      string what = $sformatf("commit %0d clocks from the interrupt", shift);
      if (only_shift != SWEEP_NONE && shift != only_shift) continue;

      frame = sts_frame(31, 16, 128, 0, key, nonce, last_counter);
      commit_key(key, nonce, last_counter, what);
      env.load_frame(frame, 64'h1000);
      env.command(1 << CMD_TX_START, effect);
      load_key(key, nonce, base);
      timed_command(1 << CMD_KEY_COMMIT, effect + longint'(done_offset + shift), actual);
      env.wait_irq(32'h1 << IRQ_TX_DONE, frame_clocks(frame) + 2000, irq);
      env.wait_clocks(8);
      void'(env.board.check_tx(frame, effect, env.sys.cycle, what));
      info($sformatf(
           "%s: commit in clock %0d, %0d after the command",
           what,
           actual,
           longint'(actual) - longint'(effect)
           ));
      env.expect_reg(REG_COUNTER, base, $sformatf("%s: COUNTER", what));
      clear_irq();
      last_counter = base;
    end

    // The next frame uses the committed counter
    frame = sts_frame(31, 16, 128, 0, key, nonce, last_counter);
    env.load_frame(frame, 64'h1000);
    env.command(1 << CMD_TX_START, effect);
    transmit(frame, effect, "frame after the sweep");
    env.expect_reg(REG_COUNTER, last_counter + 32, "after the sweep: COUNTER");
    env.write(REG_IRQ_ENABLE, 32'h0);
  endtask
endclass

class mnr_test_sts_gain_step extends mnr_test_sts_base;
  localparam int CLIP_GAIN = 512;
  localparam int MARGIN_CLOCKS = 2000;
  localparam logic [31:0] AGC_CONFIG_VALUE = 32'h0008_0407;
  localparam logic [31:0] AGC_LEVELS_VALUE = 32'hFFFF_0000;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Drive the loopback into clipping for a span of clocks
  task automatic clip(longint first, longint last);
    env.wait_clocks(first - longint'(env.sys.cycle));
    info($sformatf("loopback gain %0d/64 from clock %0d to %0d", CLIP_GAIN, first, last));
    env.adc.gain = CLIP_GAIN;
    env.wait_clocks(last - longint'(env.sys.cycle));
    env.adc.gain = LOOPBACK_GAIN;
  endtask

  virtual task run();
    logic [127:0] key = random_key();
    logic [95:0] nonce = random_nonce();
    logic [31:0] counter = $urandom();
    mnr_model_pkg::mnr_model_frame frame = sts_frame(31, 64, 1024, 0, key, nonce, counter);
    logic [TIME_WIDTH-1:0] tx_stamp;
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    logic [31:0] status;
    logic [31:0] irq;
    longint unsigned effect;
    longint unsigned rx_cycle;
    longint delay;
    longint clocks;
    longint first;
    longint last;
    int requests;
    bit done;
    longint error_units;

    env.calibrate_time(error_units);
    commit_key(key, nonce, counter, "transmit");
    send(frame, tx_stamp);
    commit_key(key, nonce, counter, "receive");

    // Let the AGC step only on clipping, and clip during the sequence
    env.write(REG_RF_SETTLE, 32'd16);
    env.write(REG_AGC_CONFIG, AGC_CONFIG_VALUE);
    env.write(REG_AGC_LEVELS, AGC_LEVELS_VALUE);
    delay = env.board.tx_model.frame_samples(frame) + 9000;
    env.adc.set_loopback(delay, LOOPBACK_GAIN);
    env.adc.set_offset(0.0, 8179, 0);
    rx_config(1024, 4112, 0);
    env.set_op_ctrl(OP_DC_ENABLE | OP_AGC_ENABLE);
    rx_cycle = rx_start_clock(frame, delay);
    clocks = arrival_clock(delay, env.board.tx_model.frame_samples(frame)) - longint'(rx_cycle);
    first = arrival_clock(delay, env.board.tx_model.sequence_start(frame)) + MARGIN_CLOCKS;
    last = arrival_clock(delay, env.board.tx_model.header_start(frame)) - MARGIN_CLOCKS;
    env.read_counters(start_counts);
    requests = env.rf.requests.size();
    start_rx_at(rx_cycle, effect);
    fork
      clip(first, last);
    join_none
    wait_rx_done(clocks + 40000, done, irq);
    if (!done) begin
      error($sformatf("RX_DONE not raised (IRQ_STATUS 0x%02h)", irq));
      recover("gain step");
      return;
    end

    // One UNVERIFIED for the frame, however many steps were forced
    info($sformatf("%0d RF requests during the receive", env.rf.requests.size() - requests));
    env.read(REG_RX_STATUS, status);
    info($sformatf("RX_STATUS 0x%02h", status));
    if (!status[STATUS_UNVERIFIED]) error($sformatf("RX_STATUS 0x%02h without UNVERIFIED", status));
    if (status[STATUS_TAMPER] || status[STATUS_STS_CHECKED])
      error($sformatf("RX_STATUS 0x%02h claims a sequence check", status));
    if (!status[STATUS_VALID] || !status[STATUS_HEADER_OK])
      error($sformatf("RX_STATUS 0x%02h without VALID and HEADER_OK", status));
    increments = '{default: 0};
    increments[CNT_UNVERIFIED] = 1;
    env.expect_counters(start_counts, increments, "gain step in the sequence");
    clear_irq();
    env.adc.mode = ADC_SILENT;
    env.set_op_ctrl(OP_DC_ENABLE);
  endtask
endclass

class mnr_test_sts_latency extends mnr_test_sts_base;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    mnr_model_pkg::mnr_model_adc_file reader = new();
    mnr_model_pkg::mnr_model_frame frame = new();
    logic [31:0] code_words[8];
    logic [31:0] status;
    logic [31:0] irq;
    logic [31:0] low;
    logic [31:0] high;
    logic [TIME_WIDTH-1:0] last_time;
    longint unsigned rx_cycle;
    longint unsigned effect;
    longint last_sample;
    longint latency;
    longint error_units;
    string path;
    real truth;

    // Load a long frame from the channel model
    if (!$value$plusargs("stimulus=%s", path)) mnr_tb_log::fail("no +stimulus=FILE given");
    if (!reader.load(path)) mnr_tb_log::fail($sformatf("stimulus %s: %s", path, reader.error));
    reader.code(frame.code);
    frame.cfg.code_len = CODE_LEN_WIDTH'(frame.code.size());
    frame.cfg.pre_symbols = SYMBOL_COUNT_WIDTH'(reader.number("pre_symbols"));
    frame.cfg.sts_pulses = SYMBOL_COUNT_WIDTH'(reader.number("sts_pulses"));
    info($sformatf(
         "%s: L %0d, N %0d, P %0d, LENGTH %0d, %0d clocks",
         path,
         frame.code.size(),
         frame.cfg.pre_symbols,
         frame.cfg.sts_pulses,
         reader.number(
             "payload"
         ),
         reader.clocks.size()
         ));

    // Receive it with only RX_TIMESTAMP on the interrupt pin
    env.calibrate_time(error_units);
    code_words = '{default: '0};
    foreach (frame.code[k])
      code_words[k/16][2*(k%16)+:2] = (frame.code[k] > 0) ? 2'd1 : (frame.code[k] < 0) ? 2'd3 : 2'd0;
    for (int word = 0; word < 8; word++) env.write(REG_CODE0 + 12'(4 * word), code_words[word]);
    env.write(REG_CODE_LEN, 32'(frame.cfg.code_len));
    env.write(REG_PRE_SYMBOLS, 32'(frame.cfg.pre_symbols));
    env.write(REG_STS_PULSES, 32'(frame.cfg.sts_pulses));
    commit_key(FILE_KEY, FILE_NONCE, FILE_COUNTER, path);
    rx_config(1024, 4112, 0);
    clear_irq();
    env.write(REG_IRQ_ENABLE, 32'h1 << IRQ_RX_TIMESTAMP);
    rx_cycle = env.sys.cycle + 400;
    void'(env.adc.load_file(path, rx_cycle));
    start_rx_at(rx_cycle, effect);
    fork
      watch_irq();
    join_none

    // The last sequence sample lies 32L + 128P - 1 samples after the true RMARKER
    truth = real'(env.time_at(rx_cycle)) + reader.real_value("rmarker_a", 0);
    last_time = TIME_WIDTH'(longint'(truth) + longint'(UNITS_PER_SAMPLE) *
                           (4 * frame.symbol_samples() + STS_PULSE_SPACING * frame.sts_pulses() - 1));
    last_sample = longint'(env.cycle_at(last_time));
    env.wait_irq(32'h1 << IRQ_RX_TIMESTAMP, last_sample - longint'(env.sys.cycle) + 40000, irq);

    // Clocks from the last sequence sample at the ADC port to the interrupt
    env.read(REG_RX_STATUS, status);
    info($sformatf("RX_STATUS 0x%02h, IRQ_STATUS 0x%02h", status, irq));
    if (!status[STATUS_TS_VALID] || !irq[IRQ_RX_TIMESTAMP])
      error($sformatf("RX_STATUS 0x%02h, IRQ_STATUS 0x%02h without the timestamp", status, irq));
    if (irq_rise == 0) error("the interrupt pin never rose for RX_TIMESTAMP");
    else begin
      latency = longint'(irq_rise) - last_sample;
      info($sformatf(
           "last sequence sample in clock %0d, interrupt in clock %0d, latency %0d clocks",
           last_sample,
           irq_rise,
           latency
           ));
      if (latency > LATENCY_LIMIT_CLOCKS || latency < 0)
        error($sformatf("latency %0d clocks, limit %0d", latency, LATENCY_LIMIT_CLOCKS));
    end
    // Expect a clean check, or no check for a frame without a sequence
    if (status[STATUS_STS_CHECKED] != (frame.sts_pulses() != 0) || status[STATUS_TAMPER] ||
        status[STATUS_UNVERIFIED])
      error($sformatf("RX_STATUS 0x%02h, a clean sequence expected with P = %0d", status,
                      frame.sts_pulses()));

    // Print the timestamp against the channel truth
    env.read(REG_RX_TS_LO, low);
    env.read(REG_RX_TS_HI, high);
    info($sformatf("RX_TS minus channel truth %0.1f units", real'({high[7:0], low}) - truth));

    // The file ends inside the payload, so end the receive here
    recover("latency");
    env.write(REG_IRQ_ENABLE, 32'h0);
    clear_irq();
  endtask
endclass
