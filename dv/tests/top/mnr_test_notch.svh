// Notch tests

class mnr_test_notch_file extends mnr_test_rx_base;
  localparam int NOTCHES = NUM_ANTENNAS * NOTCHES_PER_ANTENNA;
  localparam int POLL_CLOCKS = 500;
  localparam int STABLE_RECORDS = 300;
  localparam int BLOCK_CLOCKS = 67;
  localparam int FIRST_DECISION_CLOCKS = 4 * BLOCK_CLOCKS + 160;
  localparam int TUNE_CLOCKS = 72;
  localparam int NOTCH_STAGES = 7;
  localparam int FIND_BOUND_CLOCKS =
      FIRST_DECISION_CLOCKS + BLOCK_CLOCKS + NOTCH_STAGES + 1 + TUNE_CLOCKS;
  localparam int ALLOW_CLOCKS = 256;
  localparam int WINDOW_CLOCKS = 256;
  localparam int TIMESTAMP_TOLERANCE = 32;
  localparam int MU_SHIFT = 6;
  localparam int FREQ_SHIFT = 8;
  localparam int FIND_LEVEL = 80;
  localparam int LOSE_LEVEL = 32;
  localparam int FREQUENCY_UNITS = 65536;
  localparam int FOUND_BIT = 31;
  localparam int RF_SETTLE_CLOCKS = 64;
  localparam logic [31:0] OP_DC = 32'h10;
  localparam logic [31:0] OP_DC_CFAR = 32'h30;
  localparam int CFAR_ALPHA = 128;
  localparam int COND_STAGES = 5;
  localparam int UNVERIFIED_BIT = 5;
  localparam int DC_ENABLE_BIT = 4;
  localparam int CFAR_ENABLE_BIT = 5;
  localparam real UNIT_CM = 0.4692;

  mnr_model_pkg::mnr_model_adc_file reader;
  int notch_enable = 3;
  int window = 1024;
  int delim_limit = 4112;
  int cfar = 1;
  string case_name = "cw";
  logic [31:0] op_ctrl;
  int alpha = CFAR_ALPHA;
  int poll_clocks = POLL_CLOCKS;
  int rf_delay = -1;
  int notch_reset = 0;
  real timestamp_limit = TIMESTAMP_TOLERANCE;

  // Notch settings of the run, which the model takes too
  int mu_shift = MU_SHIFT;
  int freq_shift = FREQ_SHIFT;
  int find_level = FIND_LEVEL;
  int lose_level = LOSE_LEVEL;

  // Register polls during the receive
  longint unsigned poll_cycles[$];
  bit poll_busy[$];
  logic [31:0] poll_values[$][NOTCHES];

  // Notched stream for the receive model
  mnr_model_pkg::mnr_model_adc_clock_t notched[$];
  bit notched_valid[$];

  // Finds under the freeze and restart requests of the model, in receive clocks at the notch
  longint settle_first[$];
  longint settle_last[$];
  int settle_notch[$];
  longint request_clocks[$];
  int request_notch[$];

  // Model status per record
  bit model_found[NOTCHES][$];
  bit model_steered[NOTCHES][$];
  int model_frequency[NOTCHES][$];

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // The tolerance is the 3 dB half-width of the notch, 2^-mu radians per sample
  function int frequency_tolerance();
    return int'($floor(real'(FREQUENCY_UNITS >> mu_shift) / (2.0 * 3.14159265358979) + 0.5));
  endfunction

  function int signed_units(int value);
    return (value >= FREQUENCY_UNITS / 2) ? value - FREQUENCY_UNITS : value;
  endfunction

  function int frequency_error(int seen, int expected);
    int difference = signed_units((seen - expected) & (FREQUENCY_UNITS - 1));
    return (difference < 0) ? -difference : difference;
  endfunction

  virtual task run();
    mnr_model_pkg::mnr_model_frame frame = new();
    mnr_model_pkg::mnr_model_rx_result expected;
    longint unsigned handshakes[$];
    logic [31:0] code_words[8];
    logic [31:0] start_counts[NUM_COUNTERS];
    longint unsigned rx_cycle;
    longint unsigned effect;
    longint unsigned limit;
    longint error_units;
    string path;
    bit done;
    int limit_cm;

    reader = new();
    if (!$value$plusargs("stimulus=%s", path)) mnr_tb_log::fail("no +stimulus=FILE given");
    if (!reader.load(path)) mnr_tb_log::fail($sformatf("stimulus %s: %s", path, reader.error));
    void'($value$plusargs("case=%s", case_name));
    void'($value$plusargs("notch_enable=%d", notch_enable));
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("delim_limit=%d", delim_limit));
    void'($value$plusargs("cfar=%d", cfar));
    op_ctrl = (cfar != 0) ? OP_DC_CFAR : OP_DC;
    void'($value$plusargs("op_ctrl=%h", op_ctrl));
    void'($value$plusargs("alpha=%d", alpha));
    void'($value$plusargs("poll=%d", poll_clocks));
    void'($value$plusargs("rf_delay=%d", rf_delay));
    void'($value$plusargs("notch_reset=%d", notch_reset));
    if ($value$plusargs("ts_limit_cm=%d", limit_cm)) timestamp_limit = real'(limit_cm) / UNIT_CM;
    reader.code(frame.code);
    frame.cfg.code_len = CODE_LEN_WIDTH'(frame.code.size());
    frame.cfg.pre_symbols = SYMBOL_COUNT_WIDTH'(reader.number("pre_symbols"));
    frame.cfg.rx_delayed = 1'b1;
    frame.cfg.rx_window = 16'(window);
    frame.cfg.rx_delim_limit = SYMBOL_COUNT_WIDTH'(delim_limit);
    frame.cfg.rf_settle = 16'(RF_SETTLE_CLOCKS);
    frame.cfg.cfar_enable = op_ctrl[CFAR_ENABLE_BIT];
    frame.cfg.acq_alpha = 16'(alpha);
    frame.cfg.track_enable = track_loops();

    // Leave the notch registers at reset when asked, and give the model what they hold
    if (notch_reset != 0) begin
      logic [31:0] notch_config;
      logic [31:0] notch_levels;
      env.read(REG_NOTCH_CONFIG, notch_config);
      env.read(REG_NOTCH_LEVEL, notch_levels);
      notch_enable = int'(notch_config[1:0]);
      mu_shift = int'(notch_config[11:8]);
      freq_shift = int'(notch_config[15:12]);
      find_level = int'(notch_levels[7:0]);
      lose_level = int'(notch_levels[23:16]);
    end
    info($sformatf(
         "%s: case %s, %0d clocks, %0d tones at%s units, NOTCH_ENABLE %0d, tolerance %0d units",
         path,
         case_name,
         reader.clocks.size(),
         reader.number(
             "tones"
         ),
         tone_text(),
         notch_enable,
         frequency_tolerance()
         ));
    info($sformatf(
         "OP_CTRL 0x%02h, ACQ_ALPHA %0d, RX_WINDOW %0d, NOTCH_FIND %0d, NOTCH_LOSE %0d, NOTCH_MU %0d",
         op_ctrl,
         alpha,
         window,
         find_level,
         lose_level,
         mu_shift
         ));

    // Accept every RF request in the clock after it when asked
    if (rf_delay >= 0) begin
      env.rf.min_delay = rf_delay;
      env.rf.max_delay = rf_delay;
    end

    // Program the code and the notches, then play the file from the receive enable
    env.calibrate_time(error_units);
    code_words = '{default: '0};
    foreach (frame.code[k])
      code_words[k/16][2*(k%16)+:2] = (frame.code[k] > 0) ? 2'd1 : (frame.code[k] < 0) ? 2'd3 : 2'd0;
    for (int word = 0; word < 8; word++) env.write(REG_CODE0 + 12'(4 * word), code_words[word]);
    env.write(REG_CODE_LEN, 32'(frame.cfg.code_len));
    env.write(REG_PRE_SYMBOLS, 32'(frame.cfg.pre_symbols));
    if (notch_reset == 0) begin
      env.write(REG_NOTCH_CONFIG, 32'(notch_enable) | 32'(mu_shift) << 8 | 32'(freq_shift) << 12);
      env.write(REG_NOTCH_LEVEL, 32'(find_level) | 32'(lose_level) << 16);
    end
    env.write(REG_RF_SETTLE, RF_SETTLE_CLOCKS);
    rx_config(window, delim_limit, 0);

    // Run the detector as the figures do, by default with CFAR at a peak 8 times the mean
    env.set_op_ctrl(op_ctrl);
    env.write(REG_ACQ_ALPHA, 32'(alpha));
    rx_cycle = env.sys.cycle + 400;
    void'(env.adc.load_file(path, rx_cycle));
    env.read_counters(start_counts);
    start_rx_at(rx_cycle, effect);

    // Poll the notch status until the receive ends
    limit = rx_cycle + longint'(reader.clocks.size()) +
        symbol_clocks(frame, window + delim_limit + 40) + 40000;
    done = 0;
    while (env.sys.cycle < limit && !done) begin
      logic [31:0] values [NOTCHES];
      logic [31:0] status;
      env.wait_clocks(poll_clocks);
      env.read(REG_STATUS, status, 1);
      poll_cycles.push_back(env.host.read_cycle);
      poll_busy.push_back(status[4]);
      for (int notch = 0; notch < NOTCHES; notch++)
      env.read(REG_NOTCH_STATUS0 + 12'(4 * notch), values[notch], 1);
      poll_values.push_back(values);
      done = !status[4];
    end
    if (!done) begin
      error("receive never ended");
      recover("notch");
    end
    info($sformatf("%0d status polls", poll_cycles.size()));

    // Predict the notches and the receive on the file
    rf_handshakes(handshakes);
    run_notch_model(rx_cycle, handshakes, -1);
    expected = predict_notched(frame);
    if (expected.detected) begin
      info($sformatf(
           "model: first detection loads the rates in receive clock %0d, so the notches freeze there",
           expected.load_clock
           ));
      run_notch_model(rx_cycle, handshakes, expected.load_clock);
    end
    case (case_name)
      "clean": check_clean(frame, rx_cycle, start_counts);
      "noise": check_noise(frame, rx_cycle, handshakes, start_counts);
      "bypass": check_bypass(frame, rx_cycle, handshakes, start_counts);
      "late_settle": check_late_settle(frame, rx_cycle, start_counts);
      default: check_tones(frame, rx_cycle, start_counts);
    endcase
    check_against_model(rx_cycle);
    clear_irq();
    env.adc.mode = ADC_SILENT;
  endtask

  function string tone_text();
    string text = "";
    for (int tone = 0; tone < reader.number("tones"); tone++)
    text = {text, $sformatf(" %0d", int'(reader.real_value("tone_units", tone)))};
    return text;
  endfunction

  // Run both notches of both antennas over the file from the first labelled clock
  function void run_notch_model(longint unsigned rx_cycle, longint unsigned handshakes[$],
                                longint freeze_record);
    mnr_cfg_t cfg;
    mnr_model_pkg::mnr_model_conditioner conditioners[NUM_ANTENNAS];
    mnr_model_pkg::mnr_model_notch_pair pairs[NUM_ANTENNAS];
    longint unsigned first_cycle = rx_cycle + longint'(FRONT_ENABLE_LAG_CLOCKS);
    longint unsigned last_cycle = rx_cycle + longint'(reader.clocks.size()) + NOTCH_STAGES;
    mnr_model_pkg::mnr_model_frame defaults = new();
    bit record_valid[$];
    bit requested[longint];

    cfg = defaults.cfg;
    cfg.dc_enable = op_ctrl[DC_ENABLE_BIT];
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      conditioners[antenna] = new(cfg);
      pairs[antenna] = new(mu_shift, freq_shift, find_level, lose_level, 2'(notch_enable));
    end
    for (int notch = 0; notch < NOTCHES; notch++) begin
      model_found[notch].delete();
      model_steered[notch].delete();
      model_frequency[notch].delete();
    end
    notched.delete();
    notched_valid.delete();
    settle_first.delete();
    settle_last.delete();
    settle_notch.delete();
    request_clocks.delete();
    request_notch.delete();

    // Run the notch latency past the file, so that notch 1 gives out the last records
    for (longint unsigned cycle = first_cycle; cycle < last_cycle; cycle++) begin
      longint record = longint'(cycle - first_cycle);
      longint ready = record - NOTCH_STAGES;
      bit in_file = cycle < rx_cycle + longint'(reader.clocks.size());
      bit freeze = freeze_record >= 0 && record >= freeze_record;
      bit valid = in_file;
      bit request = 1'b0;
      mnr_model_pkg::mnr_model_adc_clock_t entry;
      mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] raw = in_file ? env.adc.samples_at(cycle) : '0;
      foreach (handshakes[index])
      if (cycle > handshakes[index] && cycle <= handshakes[index] + longint'(RF_SETTLE_CLOCKS))
        valid = 1'b0;
      record_valid.push_back(valid);
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        mnr_iq8_t [NUM_LANES-1:0] conditioned = conditioners[antenna].run(raw[antenna]);
        mnr_model_pkg::mnr_model_notch_iq_t x[NUM_LANES];
        mnr_model_pkg::mnr_model_notch_iq_t y[NUM_LANES];
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          x[lane].i = longint'(conditioned[lane].i);
          x[lane].q = longint'(conditioned[lane].q);
        end
        pairs[antenna].run(x, valid, freeze, y);
        request |= pairs[antenna].restart_request();
        note_settling(2 * antenna, pairs[antenna].first, record);
        note_settling(2 * antenna + 1, pairs[antenna].second, record);
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          entry.sample[antenna][lane].i = 8'(y[lane].i);
          entry.sample[antenna][lane].q = 8'(y[lane].q);
        end
        if (in_file) begin
          model_found[2*antenna].push_back(pairs[antenna].first.found());
          model_steered[2*antenna].push_back(steered(pairs[antenna].first, freeze_record));
          model_steered[2*antenna+1].push_back(steered(pairs[antenna].second, freeze_record));
          model_frequency[2*antenna].push_back(pairs[antenna].first.frequency_units());
          model_found[2*antenna+1].push_back(pairs[antenna].second.found());
          model_frequency[2*antenna+1].push_back(pairs[antenna].second.frequency_units());
        end
      end

      // A restart request acts as a gain step in its clock. The receive model takes it as one
      // invalid clock, which kills the same correlator windows.
      if (request) begin
        requested[record] = 1;
        if (freeze_record >= 0)
          info($sformatf("model: notch restart request in receive clock %0d", record));
      end
      if (ready < 0) continue;
      entry.time_base = env.time_at(first_cycle + longint'(ready));
      notched.push_back(entry);
      notched_valid.push_back(record_valid[ready] && !requested.exists(ready));
    end
  endfunction

  // Note a new settling and every restart request. A settling is placed at the clocks in which
  // its records enter the notch, and a request at the clock in which it is made, which is where it
  // takes effect as a gain step.
  function void note_settling(int notch, mnr_model_pkg::mnr_model_notch model, longint clock);
    longint entry = longint'(COND_STAGES + NOTCH_STAGES * (notch % NOTCHES_PER_ANTENNA));
    if (model.settle_first >= 0 && model.record - 1 == model.settle_first) begin
      settle_first.push_back(longint'(model.settle_first) + entry);
      settle_last.push_back(longint'(model.settle_last) + entry);
      settle_notch.push_back(notch);
    end
    if (model.restart_request) begin
      request_clocks.push_back(clock + longint'(COND_STAGES));
      request_notch.push_back(notch);
    end
  endfunction

  // Receive the notched stream in the notch-free model with DC removal off, because the notch
  // model already removed it. The freeze clock is approximate, so the result is a reference for
  // the outcome and not for every bit.
  function mnr_model_pkg::mnr_model_rx_result predict_notched(mnr_model_pkg::mnr_model_frame frame);
    mnr_model_pkg::mnr_model_frame copy = new();
    mnr_model_pkg::mnr_model_rx model;
    bit requested[longint];
    copy.cfg = frame.cfg;
    copy.code = frame.code;
    copy.cfg.dc_enable = 1'b0;
    model = new(copy);
    model.detect_latency_clocks = detect_latency();
    foreach (request_clocks[index]) requested[request_clocks[index]] = 1;
    foreach (notched[index]) begin
      if (model.finished()) break;
      model.push_clock(notched[index], notched_valid[index], 1'b0, requested.exists(longint'(index)
                       ));
    end
    return model.result;
  endfunction

  // A notch that found its tone under the freeze steers through the freeze from its tuning, and
  // the approximate freeze clock cannot reproduce that, so its frequency is compared only once it
  // has settled
  function bit steered(mnr_model_pkg::mnr_model_notch notch, longint freeze_record);
    return notch.found() && (freeze_record < 0 || longint'(notch.find_record) < freeze_record ||
                             notch.record > notch.find_record + notch.SETTLE_RECORDS);
  endfunction

  // Model FOUND of a record when it holds for STABLE_RECORDS on both sides, else -1
  function int stable_found(int notch, longint record);
    bit value;
    if (record < STABLE_RECORDS || record + STABLE_RECORDS >= model_found[notch].size()) return -1;
    value = model_found[notch][record];
    for (longint other = record - STABLE_RECORDS; other <= record + STABLE_RECORDS; other++)
    if (model_found[notch][other] != value) return -1;
    return int'(value);
  endfunction

  // Compare every poll taken in_file the receive while the model is steady. The model freezes at
  // its own rate load, which only approximates the design's detect clock, so FREQUENCY is held
  // to the tolerance. The last busy poll is left out because the enable can fall during its reads.
  function void check_against_model(longint unsigned rx_cycle);
    int compared = 0;
    foreach (poll_cycles[poll]) begin
      longint record = longint'(poll_cycles[poll]) - longint'(rx_cycle) -
          longint'(FRONT_ENABLE_LAG_CLOCKS);
      if (!poll_busy[poll] || poll + 1 >= poll_busy.size() || !poll_busy[poll+1]) continue;
      for (int notch = 0; notch < NOTCHES; notch++) begin
        int found = stable_found(notch, record);
        logic [31:0] value = poll_values[poll][notch];
        if (found < 0) continue;
        compared++;
        if (value[FOUND_BIT] != found[0])
          error($sformatf(
                "clock %0d: NOTCH_STATUS%0d 0x%08h, model FOUND %0d",
                poll_cycles[poll],
                notch,
                value,
                found
                ));
        else if (found == 1 && model_steered[notch][record] && frequency_error(
                int'(value[15:0]), model_frequency[notch][record]
            ) > frequency_tolerance())
          error($sformatf(
                "clock %0d: NOTCH_STATUS%0d FREQUENCY %0d, model %0d",
                poll_cycles[poll],
                notch,
                signed_units(
                    int'(value[15:0])
                ),
                signed_units(
                    model_frequency[notch][record]
                )
                ));
      end
    end
    info($sformatf("%0d notch readings compared with the model", compared));
  endfunction

  // Every tone is found on both antennas, the frame is received, and nothing is counted
  task automatic check_tones(mnr_model_pkg::mnr_model_frame frame, longint unsigned rx_cycle,
                             logic [31:0] start_counts[NUM_COUNTERS]);
    int last = -1;

    // Use the last reading that surely falls in_file the receive
    foreach (poll_busy[poll])
      if (poll_busy[poll] && poll + 1 < poll_busy.size() && poll_busy[poll+1]) last = poll;
    if (last < 0) begin
      error("no notch reading in_file the receive");
      return;
    end

    // Every tone is found and held
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      longint found_cycles[$];
      for (int tone = 0; tone < reader.number("tones"); tone++) begin
        int start_units = int'(reader.real_value("tone_units", tone));
        int end_units = int'(reader.real_value("tone_end_units", tone));
        longint found_cycle = -1;
        int best = FREQUENCY_UNITS;
        int best_units = 0;
        for (int poll = 0; poll <= last; poll++)
        for (int n = 0; n < NOTCHES_PER_ANTENNA; n++) begin
          logic [31:0] value = poll_values[poll][NOTCHES_PER_ANTENNA*antenna+n];
          int distance = frequency_error(int'(value[15:0]), start_units);
          int distance_end = frequency_error(int'(value[15:0]), end_units);
          if (distance_end < distance) distance = distance_end;
          if (!value[FOUND_BIT] || distance > frequency_tolerance()) continue;
          if (found_cycle < 0) found_cycle = longint'(poll_cycles[poll]);
          if (poll == last || distance < best) begin
            best = distance;
            best_units = signed_units(int'(value[15:0]));
          end
        end
        found_cycles.push_back(found_cycle);
        if (found_cycle < 0) begin
          error($sformatf(
                "antenna %0d: tone at %0d units never found", antenna, signed_units(start_units)));
          continue;
        end
        info($sformatf(
             "antenna %0d: tone at %0d units found by clock %0d at %0d units",
             antenna,
             signed_units(
                 start_units
             ),
             found_cycle - longint'(rx_cycle),
             best_units
             ));
        if (!found_in_poll(last, antenna, start_units, end_units))
          error($sformatf(
                "antenna %0d: tone at %0d units not held at the end of the frame",
                antenna,
                signed_units(
                    start_units
                )
                ));
      end

      // Give the tone found first the bound of notch 0 and the next the bound of notch 1, because
      // tones of equal power can be found in either order
      foreach (found_cycles[tone]) begin
        longint start_clock = longint'(reader.real_value("tone_start", tone)) / NUM_LANES;
        longint bound;
        int order = 0;
        if (found_cycles[tone] < 0) continue;
        foreach (found_cycles[other])
        if (found_cycles[other] >= 0 && (found_cycles[other] < found_cycles[tone] ||
              (found_cycles[other] == found_cycles[tone] && other < tone)))
          order++;
        bound = start_clock + find_bound(order) + poll_clocks + 64;
        if (found_cycles[tone] - longint'(rx_cycle) > bound)
          error($sformatf(
                "antenna %0d: tone starting in clock %0d found only by clock %0d",
                antenna,
                start_clock,
                found_cycles[tone] - longint'(rx_cycle)
                ));
      end
    end

    // Nothing is found before a tone starts
    check_quiet_before(rx_cycle);
    check_frame(frame, rx_cycle, start_counts);
  endtask

  // Check the frame and its timestamp against the channel truth, and that nothing is counted
  task automatic check_frame(mnr_model_pkg::mnr_model_frame frame, longint unsigned rx_cycle,
                             logic [31:0] start_counts[NUM_COUNTERS]);
    mnr_model_pkg::mnr_model_rx_result expected = predict_notched(frame);
    int increments[NUM_COUNTERS];
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    real truth;
    real error_units;

    env.read(REG_RX_STATUS, status);
    env.read(REG_RX_TS_LO, low);
    env.read(REG_RX_TS_HI, high);
    truth = real'(env.time_at(rx_cycle)) + reader.real_value("rmarker_a", 0);
    error_units = real'({high[7:0], low}) - truth;
    info($sformatf(
         "RX_STATUS 0x%02h, design minus truth %0.1f units (%0.1f cm)",
         status,
         error_units,
         error_units * UNIT_CM
         ));
    info($sformatf(
         "model on the notched stream: %s, %0d detections, minus truth %0.1f units",
         string'(expected.header_ok ? "good header" : "no good header"),
         expected.detections,
         real'(expected.timestamp) - truth
         ));
    if (status[1:0] != 2'b11)
      error($sformatf("RX_STATUS 0x%02h without VALID and HEADER_OK", status));
    else if (error_units > timestamp_limit || error_units < -timestamp_limit)
      error($sformatf(
            "timestamp %0.1f units from the truth, limit %0.1f", error_units, timestamp_limit));
    if (status[UNVERIFIED_BIT] != expected.unverified)
      error($sformatf("RX_STATUS 0x%02h, model UNVERIFIED %0d", status, expected.unverified));
    increments = '{default: 0};
    increments[CNT_UNVERIFIED] = int'(expected.unverified);
    env.expect_counters(start_counts, increments, case_name);
  endtask

  // A clean frame: no notch reports FOUND in any reading, and the frame is received. The polls
  // must come faster than a find and its lose, which take a window and 15 clocks at the least.
  task automatic check_clean(mnr_model_pkg::mnr_model_frame frame, longint unsigned rx_cycle,
                             logic [31:0] start_counts[NUM_COUNTERS]);
    int found_polls = 0;
    bit model_found_any = 0;

    // Check every reading of the design
    if (poll_clocks >= WINDOW_CLOCKS + 15)
      error($sformatf("polls every %0d clocks can miss a find on a clean frame", poll_clocks));
    foreach (poll_values[poll])
      for (int notch = 0; notch < NOTCHES; notch++)
        if (poll_values[poll][notch][FOUND_BIT]) begin
          if (found_polls < 8)
            error($sformatf(
                  "clock %0d: NOTCH_STATUS%0d 0x%08h on a clean frame",
                  poll_cycles[poll] - rx_cycle,
                  notch,
                  poll_values[poll][notch]
                  ));
          found_polls++;
        end
    info($sformatf("%0d readings of %0d polls report FOUND", found_polls, poll_values.size()));

    // Hold the notch model to the same
    for (int notch = 0; notch < NOTCHES; notch++)
      foreach (model_found[notch][record])
        if (model_found[notch][record] && !model_found_any) begin
          error($sformatf("model: notch %0d finds a tone in record %0d", notch, record));
          model_found_any = 1;
        end
    check_frame(frame, rx_cycle, start_counts);
  endtask

  // A tone that starts late in the preamble is found under the freeze, and its settling ends after
  // the delimiter candidate. H then holds frames taken before the filter settled, so the frame
  // must be marked UNVERIFIED.
  task automatic check_late_settle(mnr_model_pkg::mnr_model_frame frame, longint unsigned rx_cycle,
                                   logic [31:0] start_counts[NUM_COUNTERS]);
    mnr_model_pkg::mnr_model_rx_result expected = predict_notched(frame);
    logic [31:0] frames;
    bit late = 0;

    // Report the settling against the delimiter events of the model
    info($sformatf(
         "model: candidate pending from receive clock %0d, confirmed in %0d, %0d frames in H, %0d of %0d requests mark the frame",
         expected.candidate_clock,
         expected.confirm_clock,
         expected.frames,
         expected.notch_marks,
         expected.notch_requests
         ));
    foreach (settle_first[index])
      info($sformatf(
           "model: notch %0d settles from receive clock %0d to %0d",
           settle_notch[index],
           settle_first[index],
           settle_last[index]
           ));
    foreach (request_clocks[index]) begin
      info($sformatf(
           "model: notch %0d requests a restart in receive clock %0d",
           request_notch[index],
           request_clocks[index]
           ));
      if (expected.candidate_clock >= 0 && request_clocks[index] > expected.candidate_clock)
        late = 1;
    end

    // Check the stimulus still makes the case
    if (!expected.confirmed) error("model: the delimiter is not confirmed");
    if (settle_first.size() == 0) error("model: no notch finds a tone under the freeze");
    if (!late) error("model: no restart request after the delimiter candidate");
    env.read(REG_RX_FRAMES, frames);
    info($sformatf("RX_FRAMES %0d, model %0d", frames, expected.frames));
    check_tones(frame, rx_cycle, start_counts);
  endtask

  // A strong tone is found at the first decision of a run, or at the decision of the first block
  // that holds it. The second tone waits for notch 0 to track for 256 clocks, and then for the
  // first decision of a run for notch 1 and its tuning.
  function longint find_bound(int order);
    return (order == 0) ? FIND_BOUND_CLOCKS :
        FIND_BOUND_CLOCKS + ALLOW_CLOCKS + FIRST_DECISION_CLOCKS + 1 + TUNE_CLOCKS;
  endfunction

  function bit found_in_poll(int poll, int antenna, int start_units, int end_units);
    for (int n = 0; n < NOTCHES_PER_ANTENNA; n++) begin
      logic [31:0] value = poll_values[poll][NOTCHES_PER_ANTENNA*antenna+n];
      int distance = frequency_error(int'(value[15:0]), start_units);
      int distance_end = frequency_error(int'(value[15:0]), end_units);
      if (distance_end < distance) distance = distance_end;
      if (value[FOUND_BIT] && distance <= frequency_tolerance()) return 1;
    end
    return 0;
  endfunction

  function void check_quiet_before(longint unsigned rx_cycle);
    longint first_start = -1;
    for (int tone = 0; tone < reader.number("tones"); tone++) begin
      longint start = longint'(reader.real_value("tone_start", tone)) / NUM_LANES;
      if (first_start < 0 || start < first_start) first_start = start;
    end
    foreach (poll_cycles[poll])
    if (longint'(poll_cycles[poll] - rx_cycle) < first_start)
      for (int notch = 0; notch < NOTCHES; notch++)
      if (poll_values[poll][notch][FOUND_BIT])
        error($sformatf(
              "clock %0d: NOTCH_STATUS%0d 0x%08h before the tone starts",
              poll_cycles[poll] - rx_cycle,
              notch,
              poll_values[poll][notch]
              ));
  endfunction

  // Noise alone: no find and no acquisition. A notch that finds nothing passes its input bit for
  // bit, so the notch-free model predicts the receive exactly.
  task automatic check_noise(mnr_model_pkg::mnr_model_frame frame, longint unsigned rx_cycle,
                             longint unsigned handshakes[$],
                             logic [31:0] start_counts[NUM_COUNTERS]);
    mnr_model_pkg::mnr_model_rx_result expected;
    logic [31:0] end_counts[NUM_COUNTERS];
    foreach (poll_values[poll])
      for (int notch = 0; notch < NOTCHES; notch++)
        if (poll_values[poll][notch] != 0)
          error($sformatf(
                "clock %0d: NOTCH_STATUS%0d 0x%08h on noise",
                poll_cycles[poll],
                notch,
                poll_values[poll][notch]
                ));
    expected =
        predict(frame, rx_cycle, symbol_clocks(frame, window + delim_limit + 40), handshakes);
    info($sformatf(
         "noise: model %0d detections, %0d delimiter timeouts, %s",
         expected.detections,
         expected.delim_timeouts,
         string'(expected.confirmed ? "a delimiter" : "no delimiter")
         ));
    env.read_counters(end_counts);
    for (int counter = 0; counter < NUM_COUNTERS; counter++)
      if (counter != CNT_RX_TIMEOUT && end_counts[counter] != start_counts[counter])
        error($sformatf(
              "noise: %s counted, so the receive acquired falsely (the model %s)",
              mnr_tb_regmap::counter_name(
                  counter
              ),
              string'(expected.detections > 0 ? "acquires too" : "does not")
              ));
    if (end_counts[CNT_RX_TIMEOUT] != start_counts[CNT_RX_TIMEOUT] + 1)
      error("noise: RX_TIMEOUT not counted once");
    if (expected.detections > 0) error("noise: the model acquires on noise");
  endtask

  // Bypassed notches leave the status clear and pass the interferer to the receive chain, which
  // then behaves exactly as the notch-free model predicts
  task automatic check_bypass(mnr_model_pkg::mnr_model_frame frame, longint unsigned rx_cycle,
                              longint unsigned handshakes[$],
                              logic [31:0] start_counts[NUM_COUNTERS]);
    mnr_model_pkg::mnr_model_rx_result expected;
    int increments[NUM_COUNTERS];
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;

    foreach (poll_values[poll])
      for (int notch = 0; notch < NOTCHES; notch++)
        if (!notch_enable[notch%NOTCHES_PER_ANTENNA] && poll_values[poll][notch] != 0)
          error($sformatf(
                "clock %0d: bypassed NOTCH_STATUS%0d reads 0x%08h",
                poll_cycles[poll],
                notch,
                poll_values[poll][notch]
                ));
    expected = predict(
        frame,
        rx_cycle,
        longint'(reader.clocks.size()) + symbol_clocks(
            frame, window + 40
        ),
        handshakes
    );
    env.read(REG_RX_STATUS, status);
    info($sformatf(
         "bypass: RX_STATUS 0x%02h, model %s, %0d detections",
         status,
         string'(
                   expected.confirmed ? (expected.header_ok ? "good header" : "bad header") :
                   "no delimiter"),
         expected.detections
         ));
    if (status[0] != expected.confirmed || status[1] != expected.header_ok)
      error($sformatf(
            "bypass: RX_STATUS 0x%02h, model VALID %0d HEADER_OK %0d",
            status,
            expected.confirmed,
            expected.header_ok
            ));
    if (expected.header_ok) begin
      env.read(REG_RX_TS_LO, low);
      env.read(REG_RX_TS_HI, high);
      if ({high[7:0], low} != expected.timestamp)
        error($sformatf(
              "bypass: RX_TS 0x%02h%08h, model 0x%010h", high[7:0], low, expected.timestamp));
      env.expect_reg(REG_RX_FRAMES, 32'(expected.frames), "bypass: RX_FRAMES");
    end
    increments = '{default: 0};
    increments[CNT_RX_TIMEOUT] = int'(expected.receive_timeout);
    increments[CNT_DELIM_TIMEOUT] = expected.delim_timeouts;
    increments[CNT_HEADER_ERROR] = expected.header_errors;
    increments[CNT_AGC_RESTART] = expected.agc_restarts;
    env.expect_counters(start_counts, increments, "bypass");
  endtask
endclass
