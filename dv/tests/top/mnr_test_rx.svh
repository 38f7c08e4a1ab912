// Receive tests

class mnr_test_rx_base extends mnr_test_seq_abort;
  // The model's default detector latency is a placeholder, so set the value the receive control
  // guide fixes (Acquisition) before any comparison
  localparam int DETECT_LATENCY_CLOCKS = 33;

  // Wait on for RX_DONE after an ERROR, because a flag counted at the end of a receive comes
  // before its dump, and a delimiter timeout inside the window lets the receive go on
  task automatic wait_done(logic [31:0] first, longint timeout, output logic [31:0] irq);
    irq = first;
    if (irq[IRQ_RX_DONE] || !irq[IRQ_ERROR]) return;
    env.wait_irq(32'h1 << IRQ_RX_DONE, timeout, irq);
  endtask

  // Detector latency for the model, which +detect_latency=N overrides for diagnosis only
  function int detect_latency();
    int clocks = DETECT_LATENCY_CLOCKS;
    void'($value$plusargs("detect_latency=%d", clocks));
    return clocks;
  endfunction

  logic [63:0] rx_buffer = 64'h10_0000;
  logic [63:0] dump_buffer = 64'h20_0000;
  longint unsigned launch_index;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Tracking loops on only with +track=1, because the model's loops are not yet
  // bit exact against the specification
  function bit track_loops();
    int track = 0;
    void'($value$plusargs("track=%d", track));
    return track != 0;
  endfunction

  // Receive settings shared by every test
  task automatic rx_config(int window, int delim_limit, bit dump);
    env.write(REG_TRACK_CONFIG, track_loops() ? 32'h8E06_0804 : 32'h0E06_0804);
    env.write(REG_RX_WINDOW, 32'(window));
    env.write(REG_RX_DELIM_LIMIT, 32'(delim_limit));
    env.write(REG_RX_BUF_ADDR_LO, rx_buffer[31:0]);
    env.write(REG_RX_BUF_ADDR_HI, rx_buffer[63:32]);
    env.write(REG_RX_BUF_LEN, 32'd1023);
    env.write(REG_DUMP_ADDR_LO, dump_buffer[31:0]);
    env.write(REG_DUMP_ADDR_HI, dump_buffer[63:32]);
    env.set_op_ctrl(32'h10 | (dump ? 32'h4 : 32'h0));
  endtask

  // Send a frame at once and return its timestamp
  task automatic send(mnr_model_pkg::mnr_model_frame frame, output logic [TIME_WIDTH-1:0] stamp);
    longint unsigned effect;
    logic [TIME_WIDTH-1:0] launch;
    logic [31:0] low;
    logic [31:0] high;
    frame.cfg.tx_delayed = 1'b0;
    env.set_op_ctrl(32'h10);
    env.load_frame(frame, 64'h1000);
    env.command(1 << CMD_TX_START, effect);
    transmit(frame, effect, "loopback frame");
    launch = env.board.tx_model.launch_time(frame, env.time_at(effect));
    launch_index = 3 * env.cycle_at(launch) + (launch - env.time_at(env.cycle_at(launch))) / 64;
    env.read(REG_TX_TS_LO, low);
    env.read(REG_TX_TS_HI, high);
    stamp = {high[7:0], low};
  endtask

  // Start a delayed receive whose first sample stands in a given clock
  task automatic start_rx_at(longint unsigned cycle, output longint unsigned effect);
    logic [TIME_WIDTH-1:0] start = env.time_at(cycle);
    logic [31:0] control;
    env.write(REG_RX_TIME_LO, start[31:0]);
    env.write(REG_RX_TIME_HI, 32'(start[39:32]));
    env.read(REG_OP_CTRL, control);
    env.set_op_ctrl(control | 32'h2);
    env.command(1 << CMD_RX_START, effect);
  endtask

  // Clocks of the RF handshakes the testbench's RF port has accepted so far
  function void rf_handshakes(output longint unsigned cycles[$]);
    cycles.delete();
    foreach (env.rf.requests[index]) cycles.push_back(env.rf.requests[index].cycle);
  endfunction

  // Clocks from the receive enable to the first sample the front end labels
  localparam int FRONT_ENABLE_LAG_CLOCKS = 1;

  // Clocks from the receive start to the end of a receive that returns to acquisition, detects
  // again as its window closes and then finds no delimiter
  function longint receive_end_clocks(mnr_model_pkg::mnr_model_frame frame);
    longint block = (frame.cfg.acq_block == 0) ? 1 : longint'(frame.cfg.acq_block);
    return symbol_clocks(frame, longint'(frame.cfg.rx_window) + longint'(frame.cfg.rx_delim_limit) +
                         8 * (block + 2)) + 2000;
  endfunction

  // Predict the receive result from the ADC stream that was or will be driven. The model runs on
  // to the latest end of the receive unless it finishes first, and the port is silent past the
  // given clocks.
  function mnr_model_pkg::mnr_model_rx_result predict(
      mnr_model_pkg::mnr_model_frame frame, longint unsigned first_cycle, longint clocks,
      longint unsigned handshakes[$], bit report_settle = 1, bit to_receive_end = 1);
    mnr_model_pkg::mnr_model_rx model;
    longint settle_first = -1;
    longint settle_last = -1;
    int offset = 0;

    if (to_receive_end && clocks < receive_end_clocks(frame)) clocks = receive_end_clocks(frame);

    frame.cfg.track_enable = track_loops();
    model = new(frame);
    model.detect_latency_clocks = detect_latency();

    // Start the model one clock after the enable clock, where the front end
    // takes its first sample; the plusarg shifts it further for diagnosis only
    void'($value$plusargs("rx_first_offset=%d", offset));
    first_cycle += longint'(FRONT_ENABLE_LAG_CLOCKS + offset);

    // Push every clock, marking those that follow an RF handshake as settle time
    for (longint clock = 0; clock < clocks && !model.finished(); clock++) begin
      mnr_model_pkg::mnr_model_adc_clock_t entry;
      longint unsigned cycle = first_cycle + longint'(clock);
      bit valid = 1'b1;
      foreach (handshakes[index])
      if (cycle > handshakes[index] && cycle <= handshakes[index] + longint'(frame.cfg.rf_settle))
        valid = 1'b0;
      if (!valid) begin
        if (settle_first < 0) settle_first = clock;
        settle_last = clock;
      end
      entry.time_base = env.time_at(cycle);
      entry.sample = env.adc.samples_at(cycle);
      model.push_clock(entry, valid);
    end
    if (report_settle) begin
      if (settle_first >= 0)
        info($sformatf("model: settle time on receive clocks %0d to %0d", settle_first, settle_last
             ));
      else info("model: no settle time inside the receive");
    end
    return model.result;
  endfunction

  // Compare the header outcome, then the dump the documents expect for it
  task automatic compare_dump(mnr_model_pkg::mnr_model_rx_result expected, string what, int bursts);
    logic [AXI_DATA_WIDTH-1:0] words[$];
    logic [31:0] status;
    int mismatches = 0;

    env.read(REG_RX_STATUS, status);
    if (status[1] != expected.header_ok)
      error($sformatf("%s: RX_STATUS 0x%02h, model HEADER_OK %0d", what, status, expected.header_ok
            ));

    // A header error ends the receive before the dump
    if (!expected.header_ok) begin
      info($sformatf("%s: model header bad, so no dump is written", what));
      if (env.memory.write_bursts != bursts)
        error($sformatf(
              "%s: %0d write bursts after a bad header", what, env.memory.write_bursts - bursts));
      return;
    end

    expected.dump_words(words);
    foreach (words[index]) begin
      logic [63:0] seen = env.memory.read_word(dump_buffer + 64'(8 * index));
      if (seen != words[index]) begin
        if (mismatches < 5)
          error($sformatf(
                "%s: dump word %0d is 0x%016h, model 0x%016h", what, index, seen, words[index]));
        mismatches++;
      end
    end
    if (mismatches != 0) error($sformatf("%s: %0d dump words differ", what, mismatches));
  endtask

  // Abort a receive that overran its time, so the next case starts idle
  task automatic recover(string what);
    logic [31:0] status;
    longint unsigned effect;
    bit idle;
    longint unsigned idle_cycle;
    env.read(REG_STATUS, status);
    if (!status[4]) return;
    info($sformatf("%s: aborting, STATUS 0x%02h", what, status));
    env.command(1 << CMD_ABORT, effect);
    env.wait_idle(200, idle, idle_cycle);
    env.write(REG_IRQ_STATUS, 32'h3F);
    env.adc.mode = ADC_SILENT;
  endtask

  // Payload bytes of the looped-back frames, 0 unless +payload=N is given
  function int payload_bytes();
    int bytes = 0;
    void'($value$plusargs("payload=%d", bytes));
    return bytes;
  endfunction

  // Compare the receive buffer with the sent payload
  task automatic check_payload_bytes(mnr_model_pkg::mnr_model_frame frame, string what);
    int wrong = 0;
    foreach (frame.payload[n]) begin
      logic [7:0] seen = env.memory.read_byte(rx_buffer + 64'(n));
      if (seen != frame.payload[n]) begin
        if (wrong < 5)
          error($sformatf(
                "%s: payload byte %0d is 0x%02h, sent 0x%02h", what, n, seen, frame.payload[n]));
        wrong++;
      end
    end
    if (wrong != 0)
      error($sformatf("%s: %0d of %0d payload bytes differ", what, wrong, frame.payload.size()));
    else if (frame.payload.size() != 0)
      info($sformatf("%s: %0d payload bytes match", what, frame.payload.size()));
  endtask

  task automatic wait_rx(longint timeout, output logic [31:0] irq);
    env.wait_irq(32'h1 << IRQ_RX_DONE | 32'h1 << IRQ_ERROR, timeout, irq);
  endtask

  // Clocks that hold a number of symbol periods, rounded up
  function longint symbol_clocks(mnr_model_pkg::mnr_model_frame frame, longint symbols = 1);
    return (symbols * longint'(frame.symbol_samples()) + NUM_LANES - 1) / NUM_LANES;
  endfunction
endclass

class mnr_test_rx_loopback extends mnr_test_rx_base;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Loopback gain in 1/64 that gives the preamble a mean I^2 + Q^2 of +adc_power=N per sample
  // ahead of the ADC range, or 96 without the plusarg
  function int loopback_gain(mnr_model_pkg::mnr_model_frame frame);
    int target = 0;
    longint symbol = longint'(frame.symbol_samples());
    real power = 0.0;
    int gain;
    if (!$value$plusargs("adc_power=%d", target)) return 96;
    for (
        longint index = longint'(launch_index) + symbol;
        index < longint'(launch_index) + 2 * symbol;
        index++
    ) begin
      real value = real'(env.dac.sample_at(index));
      power += value * value;
    end
    power = power / real'(symbol);
    gain  = int'($floor(64.0 * $sqrt(real'(target) / power) + 0.5));
    info($sformatf("ADC level: mean power %0d per sample from gain %0d/64", target, gain));
    return gain;
  endfunction

  virtual task run();
    int code_lengths[$] = '{31, 127, 31, 127};
    int preambles[$] = '{16, 16, 64, 64};
    int long_preamble = 0;
    longint error_units;

    void'($value$plusargs("long=%d", long_preamble));
    if (long_preamble != 0) begin
      code_lengths = '{31};
      preambles = '{long_preamble};
    end
    env.calibrate_time(error_units);
    foreach (code_lengths[index]) begin
      mnr_model_pkg::mnr_model_frame frame = make_frame(
          code_lengths[index], preambles[index], payload_bytes()
      );
      logic [TIME_WIDTH-1:0] tx_stamp;
      logic [31:0] start_counts[NUM_COUNTERS];
      int increments[NUM_COUNTERS];
      logic [31:0] irq;
      logic [31:0] low;
      logic [31:0] high;
      logic [31:0] status;
      logic [31:0] header;
      longint unsigned effect;
      longint delay;
      longint difference;

      // Transmit, then play it back
      info($sformatf(
           "case %0d: L %0d, N %0d, LENGTH %0d",
           index,
           code_lengths[index],
           preambles[index],
           frame.payload_len()
           ));
      send(frame, tx_stamp);
      delay = env.board.tx_model.frame_samples(frame) + 9000 + $urandom_range(0, 191);
      env.adc.set_loopback(delay, loopback_gain(frame));
      env.adc.set_offset(0.0, 8179, 0);
      rx_config(1024, 4112, 0);
      env.read_counters(start_counts);

      // Fill the buffer with the inverted payload, so that only a written byte can match
      foreach (frame.payload[n]) env.memory.write_byte(rx_buffer + 64'(n), ~frame.payload[n]);
      env.command(1 << CMD_RX_START, effect);
      info($sformatf("receive started, delay %0d samples", delay));
      wait_rx(delay / 3 + env.board.tx_model.frame_samples(frame) / 3 + 30000, irq);
      if (!irq[IRQ_RX_DONE]) begin
        error($sformatf("case %0d: RX_DONE not raised (IRQ_STATUS 0x%02h)", index, irq));
        recover($sformatf("case %0d", index));
        continue;
      end

      // Compare the timestamps
      env.read(REG_RX_STATUS, status);
      env.read(REG_RX_TS_LO, low);
      env.read(REG_RX_TS_HI, high);
      env.read(REG_RX_HEADER, header);
      difference = longint'(mnr_pkg::time_diff({high[7:0], low}, tx_stamp));
      info($sformatf("receive minus transmit %0d units, delay %0d units", difference, 64 * delay));
      if (difference < 64 * delay - 1 || difference > 64 * delay + 1)
        error($sformatf(
              "case %0d: receive minus transmit %0d units, expected %0d +/- 1",
              index,
              difference,
              64 * delay
              ));
      if (status[1:0] != 2'b11)
        error($sformatf("case %0d: RX_STATUS 0x%02h without VALID and HEADER_OK", index, status));
      if (header[15:0] != {2'b00, frame.cfg.tx_header[13:0]})
        error($sformatf(
              "case %0d: RX_HEADER 0x%04h, sent 0x%04h", index, header[15:0], frame.cfg.tx_header));

      // The sent payload must arrive in the receive buffer
      if (!status[2])
        error($sformatf("case %0d: RX_STATUS 0x%02h without PAYLOAD_OK", index, status));
      check_payload_bytes(frame, $sformatf("case %0d", index));
      increments = '{default: 0};
      env.expect_counters(start_counts, increments, $sformatf("case %0d", index));
      clear_irq();
      env.adc.mode = ADC_SILENT;
    end
  endtask
endclass

class mnr_test_rx_dump extends mnr_test_rx_base;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    int rounds = 3;
    int ppm = 0;
    int acq_shift = -1;
    int all_rounds = 0;
    int compared = 0;
    longint error_units;

    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("ppm=%d", ppm));
    void'($value$plusargs("acq_shift=%d", acq_shift));
    void'($value$plusargs("all_rounds=%d", all_rounds));
    env.calibrate_time(error_units);
    for (int round = 0; round < rounds; round++) begin
      // Use long symbols for several slips
      mnr_model_pkg::mnr_model_frame frame = (ppm == 0) ? make_frame(
          31, 48, payload_bytes()
      ) : make_frame(
          127, 64, payload_bytes()
      );
      mnr_model_pkg::mnr_model_rx_result expected;
      logic [TIME_WIDTH-1:0] tx_stamp;
      logic [31:0] irq;
      logic [31:0] frames;
      longint unsigned effect;
      longint unsigned rx_cycle;
      longint delay;
      longint clocks;
      int bursts;
      logic [31:0] start_counts[NUM_COUNTERS];
      longint unsigned handshakes[$];
      string moved;

      // Play back with an offset from a random phase
      send(frame, tx_stamp);
      delay = env.board.tx_model.frame_samples(frame) + 9000 + $urandom_range(0, 2000);
      env.adc.set_loopback(delay, 96);
      env.adc.set_offset(real'(ppm), 8179, longint'(launch_index) + delay - $urandom_range(0, 3000
                         ));
      rx_config(1024, 4112, 1);
      if (acq_shift >= 0) begin
        frame.cfg.acq_shift = 3'(acq_shift);
        env.write(REG_ACQ_CONFIG, {21'd0, frame.cfg.acq_shift, 2'd0, frame.cfg.acq_block});
      end
      rx_cycle = env.sys.cycle + 400;
      clocks = (longint'(launch_index) + delay) / 3 - longint'(rx_cycle) +
          env.board.tx_model.frame_samples(frame) / 3;
      info($sformatf(
           "round %0d: %0d ppm, delay %0d samples, predicting %0d clocks", round, ppm, delay, clocks
           ));
      frame.cfg.rx_delayed  = 1'b1;
      frame.cfg.dump_enable = 1'b1;
      env.read_counters(start_counts);
      bursts = env.memory.write_bursts;
      start_rx_at(rx_cycle, effect);
      wait_rx(clocks + 40000, irq);
      wait_done(irq, clocks + 40000, irq);
      if (!irq[IRQ_RX_DONE]) begin
        error($sformatf("round %0d: RX_DONE not raised (IRQ_STATUS 0x%02h)", round, irq));
        recover($sformatf("round %0d", round));
        continue;
      end

      // Predict from the stream that was driven, with the settle time of the RF handshakes seen
      rf_handshakes(handshakes);
      expected = predict(frame, rx_cycle, clocks, handshakes);
      info($sformatf(
           "model: detect in frame %0d, %0d frames accumulated, %0d skips, %0d repeats",
           expected.detect_frame,
           expected.frames,
           expected.skips,
           expected.repeats
           ));
      info($sformatf(
           "model: armed in frame %0d, %0d losses of lock, %0d delimiter timeouts, header %s",
           expected.armed_frame,
           expected.lock_losses,
           expected.delim_timeouts,
           expected.header_ok ? "good" : "bad"
           ));
      info($sformatf(
           "model receive minus transmit %0d units, delay %0d units",
           longint'(mnr_pkg::time_diff(
               expected.timestamp, tx_stamp
           )),
           64 * delay
           ));

      // Compare the dump word for word
      moved_counters(start_counts, moved);
      info($sformatf(
           "IRQ_STATUS 0x%02h, %0d write bursts on the bus, counted:%s",
           irq,
           env.memory.write_bursts,
           moved
           ));
      compare_dump(expected, $sformatf("round %0d", round), bursts);
      env.expect_reg(REG_RX_FRAMES, 32'(expected.frames), "RX_FRAMES");
      env.expect_reg(REG_RX_CARRIER_RATE, 32'(expected.carrier_rate), "RX_CARRIER_RATE");
      if (expected.header_ok) compared++;

      // A noiseless loopback must deliver every round's header, payload and dump
      if (all_rounds != 0) begin
        logic [31:0] status;
        env.read(REG_RX_STATUS, status);
        if (!expected.header_ok)
          error($sformatf("round %0d: the model's header is bad, so no dump is compared", round));
        if (status[2:0] != 3'b111)
          error($sformatf(
                "round %0d: RX_STATUS 0x%02h without VALID, HEADER_OK and PAYLOAD_OK", round, status
                ));
      end
      clear_irq();
      env.adc.mode = ADC_SILENT;
    end
    info($sformatf("%0d of %0d rounds compared their dump with the model", compared, rounds));
  endtask
endclass

class mnr_test_rx_file extends mnr_test_rx_base;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    mnr_model_pkg::mnr_model_adc_file reader = new();
    mnr_model_pkg::mnr_model_frame frame = new();
    mnr_model_pkg::mnr_model_rx_result expected;
    longint unsigned handshakes[$];
    logic [31:0] code_words[8];
    logic [31:0] irq;
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned rx_cycle;
    longint unsigned effect;
    longint error_units;
    logic [31:0] start_counts[NUM_COUNTERS];
    string moved;
    string path;
    real truth;
    int ratio;
    int bursts;

    // Load the channel-model stimulus
    if (!$value$plusargs("stimulus=%s", path)) mnr_tb_log::fail("no +stimulus=FILE given");
    if (!reader.load(path)) mnr_tb_log::fail($sformatf("stimulus %s: %s", path, reader.error));
    reader.code(frame.code);
    frame.cfg.code_len = CODE_LEN_WIDTH'(frame.code.size());
    frame.cfg.pre_symbols = SYMBOL_COUNT_WIDTH'(reader.number("pre_symbols"));
    ratio = int'(998.4e6 / reader.real_value("carrier_hz", 0) * 65536.0 + 0.5);
    frame.cfg.clock_ratio = 16'(ratio);
    frame.cfg.rx_delayed = 1'b1;
    frame.cfg.dump_enable = 1'b1;
    info($sformatf(
         "%0d clocks, L %0d, N %0d, %s ppm, CLOCK_RATIO %0d",
         reader.clocks.size(),
         frame.code.size(),
         frame.cfg.pre_symbols,
         reader.text(
             "ppm"
         ),
         ratio
         ));

    // Program the receiver and play the file from its enable
    env.calibrate_time(error_units);
    code_words = '{default: '0};
    foreach (frame.code[k])
      code_words[k/16][2*(k%16)+:2] = (frame.code[k] > 0) ? 2'd1 : (frame.code[k] < 0) ? 2'd3 : 2'd0;
    for (int word = 0; word < 8; word++) env.write(REG_CODE0 + 12'(4 * word), code_words[word]);
    env.write(REG_CODE_LEN, 32'(frame.cfg.code_len));
    env.write(REG_PRE_SYMBOLS, 32'(frame.cfg.pre_symbols));
    env.write(REG_CLOCK_RATIO, 32'(ratio));
    rx_config(1024, 4112, 1);
    rx_cycle = env.sys.cycle + 400;
    void'(env.adc.load_file(path, rx_cycle));
    env.read_counters(start_counts);
    bursts = env.memory.write_bursts;
    start_rx_at(rx_cycle, effect);
    wait_rx(longint'(reader.clocks.size()) + receive_end_clocks(frame) + 40000, irq);
    wait_done(irq, longint'(reader.clocks.size()) + receive_end_clocks(frame) + 40000, irq);
    if (!irq[IRQ_RX_DONE]) begin
      error($sformatf("RX_DONE not raised (IRQ_STATUS 0x%02h)", irq));
      recover("stimulus");
      return;
    end

    // Predict from the file, with the settle time of the RF handshakes seen
    rf_handshakes(handshakes);
    expected = predict(frame, rx_cycle, longint'(reader.clocks.size()), handshakes);
    info($sformatf(
         "model: detect in frame %0d, %0d frames, %0d skips, %0d repeats, RMARKER 0x%010h",
         expected.detect_frame,
         expected.frames,
         expected.skips,
         expected.repeats,
         expected.rmarker
         ));
    moved_counters(start_counts, moved);
    info($sformatf(
         "IRQ_STATUS 0x%02h, %0d write bursts on the bus, counted:%s, model header %s",
         irq,
         env.memory.write_bursts,
         moved,
         string'(expected.header_ok ? "good" : "bad")
         ));

    // Compare the dump and print the timestamp
    compare_dump(expected, "stimulus", bursts);
    env.expect_reg(REG_RX_FRAMES, 32'(expected.frames), "RX_FRAMES");
    env.read(REG_RX_TS_LO, low);
    env.read(REG_RX_TS_HI, high);
    truth = real'(env.time_at(rx_cycle)) + reader.real_value("rmarker_a", 0);
    info($sformatf(
         "RX_TS 0x%02h%08h, model 0x%010h, channel truth %0.1f",
         high[7:0],
         low,
         expected.timestamp,
         truth
         ));
    info($sformatf(
         "design minus truth %0.1f units, model minus truth %0.1f units",
         real'({high[7:0], low}) - truth,
         real'(expected.timestamp) - truth
         ));
    clear_irq();
    env.adc.mode = ADC_SILENT;
  endtask
endclass

class mnr_test_rx_delim_limit extends mnr_test_rx_base;
  localparam int CODE_LENGTH = 31;
  localparam int PREAMBLE_SYMBOLS = 64;
  localparam int LEAD_SYMBOLS = 10;
  localparam int SEARCH_BELOW = 4;
  localparam int SEARCH_ABOVE = 12;
  localparam int TAIL_SYMBOLS = 40;

  // The search runs before the receive, so it assumes the enable handshake where the receive
  // control guide puts it (settle on receive clocks 6 to 69). The RF port's random delay moves it
  // by a few clocks, which stays inside dead frame 0, and the check after the receive uses the
  // handshakes actually seen.
  localparam int ENABLE_HANDSHAKE_CLOCK = 5;

  logic [31:0] start_counts[NUM_COUNTERS];

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    longint error_units;
    env.calibrate_time(error_units);

    // Receive at the last allowed limit, then miss one symbol below it
    attempt(0);
    attempt(1);
  endtask

  // Loop a fresh frame back and check one limit against the model
  task automatic attempt(int below);
    mnr_model_pkg::mnr_model_frame frame = make_frame(CODE_LENGTH, PREAMBLE_SYMBOLS, 0);
    mnr_model_pkg::mnr_model_rx_result expected;
    logic [TIME_WIDTH-1:0] tx_stamp;
    longint unsigned handshakes[$];
    longint unsigned rx_cycle;
    longint delay;
    longint arrival;
    longint clocks;
    int window;
    int limit;

    // Send the frame and place the receive a few symbols before its loopback
    send(frame, tx_stamp);
    delay = env.board.tx_model.frame_samples(frame) + 9000;
    env.adc.set_loopback(delay, 96);
    env.adc.set_offset(0.0, 8179, 0);
    arrival = (longint'(launch_index) + delay) / longint'(NUM_LANES);
    rx_cycle = arrival - symbol_clocks(frame, longint'(LEAD_SYMBOLS));
    window = int'((arrival - longint'(rx_cycle) + env.board.tx_model.frame_samples(frame) /
                   longint'(NUM_LANES)) / symbol_clocks(frame)) + 8;
    clocks = symbol_clocks(frame, longint'(window + TAIL_SYMBOLS));
    frame.cfg.rx_delayed = 1'b1;
    frame.cfg.rx_window = 16'(window);

    // Find the smallest limit at which the model receives the delimiter
    limit = find_limit(frame, rx_cycle, clocks);
    if (limit <= 0) return;
    limit -= below;
    info($sformatf(
         "RX_DELIM_LIMIT %0d, the delimiter should be %s",
         limit,
         string'(below == 0 ? "received" : "missed")
         ));

    // Receive, then predict with the handshakes seen
    run_receive(frame, rx_cycle, clocks, window, limit);
    frame.cfg.rx_delim_limit = SYMBOL_COUNT_WIDTH'(limit);
    rf_handshakes(handshakes);
    expected = predict(frame, rx_cycle, clocks, handshakes);
    report_model($sformatf("limit %0d", limit), expected);
    if (received_first(expected) != (below == 0))
      error($sformatf(
            "limit %0d: with the settle seen the model %s the delimiter",
            limit,
            string'(received_first(
                expected
            ) ? "receives" : "misses")
            ));
    check_outcome(limit, expected);
    env.adc.mode = ADC_SILENT;
  endtask

  // Search the model around the frame distance between detection and delimiter
  function int find_limit(mnr_model_pkg::mnr_model_frame frame, longint unsigned rx_cycle,
                          longint clocks);
    mnr_model_pkg::mnr_model_rx_result expected;
    longint unsigned handshakes[$] = '{rx_cycle + longint'(ENABLE_HANDSHAKE_CLOCK)};
    int estimate;
    int first;

    info($sformatf("search with the enable handshake in receive clock %0d", ENABLE_HANDSHAKE_CLOCK
         ));
    frame.cfg.rx_delim_limit = SYMBOL_COUNT_WIDTH'(4112);
    expected = predict(frame, rx_cycle, clocks, handshakes, 0, 0);
    report_model("at limit 4112", expected);
    if (!received_first(expected)) begin
      error("the model does not receive the delimiter from its first detection");
      return -1;
    end

    // Step up from a few symbols below the distance
    estimate = expected.last_delim_frame - expected.detect_frame;
    first = (estimate > SEARCH_BELOW) ? estimate - SEARCH_BELOW : 1;
    for (int candidate = first; candidate <= estimate + SEARCH_ABOVE; candidate++) begin
      frame.cfg.rx_delim_limit = SYMBOL_COUNT_WIDTH'(candidate);
      expected = predict(frame, rx_cycle, clocks, handshakes, 0, 0);
      if (received_first(expected)) begin
        info($sformatf("model: smallest receiving limit %0d", candidate));
        return candidate;
      end
    end
    error($sformatf("the model receives at no limit from %0d to %0d", first, estimate + SEARCH_ABOVE
          ));
    return -1;
  endfunction

  // A timeout can be followed by a reacquisition that confirms a later false candidate, so
  // only a delimiter from the first detection counts as received
  function bit received_first(mnr_model_pkg::mnr_model_rx_result expected);
    return expected.confirmed && expected.detections == 1 && expected.delim_timeouts == 0;
  endfunction

  function void report_model(string what, mnr_model_pkg::mnr_model_rx_result expected);
    string outcome = string'(expected.confirmed ? "received" : "missed");
    if (expected.confirmed)
      outcome = {
        outcome, string'(expected.header_ok ? " with a good header" : " with a bad header")
      };
    if (expected.receive_timeout) outcome = {outcome, ", receive timeout"};
    info($sformatf(
         "model %s: %0d detections, detect frame %0d, last delimiter %0d, %0d delimiter timeouts, %s",
         what,
         expected.detections,
         expected.detect_frame,
         expected.last_delim_frame,
         expected.delim_timeouts,
         outcome
         ));
  endfunction

  task automatic run_receive(mnr_model_pkg::mnr_model_frame frame, longint unsigned rx_cycle,
                             longint clocks, int window, int limit);
    longint unsigned effect;
    bit idle;
    longint unsigned idle_cycle;

    rx_config(window, limit, 0);
    env.read_counters(start_counts);
    start_rx_at(rx_cycle, effect);
    env.wait_idle(longint'(rx_cycle) + clocks + 40000 - longint'(env.sys.cycle), idle, idle_cycle);
    if (!idle) begin
      error($sformatf("limit %0d: receive never ended", limit));
      recover($sformatf("limit %0d", limit));
    end
  endtask

  // Compare the status and counters with the model's outcome
  task automatic check_outcome(int limit, mnr_model_pkg::mnr_model_rx_result expected);
    logic [31:0] status;
    int increments[NUM_COUNTERS];

    env.read(REG_RX_STATUS, status);
    if (status[0] != expected.confirmed || status[1] != expected.header_ok)
      error($sformatf(
            "limit %0d: RX_STATUS 0x%02h, model VALID %0d HEADER_OK %0d",
            limit,
            status,
            expected.confirmed,
            expected.header_ok
            ));
    increments = '{default: 0};
    increments[CNT_DELIM_TIMEOUT] = expected.delim_timeouts;
    increments[CNT_RX_TIMEOUT] = int'(expected.receive_timeout);
    increments[CNT_HEADER_ERROR] = expected.header_errors;
    increments[CNT_AGC_RESTART] = expected.agc_restarts;
    env.expect_counters(start_counts, increments, $sformatf("limit %0d", limit));
    clear_irq();
  endtask
endclass

class mnr_test_rx_header_error extends mnr_test_rx_base;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Loop a frame back, with one header bit inverted or none, and check the counters. A window of
  // HEADER_AFTER_WINDOW closes between the detection and the header.
  localparam int HEADER_AFTER_WINDOW = 64;

  task automatic loop_frame(int bit_index, int window = 1024);
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 32, payload_bytes());
    logic [TIME_WIDTH-1:0] tx_stamp;
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    logic [31:0] status;
    longint unsigned effect;
    longint delay;
    longint first;
    bit idle;
    longint unsigned idle_cycle;
    bit returns = bit_index >= 0 && window > HEADER_AFTER_WINDOW;
    string what = (bit_index < 0) ? "clean frame" : $sformatf(
        "header bit %0d inverted, window %0d", bit_index, window
    );

    send(frame, tx_stamp);
    delay = env.board.tx_model.frame_samples(frame) + 9000;
    env.adc.set_loopback(delay, 96);
    env.adc.set_offset(0.0, 8179, 0);
    env.adc.flip_first.delete();
    env.adc.flip_last.delete();
    if (bit_index >= 0) begin
      first = longint'(launch_index) + env.board.tx_model.header_start(frame) +
          longint'(bit_index) * HEADER_PERIODS_PER_BIT * DATA_PERIOD_SAMPLES;
      env.adc.add_flip(first, first + HEADER_PERIODS_PER_BIT * DATA_PERIOD_SAMPLES - 1);
    end
    info(what);

    rx_config(window, 4112, 0);
    env.read_counters(start_counts);
    env.command(1 << CMD_RX_START, effect);
    env.wait_idle(delay / 3 + env.board.tx_model.frame_samples(frame) / 3 + 30000 +
                  symbol_clocks(frame, window + 4 * (8 + 2)), idle, idle_cycle);
    if (!idle) begin
      error($sformatf("%s: receive never ended", what));
      recover(what);
    end
    env.read(REG_RX_STATUS, status);
    increments = '{default: 0};
    if (bit_index < 0) begin
      if (status[1:0] != 2'b11) error($sformatf("%s: RX_STATUS 0x%02h", what, status));
    end else if (returns) begin
      if (status[7:0] != 0)
        error($sformatf("%s: RX_STATUS 0x%02h after the return, expected 0", what, status));
      increments[CNT_HEADER_ERROR] = 1;
      increments[CNT_RX_TIMEOUT] = 1;
    end else begin
      if (status[1:0] != 2'b01)
        error($sformatf("%s: RX_STATUS 0x%02h, expected VALID without HEADER_OK", what, status));
      increments[CNT_HEADER_ERROR] = 1;
    end
    env.expect_counters(start_counts, increments, what);
    clear_irq();
    env.adc.flip_first.delete();
    env.adc.flip_last.delete();
    env.adc.mode = ADC_SILENT;
  endtask

  virtual task run();
    longint error_units;
    env.calibrate_time(error_units);

    // Receive the frame cleanly first, so the errors below are the inverted bit's. The header
    // error ends the receive after the window and returns it to acquisition inside.
    loop_frame(-1);
    loop_frame($urandom_range(0, 31), HEADER_AFTER_WINDOW);
    loop_frame($urandom_range(0, 31));
  endtask
endclass

class mnr_test_rx_timeout extends mnr_test_rx_base;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    longint unsigned effect;
    longint unsigned rx_cycle;
    longint error_units;
    longint window_end;
    longint deadline;
    bit idle;
    longint unsigned idle_cycle;
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, 0);

    // Listen to silence
    env.calibrate_time(error_units);
    env.load_frame(frame, 64'h1000);
    env.adc.mode = ADC_SILENT;
    rx_config(40, 4112, 0);
    env.read_counters(start_counts);
    rx_cycle = env.sys.cycle + 400;
    start_rx_at(rx_cycle, effect);
    window_end = longint'(rx_cycle) + symbol_clocks(frame, 40);
    deadline   = longint'(rx_cycle) + symbol_clocks(frame, 40 + 4 * (8 + 2)) + 200;
    env.wait_idle(deadline - longint'(env.sys.cycle), idle, idle_cycle);
    if (!idle) begin
      logic [31:0] status;
      env.read(REG_STATUS, status);
      error($sformatf("still busy at the hard deadline, clock %0d, STATUS 0x%02h", deadline, status
            ));
      env.wait_idle(deadline - longint'(rx_cycle), idle, idle_cycle);
      if (idle) info($sformatf("receive ended in clock %0d", idle_cycle));
    end else if (longint'(idle_cycle) < window_end)
      error($sformatf(
            "receive ended in clock %0d, before the window closed in %0d", idle_cycle, window_end));
    else
      info($sformatf("receive ended %0d clocks after the window", longint'(idle_cycle) - window_end
           ));
    increments = '{default: 0};
    increments[CNT_RX_TIMEOUT] = 1;
    env.expect_counters(start_counts, increments, "empty window");
    clear_irq();
  endtask
endclass

class mnr_test_rx_deadline extends mnr_test_rx_base;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    int window = 48;
    int limit = 16;
    longint error_units;

    env.calibrate_time(error_units);
    for (int before_end = 1; before_end <= 9; before_end += 4) begin
      mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, 0);
      logic [31:0] start_counts[NUM_COUNTERS];
      logic [31:0] end_counts[NUM_COUNTERS];
      longint unsigned effect;
      longint unsigned rx_cycle;
      longint deadline;
      bit idle;
      longint unsigned idle_cycle;
      int timeouts;

      // Start a preamble just before the window closes
      env.load_frame(frame, 64'h1000);
      rx_config(window, limit, 0);
      rx_cycle = env.sys.cycle + 400;
      env.adc.set_preamble(
          frame.code,
          3 * longint'(rx_cycle) + longint'(window - before_end) * frame.symbol_samples(), 96);
      env.read_counters(start_counts);
      start_rx_at(rx_cycle, effect);
      deadline = longint'(rx_cycle) + symbol_clocks(frame, window + limit + 4 * (8 + 2)) + 200;
      info($sformatf(
           "preamble from %0d symbols before the window end, bound clock %0d", before_end, deadline
           ));
      env.wait_idle(deadline - longint'(env.sys.cycle), idle, idle_cycle);
      if (!idle) error($sformatf("still busy at clock %0d, past the bound", env.sys.cycle));
      env.read_counters(end_counts);
      timeouts = int'(end_counts[CNT_RX_TIMEOUT] - start_counts[CNT_RX_TIMEOUT]) +
          int'(end_counts[CNT_DELIM_TIMEOUT] - start_counts[CNT_DELIM_TIMEOUT]);
      if (timeouts < 1 || timeouts > 2)
        error($sformatf("%0d receive and delimiter timeouts counted", timeouts));
      for (int counter = 0; counter < NUM_COUNTERS; counter++)
      if (counter != CNT_DELIM_TIMEOUT && counter != CNT_RX_TIMEOUT &&
            end_counts[counter] != start_counts[counter])
        error($sformatf("%s counted", mnr_tb_regmap::counter_name(counter)));
      env.adc.mode = ADC_SILENT;
      clear_irq();
    end
  endtask
endclass

class mnr_test_seq_abort_rx extends mnr_test_rx_base;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, 0);
    longint unsigned effect;
    longint error_units;

    env.calibrate_time(error_units);
    env.load_frame(frame, 64'h1000);

    // Abort before a delayed receive
    info("abort while waiting for the receive start");
    rx_config(1024, 4112, 0);
    start_rx_at(env.sys.cycle + 100000, effect);
    env.wait_clocks(200);
    abort_and_check("wait for receive start");

    // Abort while searching
    info("abort while searching");
    env.adc.mode = ADC_SILENT;
    rx_config(1024, 4112, 0);
    env.command(1 << CMD_RX_START, effect);
    env.wait_clocks(3000);
    abort_and_check("wait for preamble");

    // Abort while waiting for a delimiter
    info("abort while waiting for the delimiter");
    env.adc.set_preamble(frame.code, 3 * longint'(env.sys.cycle), 96);
    rx_config(1024, 4112, 0);
    env.command(1 << CMD_RX_START, effect);
    env.wait_clocks(symbol_clocks(frame, 40));
    abort_and_check("wait for delimiter");
    env.adc.mode = ADC_SILENT;

    // Abort in each later receive state of a looped-back frame
    abort_in_state(SEQ_RX_HEADER, 0);
    abort_in_state(SEQ_RX_PAYLOAD, 8);
    abort_in_state(SEQ_RX_FIRST_PATH, 0);
    abort_in_state(SEQ_DUMP, 0);
  endtask

  task automatic abort_in_state(mnr_seq_state_t state, int payload_len);
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, payload_len);
    logic [31:0] start_counts[NUM_COUNTERS];
    logic [TIME_WIDTH-1:0] tx_stamp;
    logic [31:0] status;
    longint unsigned effect;
    longint unsigned limit;
    longint delay;

    // Loop a frame back and poll for the state
    send(frame, tx_stamp);
    delay = env.board.tx_model.frame_samples(frame) + 9000;
    env.adc.set_loopback(delay, 96);
    env.adc.set_offset(0.0, 8179, 0);
    rx_config(1024, 4112, 1);
    env.read_counters(start_counts);
    env.command(1 << CMD_RX_START, effect);
    limit = env.sys.cycle + longint'(delay / 3) + env.board.tx_model.frame_samples(frame) / 3 +
        20000;
    status = '0;
    while (env.sys.cycle < limit) begin
      env.read(REG_STATUS, status, 1);
      if (status[3:0] == state || !status[4]) break;
    end
    if (status[3:0] != state) begin
      logic [31:0] end_counts[NUM_COUNTERS];
      string moved = "";
      env.read_counters(end_counts);
      for (int counter = 0; counter < NUM_COUNTERS; counter++)
      if (end_counts[counter] != start_counts[counter])
        moved = {moved, " ", mnr_tb_regmap::counter_name(counter)};
      error($sformatf("state %s never seen (STATUS 0x%02h, counted:%s)", state.name(), status, moved
            ));
      recover(state.name());
      return;
    end
    info($sformatf("abort in %s", state.name()));
    abort_and_check(state.name());
    env.adc.mode = ADC_SILENT;
  endtask
endclass
