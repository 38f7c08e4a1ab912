// Accuracy tests on channel-model stimulus

class mnr_test_acc_file extends mnr_test_rx_base;
  // Limits of this test. The specification gives none yet for the loop rates,
  // the phase across the guard and the two-path fit, so the requirements'
  // figures stand in for them.
  localparam real SAMPLE_RATE = 998.4e6;
  localparam real UNIT_CM = 0.4692;
  localparam real SINGLE_PATH_LIMIT_CM = 3.0;
  localparam real MULTIPATH_LIMIT_CM = 10.0;
  localparam real RATE_LIMIT_PPM = 1.0;
  localparam real PHASE_LIMIT_TURNS = 0.125;
  localparam int STS_OFFSET_TAPS = 96;
  localparam int STS_TAPS_DUMPED = 128;
  localparam int P_REF_TAP = 64;
  localparam real TURN_RADIANS = 2.0 * 3.14159265358979;

  // Detector settings of the figures, for a frame taken from a figure run
  localparam logic [31:0] OP_CFAR = 32'h20;
  localparam logic [31:0] OP_AGC = 32'h40;
  localparam int FIGURE_ACQ_ALPHA = 128;
  localparam int FIGURE_DELIM_SHIFT = 8;
  localparam int FIGURE_DELIM_BETA = 160;
  localparam int STATUS_PAYLOAD_OK = 2;

  mnr_model_pkg::mnr_model_adc_file reader;
  int code_len;
  int sts_pulses;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Clocks of the file, or to the latest end of the receive if that comes later
  function longint receive_clocks(mnr_model_pkg::mnr_model_frame frame,
                                  mnr_model_pkg::mnr_model_adc_file reader);
    longint clocks = longint'(reader.clocks.size());
    return (clocks < receive_end_clocks(frame)) ? receive_end_clocks(frame) : clocks;
  endfunction

  // Program the key, nonce and counter of the file's sequence
  task automatic load_key();
    logic [127:0] key;
    logic [95:0] nonce;
    longint unsigned counter = longint'(reader.number("counter"));
    longint unsigned effect;
    void'($sscanf(reader.text("key"), "%h", key));
    void'($sscanf(reader.text("nonce"), "%h", nonce));
    for (int word = 0; word < 4; word++) env.write(REG_KEY0 + 12'(4 * word), key[127-32*word-:32]);
    for (int word = 0; word < 3; word++)
      env.write(REG_NONCE0 + 12'(4 * word), nonce[95-32*word-:32]);
    env.write(REG_COUNTER_BASE, 32'(counter));
    env.command(1 << CMD_KEY_COMMIT, effect);
  endtask

  // Dump word of an estimate tap as a complex number
  function void tap_value(int word, output real i, output real q);
    logic [63:0] value = env.memory.read_word(dump_buffer + 64'(8 * word));
    i = real'($signed(value[31:0]));
    q = real'($signed(value[63:32]));
  endfunction

  // Turns between the sequence and preamble estimates at one frame tap, both antennas summed
  function real sequence_phase(int tap);
    int  taps = 8 * code_len;
    int  sts_tap = tap - P_REF_TAP + STS_OFFSET_TAPS;
    real sum_i = 0.0;
    real sum_q = 0.0;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      real h_i, h_q, s_i, s_q;
      tap_value(antenna * taps + tap, h_i, h_q);
      tap_value(NUM_ANTENNAS * taps + antenna * STS_TAPS_DUMPED + sts_tap, s_i, s_q);
      sum_i += s_i * h_i + s_q * h_q;
      sum_q += s_q * h_i - s_i * h_q;
    end
    return $atan2(sum_q, sum_i) / TURN_RADIANS;
  endfunction

  // Turns of one header bit sum against the preamble estimate, with the bit's own sign removed
  function real header_turns(mnr_model_pkg::mnr_model_rx_result expected, int bit_index);
    real sign = (expected.header_soft[bit_index] < 0) ? -1.0 : 1.0;
    return $atan2(
        sign * real'(expected.header_quadrature[bit_index]),
        sign * real'(expected.header_soft[bit_index])
    ) / TURN_RADIANS;
  endfunction

  // Check every header bit of the model in phase with H, so that no step of half a turn is left
  // between the preamble and the header
  task automatic check_header_phase(mnr_model_pkg::mnr_model_rx_result expected);
    real largest = 0.0;
    int  worst = 0;
    if (!expected.crc_ok || expected.header_fields != HEADER_FIELD_BITS'(reader.number(
            "payload"
        ))) begin
      error($sformatf(
            "model header 0x%04h, CRC good %0d, so its bit phases mean nothing",
            expected.header_fields,
            expected.crc_ok
            ));
      return;
    end
    for (int j = 0; j < HEADER_BITS; j++) begin
      real turns = header_turns(expected, j);
      if (magnitude(turns) > magnitude(largest)) begin
        largest = turns;
        worst   = j;
      end
    end
    info($sformatf(
         "model header phase against H: bit 0 %0.3f, bit %0d %0.3f, largest %0.3f turns at bit %0d",
         header_turns(
             expected, 0
         ),
         HEADER_BITS - 1,
         header_turns(
             expected, HEADER_BITS - 1
         ),
         largest,
         worst
         ));
    if (magnitude(largest) > PHASE_LIMIT_TURNS)
      error($sformatf("model header bit %0d lies %0.3f turns from H", worst, largest));
  endtask

  function real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function real signed_rate(logic [31:0] value);
    return real'($signed(value));
  endfunction

  function real clock_ppm(logic signed [31:0] rate, real truth);
    return (real'(rate) - truth) / 4294.967296;
  endfunction

  // Print one load of the clock rate against the model and the channel
  function void report_clock_load(mnr_model_pkg::mnr_model_rx_result expected, int n, real truth,
                                  string where);
    if (n < 0 || n >= expected.load_clocks.size()) begin
      error($sformatf("the model has no %s load of the rates", where));
      return;
    end
    if (n >= mnr_tb_track_log::loads.size()) begin
      error($sformatf("the design made no %s load of the rates (load %0d)", where, n));
      return;
    end
    info($sformatf(
         "clock rate at the %s (load %0d, %s): design %0d, model %0d, channel %0.0f, %0.3f ppm off",
         where,
         n,
         expected.load_kinds[n],
         mnr_tb_track_log::loads[n].clock_rate,
         expected.load_clock_rates[n],
         truth,
         clock_ppm(
             mnr_tb_track_log::loads[n].clock_rate, truth
         )
         ));
  endfunction

  // Print the model's sequence phase against H, unwrapped over the blocks, and its check flags
  function void report_sequence_phase(mnr_model_pkg::mnr_model_rx_result expected);
    real unwrapped = 0.0;
    real largest = 0.0;
    int worst = 0;
    string flags = "";
    foreach (expected.sequence_turns[j]) begin
      real step = expected.sequence_turns[j] - ((j == 0) ? 0.0 : expected.sequence_turns[j-1]);
      step = step - $floor(step + 0.5);
      unwrapped = (j == 0) ? expected.sequence_turns[0] : unwrapped + step;
      if (magnitude(unwrapped) > magnitude(largest)) begin
        largest = unwrapped;
        worst   = j;
      end
    end
    if (expected.sts_early) flags = {flags, " EARLY"};
    if (expected.sts_late) flags = {flags, " LATE"};
    if (expected.sts_low_power) flags = {flags, " WEAK"};
    info($sformatf(
         "model sequence phase against H over %0d blocks: first %0.3f, last %0.3f, largest %0.3f turns at block %0d, power ratio %0.3f,%s",
         expected.sequence_turns.size(),
         (expected.sequence_turns.size() != 0) ? expected.sequence_turns[0] : 0.0,
         unwrapped,
         largest,
         worst,
         expected.sts_power_ratio,
         string'((flags == "") ? " no flag" : flags)
         ));
  endfunction

  // Compare RX_STATUS and the counters with the model. A return to acquisition counts its reason
  // and clears RX_STATUS, so the status must hold the final frame alone and every abandoned
  // acquisition must count once. PAYLOAD_OK is checked against the file's bytes, not here.
  task automatic check_counts(mnr_model_pkg::mnr_model_rx_result expected, logic [31:0] status,
                              logic [31:0] start_counts[NUM_COUNTERS]);
    int increments[NUM_COUNTERS];
    logic [7:0] mask = ~(8'h1 << STATUS_PAYLOAD_OK);
    logic [7:0] model_status = {
      expected.lock_lost,
      expected.ts_valid,
      expected.unverified,
      expected.tamper,
      expected.sts_checked,
      1'b0,
      expected.header_ok,
      expected.confirmed
    };

    info($sformatf(
         "model: RX_STATUS 0x%02h apart from PAYLOAD_OK, %0d delimiter timeouts, %0d header errors, %0d LOCK_LOST counts",
         model_status,
         expected.delim_timeouts,
         expected.header_errors,
         expected.lock_lost_count
         ));
    if ((status[7:0] & mask) != (model_status & mask))
      error($sformatf("RX_STATUS 0x%02h, model 0x%02h (mask 0x%02h)", status, model_status, mask));

    // Count every abandoned acquisition once, and nothing for the frame received
    increments = '{default: 0};
    increments[CNT_RX_TIMEOUT] = int'(expected.receive_timeout);
    increments[CNT_DELIM_TIMEOUT] = expected.delim_timeouts;
    increments[CNT_HEADER_ERROR] = expected.header_errors;
    increments[CNT_LOCK_LOST] = expected.lock_lost_count;
    increments[CNT_TAMPER] = int'(expected.tamper && expected.header_ok);
    increments[CNT_UNVERIFIED] = int'(expected.unverified && expected.header_ok);
    increments[CNT_AGC_RESTART] = expected.agc_restarts;
    env.expect_counters(start_counts, increments, "stimulus");
  endtask

  // Check the outcome that the line states, apart from the model: the final RX_STATUS and the
  // increments of HEADER_ERROR and DELIM_TIMEOUT
  task automatic check_stated(logic [31:0] status, logic [31:0] start_counts[NUM_COUNTERS]);
    logic [31:0] end_counts[NUM_COUNTERS];
    logic [31:0] stated_status;
    int stated;
    if ($value$plusargs("status=%h", stated_status)) begin
      if (status[7:0] != stated_status[7:0])
        error($sformatf("RX_STATUS 0x%02h, the line expects 0x%02h", status[7:0], stated_status[7:0]));
      else info($sformatf("RX_STATUS 0x%02h as the line expects", status[7:0]));
    end
    env.read_counters(end_counts);
    if ($value$plusargs("header_errors=%d", stated)) begin
      if (end_counts[CNT_HEADER_ERROR] - start_counts[CNT_HEADER_ERROR] != 32'(stated))
        error($sformatf(
              "HEADER_ERROR moved by %0d, the line expects %0d",
              end_counts[CNT_HEADER_ERROR] - start_counts[CNT_HEADER_ERROR],
              stated
              ));
      else info($sformatf("HEADER_ERROR moved by %0d as the line expects", stated));
    end
    if ($value$plusargs("delim_timeouts=%d", stated)) begin
      if (end_counts[CNT_DELIM_TIMEOUT] - start_counts[CNT_DELIM_TIMEOUT] != 32'(stated))
        error($sformatf(
              "DELIM_TIMEOUT moved by %0d, the line expects %0d",
              end_counts[CNT_DELIM_TIMEOUT] - start_counts[CNT_DELIM_TIMEOUT],
              stated
              ));
      else info($sformatf("DELIM_TIMEOUT moved by %0d as the line expects", stated));
    end
  endtask

  // Compare the clocks of every loss of lock with the model's, counted as the loads are
  function void compare_losses(mnr_model_pkg::mnr_model_rx_result expected);
    longint offset;
    string seen = "";
    string predicted = "";
    bit same = (mnr_tb_track_log::lock_losses.size() == expected.lock_loss_clocks.size());
    if (mnr_tb_track_log::loads.size() == 0 || expected.load_clocks.size() == 0) begin
      error("no acquisition load to count the losses of lock from");
      return;
    end
    offset = longint'(mnr_tb_track_log::loads[0].cycle) - expected.load_clocks[0];
    foreach (mnr_tb_track_log::lock_losses[n]) begin
      longint clock = longint'(mnr_tb_track_log::lock_losses[n]) - offset;
      seen = {seen, $sformatf(" %0d", clock)};
      if (n < expected.lock_loss_clocks.size() && clock != expected.lock_loss_clocks[n]) same = 0;
    end
    foreach (expected.lock_loss_clocks[n])
    predicted = {predicted, $sformatf(" %0d", expected.lock_loss_clocks[n])};
    info($sformatf(
         "losses of lock in clocks%s, model%s",
         string'((seen == "") ? " (none)" : seen),
         string'((predicted == "") ? " (none)" : predicted)
         ));
    if (!same) error("the losses of lock differ from the model");
  endfunction

  // Compare every rate load at the front with the model's, by value and by its clock counted from
  // the acquisition load, and print the clock rate at the end of the sequence and of the frame.
  // Level 1 fails on a difference before the header, level 2 also on a data load. The model
  // places a data record as on a steady stream, so level 1 leaves out a record that waits for
  // the weight load.
  function void compare_loads(mnr_model_pkg::mnr_model_rx_result expected, real truth, int level);
    int count = expected.load_clocks.size();
    int seen = mnr_tb_track_log::loads.size();
    int last_sequence = -1;
    int differ = 0;
    int data_differ = 0;
    longint offset;

    if (count == 0 || seen == 0) begin
      error($sformatf("%0d rate loads in the design and %0d in the model", seen, count));
      return;
    end
    offset = longint'(mnr_tb_track_log::loads[0].cycle) - expected.load_clocks[0];
    for (int n = 0; n < count && n < seen; n++) begin
      mnr_tb_track_log::load_t load = mnr_tb_track_log::loads[n];
      longint clock = longint'(load.cycle) - offset;
      bit same;

      same = (clock == expected.load_clocks[n]) &&
          (!load.carrier_load || load.carrier_rate == expected.load_carrier_rates[n]) &&
          (!load.clock_load || load.clock_rate == expected.load_clock_rates[n]) &&
          load.carrier_load && load.clock_load;
      if (expected.load_kinds[n] == "sequence") last_sequence = n;
      if (same) continue;
      if (expected.load_kinds[n] == "data") data_differ++;
      differ++;
      if (differ <= 5)
        info($sformatf(
             "load %0d (%s): design clock %0d carrier %0d%s rho %0d%s, model clock %0d R %0d rho %0d",
             n,
             expected.load_kinds[n],
             longint'(load.cycle) - offset,
             load.carrier_rate,
             string'(load.carrier_load ? "" : " (not loaded)"),
             load.clock_rate,
             string'(load.clock_load ? "" : " (not loaded)"),
             expected.load_clocks[n],
             expected.load_carrier_rates[n],
             expected.load_clock_rates[n]
             ));
    end
    info($sformatf(
         "%0d rate loads in the design and %0d in the model, %0d of those compared differ (%0d data loads), %0d forced",
         seen,
         count,
         differ,
         data_differ,
         mnr_tb_track_log::forced_loads
         ));
    if (level >= 2 && (differ != 0 || seen < count))
      error($sformatf(
            "%0d of %0d rate loads differ from the model",
            differ + (count > seen ? count - seen : 0),
            count
            ));
    if (level == 1 && (differ != data_differ || seen < count))
      error($sformatf(
            "%0d of %0d rate loads before the header differ from the model",
            differ - data_differ,
            count
            ));
    if (sts_pulses != 0) report_clock_load(expected, last_sequence, truth, "end of the sequence");
    report_clock_load(expected, count - 1, truth, "end of the frame");
  endfunction

  virtual task run();
    mnr_model_pkg::mnr_model_frame frame = new();
    mnr_model_pkg::mnr_model_rx_result expected;
    longint unsigned handshakes[$];
    logic [31:0] code_words[8];
    logic [31:0] irq;
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] start_counts[NUM_COUNTERS];
    longint unsigned rx_cycle;
    longint unsigned effect;
    longint error_units;
    string moved;
    string path;
    real ppm;
    real carrier_hz;
    real truth;
    real error_cm;
    real limit_cm;
    real expected_carrier;
    real expected_clock;
    int ratio;
    int tap;
    bit multipath;
    int bursts;
    int acq_shift;
    int acq_block;
    int figure = 0;
    int strict_loads = 0;
    int ratio_offset = 0;
    int slip = 0;
    int window = 1024;
    int delim_limit = 4112;
    int agc = 1;
    bit noisy;

    // Load the stimulus and its truth, with the loops on as after reset
    if (!track_loops()) mnr_tb_log::fail("acc_file runs with the tracking loops on, give +track=1");
    reader = new();
    if (!$value$plusargs("stimulus=%s", path)) mnr_tb_log::fail("no +stimulus=FILE given");
    if (!reader.load(path)) mnr_tb_log::fail($sformatf("stimulus %s: %s", path, reader.error));
    reader.code(frame.code);
    code_len = frame.code.size();
    sts_pulses = int'(reader.number("sts_pulses"));
    carrier_hz = reader.real_value("carrier_hz", 0);
    ppm = (reader.text("step_ppm") == "none") ? reader.real_value("ppm", 0) :
        reader.real_value("step_ppm", 0);
    multipath = reader.text("paths") != "0:0:0";
    noisy = reader.text("snr_db") != "none" ||
        (reader.has("noise_sigma") && reader.text("noise_sigma") != "none");
    void'($value$plusargs("figure=%d", figure));
    void'($value$plusargs("compare_loads=%d", strict_loads));
    void'($value$plusargs("slip=%d", slip));
    limit_cm = multipath ? MULTIPATH_LIMIT_CM : SINGLE_PATH_LIMIT_CM;
    ratio = int'(SAMPLE_RATE / carrier_hz * 65536.0 + 0.5);

    // Program CLOCK_RATIO off the carrier on request, so that A(I_c) leaves a clock error
    if ($value$plusargs("clock_ratio_offset=%d", ratio_offset)) begin
      ratio += ratio_offset;
      info($sformatf("CLOCK_RATIO %0d, %0d off the channel's", ratio, ratio_offset));
    end
    expected_carrier = ppm * 1.0e-6 * carrier_hz / SAMPLE_RATE * 4294967296.0;
    expected_clock   = ppm * 1.0e-6 * 4294967296.0;
    info($sformatf(
         "%0d clocks, L %0d, P %0d, %0.1f ppm at the end (step %s), paths %s",
         reader.clocks.size(),
         code_len,
         sts_pulses,
         ppm,
         reader.text(
             "step_ppm"
         ),
         reader.text(
             "paths"
         )
         ));

    // Program the receiver
    env.calibrate_time(error_units);
    code_words = '{default: '0};
    foreach (frame.code[k])
      code_words[k/16][2*(k%16)+:2] = (frame.code[k] > 0) ? 2'd1 : (frame.code[k] < 0) ? 2'd3 : 2'd0;
    for (int word = 0; word < 8; word++) env.write(REG_CODE0 + 12'(4 * word), code_words[word]);
    env.write(REG_CODE_LEN, 32'(code_len));
    env.write(REG_PRE_SYMBOLS, 32'(reader.number("pre_symbols")));
    env.write(REG_CLOCK_RATIO, 32'(ratio));
    frame.cfg.code_len = CODE_LEN_WIDTH'(code_len);
    frame.cfg.pre_symbols = SYMBOL_COUNT_WIDTH'(reader.number("pre_symbols"));
    frame.cfg.clock_ratio = 16'(ratio);
    frame.cfg.sts_pulses = 13'(sts_pulses);
    frame.cfg.rx_delayed = 1'b1;
    frame.cfg.dump_enable = 1'b1;
    frame.cfg.track_enable = 1'b1;
    void'($sscanf(reader.text("key"), "%h", frame.key));
    void'($sscanf(reader.text("nonce"), "%h", frame.nonce));
    frame.counter = 32'(reader.number("counter"));
    if (sts_pulses != 0) load_key();
    env.write(REG_STS_PULSES, 32'(sts_pulses));
    if ($value$plusargs("acq_shift=%d", acq_shift)) begin
      frame.cfg.acq_shift = 3'(acq_shift);
      env.write(REG_ACQ_CONFIG, {21'd0, frame.cfg.acq_shift, 2'd0, frame.cfg.acq_block});
      info($sformatf("ACQ_SHIFT %0d", acq_shift));
    end

    // Take the figure's ACQ_BLOCK of a short preamble where the line gives it
    if ($value$plusargs("acq_block=%d", acq_block)) begin
      frame.cfg.acq_block = 6'(acq_block);
      env.write(REG_ACQ_CONFIG, {21'd0, frame.cfg.acq_shift, 2'd0, frame.cfg.acq_block});
      info($sformatf("ACQ_BLOCK %0d", acq_block));
    end

    // Take the window and delimiter limit of a figure run where the line gives them
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("delim_limit=%d", delim_limit));
    frame.cfg.rx_window = 16'(window);
    frame.cfg.rx_delim_limit = 13'(delim_limit);
    rx_config(window, delim_limit, 1);

    // Receive as the figures do, with the AGC and CFAR at a peak 8 times the mean
    if (figure != 0) begin
      void'($value$plusargs("agc=%d", agc));
      frame.cfg.agc_enable  = agc != 0;
      frame.cfg.cfar_enable = 1'b1;
      frame.cfg.acq_alpha   = 16'(FIGURE_ACQ_ALPHA);
      frame.cfg.delim_shift = 5'(FIGURE_DELIM_SHIFT);
      frame.cfg.delim_beta  = 8'(FIGURE_DELIM_BETA);
      env.set_op_ctrl(32'h14 | OP_CFAR | (agc != 0 ? OP_AGC : 32'h0));
      env.write(REG_ACQ_ALPHA, 32'(FIGURE_ACQ_ALPHA));
      env.write(REG_DELIM_CONFIG, 32'(FIGURE_DELIM_BETA) << 8 | 32'(FIGURE_DELIM_SHIFT));
      info($sformatf("figure settings: AGC %s, CFAR, ACQ_ALPHA 128, DELIM_SHIFT 8, DELIM_BETA 160",
                     agc != 0 ? "on" : "off"));
    end

    // Take the payload bytes from the file, and fill the buffer with their inverse
    if (reader.has("payload_data") && reader.text("payload_data") != "none") begin
      string data = reader.text("payload_data");
      for (int n = 0; n + 1 < data.len(); n += 2) begin
        logic [7:0] value;
        void'($sscanf(data.substr(n, n + 1), "%h", value));
        frame.payload.push_back(value);
        env.memory.write_byte(rx_buffer + 64'(n / 2), ~value);
      end
    end

    // Play the file from the receive enable
    rx_cycle = env.sys.cycle + 400;
    void'(env.adc.load_file(path, rx_cycle));
    env.read_counters(start_counts);
    bursts = env.memory.write_bursts;
    mnr_tb_track_log::clear();
    start_rx_at(rx_cycle, effect);
    // Wait for RX_DONE alone, because a loss of lock or a header error inside the window counts
    // its reason and the receive goes on, up to the window end
    env.wait_irq(32'h1 << IRQ_RX_DONE, receive_clocks(frame, reader) + 40000, irq);
    moved_counters(start_counts, moved);
    if (!irq[IRQ_RX_DONE]) begin
      error($sformatf("RX_DONE not raised (IRQ_STATUS 0x%02h), counted:%s", irq, moved));

      // Print what the model expected of the same stream, before the abort silences the port
      rf_handshakes(handshakes);
      expected = predict(frame, rx_cycle, longint'(reader.clocks.size()), handshakes);
      info($sformatf(
           "model: %0d loads, the last detecting in frame %0d, %0d losses of lock, %0d delimiter timeouts, %0d header errors, confirmed %0d, header %s, receive timeout %0d",
           expected.detections,
           expected.detect_frame,
           expected.lock_losses,
           expected.delim_timeouts,
           expected.header_errors,
           expected.confirmed,
           expected.header_ok ? "good" : "bad",
           expected.receive_timeout
           ));
      recover("stimulus");
      return;
    end

    // Check the frame was received and, with a sequence, verified. A header decided half a turn
    // off inverts all 32 bits and fails its CRC, so HEADER_OK with the sent fields also shows that
    // the design kept its carrier phase through the delimiter and guard.
    env.read(REG_RX_STATUS, status);
    info($sformatf("RX_STATUS 0x%02h, counted:%s", status, moved));
    check_stated(status, start_counts);

    // A slipping channel is checked for its losses of lock and rate loads alone, because what the
    // frame reports after a loss is checked elsewhere
    if (slip != 0) begin
      rf_handshakes(handshakes);
      expected = predict(frame, rx_cycle, longint'(reader.clocks.size()), handshakes);
      info($sformatf(
           "model: %0d losses of lock, %0d sequence records, %0d data records, header %s",
           expected.lock_losses,
           expected.sequence_records,
           expected.data_records,
           string'(expected.header_ok ? "good" : "bad")
           ));
      if (expected.lock_losses == 0) error("the model sees no loss of lock on a slipping channel");
      if (sts_pulses != 0) report_sequence_phase(expected);
      compare_losses(expected);
      compare_loads(expected, expected_clock, strict_loads);
      clear_irq();
      env.adc.mode = ADC_SILENT;
      return;
    end
    if (!status[0] || !status[1]) error($sformatf("RX_STATUS 0x%02h, header not received", status));
    env.expect_reg(REG_RX_HEADER, 32'(reader.number("payload")), "RX_HEADER", 32'hFFFF);

    // Check the payload where the file gives its bytes
    if (frame.payload.size() != 0) begin
      if (!status[2]) error($sformatf("RX_STATUS 0x%02h, payload not received", status));
      check_payload_bytes(frame, "stimulus");
    end
    if (sts_pulses != 0 && (!status[3] || status[4] || status[5]))
      error($sformatf("RX_STATUS 0x%02h, a clean sequence must be checked and pass", status));
    if (sts_pulses == 0 && status[3])
      error($sformatf("RX_STATUS 0x%02h, no check can be made without a sequence", status));

    // Check both loop rates against the channel's offset
    // RX_CARRIER_RATE holds the acquisition's load, so a forced offset moves it. Under noise the
    // acquisition's own estimate can be a few ppm off, so the rates are then reported and compared
    // with the model alone.
    expected_carrier += real'(mnr_tb_track_log::carrier_offset);
    if (noisy) info("noisy stimulus, rates not held to the channel's offset");
    env.read(REG_RX_CARRIER_RATE, value);
    info($sformatf("RX_CARRIER_RATE %0d, channel %0.0f", $signed(value), expected_carrier));
    if (!noisy && magnitude(
            signed_rate(value) - expected_carrier
        ) > RATE_LIMIT_PPM * 1.0e-6 * carrier_hz / SAMPLE_RATE * 4294967296.0)
      error($sformatf(
            "RX_CARRIER_RATE %0d is more than %0.1f ppm from %0.0f",
            $signed(
                value
            ),
            RATE_LIMIT_PPM,
            expected_carrier
            ));
    env.read(REG_RX_CLOCK_RATE, value);
    info($sformatf("RX_CLOCK_RATE %0d, channel %0.0f", $signed(value), expected_clock));
    if (!noisy && magnitude(signed_rate(value) - expected_clock) > RATE_LIMIT_PPM * 4294.967296)
      error($sformatf(
            "RX_CLOCK_RATE %0d is more than %0.1f ppm from %0.0f",
            $signed(
                value
            ),
            RATE_LIMIT_PPM,
            expected_clock
            ));

    // Check the timestamp against the first path of the channel
    env.read(REG_RX_TS_LO, low);
    env.read(REG_RX_TS_HI, high);
    env.read(REG_RX_TIMING_CORRECTION, value);
    truth = real'(env.time_at(rx_cycle)) + reader.real_value("rmarker_a", 0);
    error_cm = (real'({high[7:0], low}) - truth) * UNIT_CM;
    info($sformatf(
         "RX_TS 0x%02h%08h, truth %0.1f, error %0.2f cm, timing correction %0d units",
         high[7:0],
         low,
         truth,
         error_cm,
         $signed(
             value
         )
         ));
    if (magnitude(error_cm) > limit_cm)
      error($sformatf("timestamp %0.2f cm from the first path, limit %0.1f cm", error_cm, limit_cm
            ));

    // Check the carrier phase held across the delimiter and guard. A bad header ends the receive
    // before the dump, so the buffer then holds nothing to compare.
    if (sts_pulses != 0 && !status[1])
      error($sformatf("RX_STATUS 0x%02h, no dump, so the sequence phase is not checked", status));
    else if (sts_pulses != 0) begin
      env.read(REG_RX_FIRST_PATH, value);
      tap = int'(value[9:0]);
      if (tap - P_REF_TAP + STS_OFFSET_TAPS < 0 || tap - P_REF_TAP + STS_OFFSET_TAPS >= STS_TAPS_DUMPED)
        error($sformatf("first path tap %0d lies outside the sequence estimate", tap));
      else begin
        real turns = sequence_phase(tap);
        info($sformatf("sequence against preamble phase at tap %0d: %0.3f turns", tap, turns));
        if (magnitude(turns) > PHASE_LIMIT_TURNS)
          error($sformatf(
                "carrier phase moved %0.3f turns between the preamble and the sequence", turns));
      end
    end

    // Compare the results and the dump with the model
    rf_handshakes(handshakes);
    expected = predict(frame, rx_cycle, longint'(reader.clocks.size()), handshakes);
    info($sformatf(
         "model: %0d frames, %0d skips, %0d repeats, %0d loop updates, %0d sequence records",
         expected.frames,
         expected.skips,
         expected.repeats,
         expected.loop_updates,
         expected.sequence_records
         ));
    info($sformatf(
         "model: detect frame %0d armed in %0d (own load %0d), %0d losses of lock, %0d delimiter timeouts, %0d header errors",
         expected.detect_frame,
         expected.armed_frame,
         expected.confirmed_own,
         expected.lock_losses,
         expected.delim_timeouts,
         expected.header_errors
         ));
    info($sformatf(
         "model: first path %0d and %0d/64, correction %0d, F + I_t %0d",
         expected.fp_tap,
         expected.fp_fraction,
         expected.timing_correction,
         expected.clock_integral
         ));
    compare_dump(expected, "stimulus", bursts);
    if (sts_pulses != 0) report_sequence_phase(expected);
    compare_loads(expected, expected_clock, strict_loads);
    compare_losses(expected);
    check_counts(expected, status, start_counts);

    // Skip the phase of single header bits under noise, where it says nothing of a half-turn step
    if (noisy) info("noisy stimulus, header bit phases not checked");
    else check_header_phase(expected);

    // Print the model's header bits on request, also under noise
    if ($test$plusargs("header_phases")) begin
      string phases = "";
      for (int j = 0; j < HEADER_BITS; j++)
        phases = {phases, $sformatf(" %0.3f", header_turns(expected, j))};
      info($sformatf("model header 0x%04h, CRC good %0d, bit phases against H:%s", expected.header_fields,
                     expected.crc_ok, phases));
      phases = "";
      for (int j = 0; j < HEADER_BITS; j++) phases = {phases, $sformatf(" %0d", expected.header_soft[j])};
      info($sformatf("model header soft values:%s", phases));
    end
    env.expect_reg(REG_RX_FRAMES, 32'(expected.frames), "RX_FRAMES");
    env.expect_reg(REG_RX_TS_LO, expected.timestamp[31:0], "RX_TS_LO");
    env.expect_reg(REG_RX_TIMING_CORRECTION, 32'(expected.timing_correction),
                   "RX_TIMING_CORRECTION");
    env.expect_reg(REG_RX_FIRST_PATH, {10'd0, 6'(expected.fp_fraction), 6'd0, 10'(expected.fp_tap)},
                   "RX_FIRST_PATH");
    env.expect_reg(REG_RX_CLOCK_RATE, 32'(expected.clock_integral), "RX_CLOCK_RATE");
    env.expect_reg(REG_RX_CARRIER_RATE, 32'(expected.carrier_rate), "RX_CARRIER_RATE");
    clear_irq();
    env.adc.mode = ADC_SILENT;
  endtask
endclass
