// Random ranging rounds

class mnr_test_random_round_settings;
  localparam int ACQ_BLOCK_SYMBOLS = 8;

  // Bound on the air samples of the messages of a round, which keeps a seed's run time near 90 s
  localparam int ROUND_SAMPLES_MAX = 240000;
  localparam int HEADER_SAMPLES = 32768;
  localparam int SEQUENCE_BLOCK_SAMPLES = 16384;
  localparam int DATA_PERIOD_SAMPLES = 128;

  rand bit initiator_unit;
  rand bit double_sided;
  rand int code_len;
  rand int pre_symbols;
  rand int sts_blocks;
  rand int payload_len;
  rand int reply_extra_samples;
  rand int first_lead_eighths;
  rand int round_lead_eighths;
  rand int first_window;
  rand int round_window;
  rand int delim_extra;
  rand int tx_delay[2];
  rand int rx_delay[2];
  rand int distance_samples;
  rand bit fractional;
  rand int ppm[2];
  rand int skew_ps;
  rand int p_ref;
  rand bit agc_enable;
  rand bit notch_enable;
  rand bit track_enable;

  constraint code_c {
    code_len dist {
      31 := 3,
      [32 : 126] :/ 3,
      127 := 1
    };
  }

  // A 16-symbol preamble leaves the loops unsettled, a known limit of the design
  constraint preamble_c {pre_symbols inside {[24 : 64]};}
  constraint sequence_c {
    sts_blocks dist {
      0 := 2,
      1 := 2,
      2 := 1
    };
  }
  constraint payload_c {payload_len inside {[0 : 6]};}
  constraint reply_c {reply_extra_samples inside {[6000 : 12000]};}
  constraint length_c {
    (double_sided ? 3 : 2) * (8 * code_len * (pre_symbols + 12) + SEQUENCE_BLOCK_SAMPLES *
        sts_blocks + HEADER_SAMPLES + 2 * DATA_PERIOD_SAMPLES * (8 * payload_len + 22) +
        reply_extra_samples) <= ROUND_SAMPLES_MAX;
  }

  // Open every window between a quarter symbol and two symbols before the preamble arrives, so
  // that the preamble fills the first acquisition block from its first frames on
  constraint lead_c {
    first_lead_eighths inside {[2 : 16]};
    round_lead_eighths inside {[2 : 16]};
  }
  constraint window_c {
    first_window inside {[ACQ_BLOCK_SYMBOLS + 8 : 48]};
    round_window inside {[ACQ_BLOCK_SYMBOLS + 8 : 48]};
    delim_extra inside {[12 : 48]};
  }
  constraint delay_c {
    foreach (tx_delay[index]) tx_delay[index] inside {[0 : 4095]};
    foreach (rx_delay[index]) rx_delay[index] inside {[0 : 4095]};
  }
  constraint distance_c {distance_samples inside {[80 : 300]};}

  // Each clock within 20 ppm keeps the difference within the specification's 40 ppm
  constraint clock_c {
    foreach (ppm[index])
    ppm[index] dist {
      0 := 1,
      [-20 : 20] :/ 3
    };
    skew_ps inside {[0 : 1000]};
  }
  constraint reference_c {p_ref inside {[8 : 8 * code_len - 62]};}
  constraint track_c {
    track_enable dist {
      1 := 3,
      0 := 1
    };
  }

  function string describe();
    return $sformatf(
        "%s, initiator %s, L %0d, N %0d, P %0d, LENGTH %0d, reply +%0d samples, leads %0d/8 and %0d/8 symbols, windows %0d and %0d, delimiter limit N + %0d, P_REF %0d, AGC %0d, notches %0d, loops %0d",
        double_sided ? "double-sided" : "single-sided",
        initiator_unit ? "peer" : "env",
        code_len,
        pre_symbols,
        128 * sts_blocks,
        payload_len,
        reply_extra_samples,
        first_lead_eighths,
        round_lead_eighths,
        first_window,
        round_window,
        delim_extra,
        p_ref,
        agc_enable,
        notch_enable,
        track_enable
    );
  endfunction
endclass

class mnr_test_random_rounds extends mnr_test_round_base;
  localparam int ACQ_SHIFT_LONG = 6;
  localparam int LONG_CODE = 64;
  localparam logic [31:0] NOTCH_CONFIG_OFF = 32'h0000_8600;
  localparam logic [31:0] NOTCH_CONFIG_ON = 32'h0000_8603;
  localparam logic [31:0] TRACK_ON = 32'h8E06_0804;
  localparam logic [31:0] AGC_CONFIG_HOLD = 32'h00FF_0408;
  localparam logic [31:0] AGC_LEVELS_HOLD = 32'hFFFF_0000;
  localparam logic [31:0] AGC_CONFIG_RESET = 32'h0008_0408;
  localparam logic [31:0] AGC_LEVELS_RESET = 32'h1000_0400;
  localparam int START_MARGIN_CLOCKS = 3000;

  mnr_test_random_round_settings settings;
  longint unsigned receive_cycle[2][ROUND_MESSAGES_MAX];
  mnr_model_pkg::mnr_model_rx_result last_expected[2];

  function new(string name, mnr_tb_env env);
    super.new(name, env);
    settings = new();
  endfunction

  virtual task run();
    int rounds = 1;
    int seed = 1;

    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("seed=%d", seed));
    settings.srandom(seed);
    for (int round = 0; round < rounds; round++) begin
      if (!settings.randomize()) mnr_tb_log::fail("round settings did not randomize");
      random_round($sformatf("round %0d", round));
    end
  endtask

  // Move both clocks to the drawn offsets, the peer's edges later by the skew
  task automatic set_clocks(string what);
    env.wait_clocks(1);
    for (int index = 0; index < 2; index++)
      mnr_tb_channel::retime(index, real'(settings.ppm[index]),
                             (index == 1) ? real'(settings.skew_ps) : 0.0, real'($time));
    env.wait_clocks(4);
    info($sformatf(
         "%s: clocks at %0d and %0d ppm, peer skewed by %0d ps",
         what,
         settings.ppm[0],
         settings.ppm[1],
         settings.skew_ps
         ));
  endtask

  // Take the frame, delays and windows of the round from the draw
  function void plan_random();
    longint frame_samples;
    longint symbol_units;
    longint flight_units;

    code_len = settings.code_len;
    pre_symbols = settings.pre_symbols;
    sts_pulses = 128 * settings.sts_blocks;
    payload_len = settings.payload_len;
    double_sided = settings.double_sided;
    fractional = settings.fractional;
    initiator_unit = int'(settings.initiator_unit);
    loops_off = 0;
    delim_limit = settings.pre_symbols + settings.delim_extra;
    distance = real'(settings.distance_samples);
    if (fractional) distance += real'($urandom()) / 2.0 ** 32;
    plan_round();
    for (int index = 0; index < 2; index++) begin
      tx_delay[index] = settings.tx_delay[index];
      rx_delay[index] = settings.rx_delay[index];
    end

    // Open each later window a drawn lead before the preamble reaches the receiver. The
    // preamble comes two flights and three antenna delays after TS + ROUND_REPLY_DELAY minus the
    // preamble and delimiter.
    frame_samples = env.board.tx_model.frame_samples(base_frame);
    symbol_units = longint'(UNITS_PER_SAMPLE) * 8 * code_len;
    flight_units = longint'(real'(UNITS_PER_SAMPLE) * distance);
    reply_delay = longint'(UNITS_PER_SAMPLE) * (frame_samples + settings.reply_extra_samples);
    window_delay = reply_delay - symbol_units * (pre_symbols + DELIM_SYMBOLS) + 2 * flight_units -
        longint'(tx_delay[0] + tx_delay[1] + (rx_delay[0] + rx_delay[1]) / 2) -
        symbol_units * settings.round_lead_eighths / 8;
  endfunction

  // Receive settings of one end, in the registers and in the model's frame
  task automatic receive_settings(int index);
    mnr_tb_env target = side(index);
    logic [31:0] control = 32'h10 | ((index == 0) ? 32'h1 : 32'h2);

    target.write(REG_P_REF, 32'(settings.p_ref));
    target.write(REG_NOTCH_CONFIG, settings.notch_enable ? NOTCH_CONFIG_ON : NOTCH_CONFIG_OFF);
    target.write(REG_AGC_CONFIG, settings.agc_enable ? AGC_CONFIG_HOLD : AGC_CONFIG_RESET);
    target.write(REG_AGC_LEVELS, settings.agc_enable ? AGC_LEVELS_HOLD : AGC_LEVELS_RESET);
    target.write(REG_TRACK_CONFIG, settings.track_enable ? TRACK_ON : TRACK_OFF);
    target.write(REG_ACQ_CONFIG, {21'd0, base_frame.cfg.acq_shift, 2'd0, base_frame.cfg.acq_block});
    target.write(REG_RX_WINDOW, 32'(settings.first_window));
    target.write(REG_ROUND_RX_WINDOW, 32'(settings.round_window));
    target.set_op_ctrl(control | (settings.agc_enable ? 32'h40 : 32'h0));
  endtask

  // Receiver's view of message m of the round
  function mnr_model_pkg::mnr_model_frame receive_frame(int index, int message);
    mnr_model_pkg::mnr_model_frame frame = message_frame(1 - index, message);
    frame.cfg.rx_window = 16'((message == 0) ? settings.first_window : settings.round_window);
    frame.cfg.rx_delim_limit = SYMBOL_COUNT_WIDTH'(delim_limit);
    frame.cfg.rx_ant_delay = 16'(rx_delay[index]);
    frame.cfg.track_enable = settings.track_enable;
    return frame;
  endfunction

  // Launch the poll at a drawn lane, and open the responder's first window the drawn lead before
  // the poll reaches it
  task automatic schedule_first();
    mnr_tb_env initiator = side(0);
    mnr_tb_env responder = side(1);
    logic [TIME_WIDTH-1:0] launch;
    logic [TIME_WIDTH-1:0] start;
    real arrival_ps;
    real arrival_units;
    longint lane_units;
    longint unsigned launch_cycle;
    longint unsigned cycle;

    lane_units = longint'(UNITS_PER_SAMPLE) * longint'($urandom_range(0, NUM_LANES - 1));
    launch_cycle = initiator.sys.cycle + START_MARGIN_CLOCKS;
    launch = mnr_model_pkg::mnr_model_math::time_add(initiator.time_at(launch_cycle), lane_units);
    base_frame.cfg.tx_delayed = 1'b1;
    base_frame.cfg.tx_time = launch;
    initiator.write(REG_TX_TIME_LO, launch[31:0]);
    initiator.write(REG_TX_TIME_HI, 32'(launch[TIME_WIDTH-1:32]));

    // The launch sample and the first pulse's peak differ by the pulse delay, which the lead
    // absorbs
    arrival_ps = port_time_ps(0, launch) + mnr_tb_channel::NOMINAL_PERIOD_PS / 3.0 * distance;
    arrival_units = units_at_ps(1, arrival_ps) -
        real'(UNITS_PER_SAMPLE * 8 * code_len * settings.first_lead_eighths) / 8.0;
    cycle = responder.zero_cycle + longint'($floor(arrival_units / real'(UNITS_PER_CLOCK)));
    start = responder.time_at(cycle);
    receive_cycle[1][0] = cycle;
    responder.write(REG_RX_TIME_LO, start[31:0]);
    responder.write(REG_RX_TIME_HI, 32'(start[TIME_WIDTH-1:32]));
    info($sformatf(
         "poll launched at 0x%010h, the responder's window opens in its clock %0d", launch, cycle));
  endtask

  // The model's receive on one end, from the clock the receiver is enabled
  function mnr_model_pkg::mnr_model_rx_result predict_at(int index, int message);
    mnr_tb_env target = side(index);
    mnr_model_pkg::mnr_model_frame frame = receive_frame(index, message);
    mnr_model_pkg::mnr_model_rx model = new(frame);
    longint unsigned first_cycle = receive_cycle[index][message] + FRONT_ENABLE_LAG_CLOCKS;
    longint search_symbols = longint'(frame.cfg.rx_window) + longint'(delim_limit) + TAIL_SYMBOLS;
    longint frame_length = env.board.tx_model.frame_samples(frame) / NUM_LANES;
    longint clocks = symbol_clocks(frame, search_symbols) + frame_length;

    // Stop short of the present, because the channel needs recorded DAC samples
    if (first_cycle + longint'(clocks) + 40 > target.sys.cycle)
      clocks = longint'(target.sys.cycle) - longint'(first_cycle) - 40;
    model.detect_latency_clocks = detect_latency();
    for (longint clock = 0; clock < clocks && !model.finished(); clock++) begin
      mnr_model_pkg::mnr_model_adc_clock_t entry;
      longint unsigned cycle = first_cycle + longint'(clock);
      bit valid = 1'b1;
      foreach (target.rf.requests[request])
      if (cycle > target.rf.requests[request].cycle &&
          cycle <= target.rf.requests[request].cycle + longint'(frame.cfg.rf_settle))
        valid = 1'b0;
      entry.time_base = target.time_at(cycle);
      entry.sample = target.adc.samples_at(cycle);
      model.push_clock(entry, valid);
    end
    return model.result;
  endfunction

  // Compare every received record with the model, message by message
  task automatic compare_receives(mnr_test_record_t records[2][ROUND_MESSAGES_MAX], string what);
    for (int message = 0; message < messages(); message++) begin
      int receiver = sends(0, message) ? 1 : 0;
      string end_name = $sformatf(
          "%s, %s, message %0d", what, (receiver == 0) ? "initiator" : "responder", message
      );
      mnr_model_pkg::mnr_model_rx_result expected;
      mnr_test_record_t record = records[receiver][message];
      logic [15:8] flags;

      // Later windows open in the first clock at or past TS + ROUND_RX_DELAY
      if (message > 0) begin
        logic [TIME_WIDTH-1:0] window_start = mnr_model_pkg::mnr_model_math::time_add(
            records[receiver][message-1].stamp, window_delay
        );
        longint unsigned first = side(receiver).cycle_at(window_start);
        if (side(receiver).time_at(first) != window_start) first++;
        receive_cycle[receiver][message] = first;
      end
      expected = predict_at(receiver, message);
      last_expected[receiver] = expected;
      info($sformatf(
           "%s: model %s, detect frame %0d, last delimiter %0d, %0d frames, header %s, stamp 0x%010h",
           end_name,
           string'(expected.confirmed ? "receives" : "misses"),
           expected.detect_frame,
           expected.last_delim_frame,
           expected.frames,
           string'(expected.header_ok ? "good" : "bad"),
           expected.timestamp
           ));

      // Flags, stamp, quality, angle and first-path tap. UNVERIFIED is not predicted here.
      flags = expected.record_flags();
      flags[8+mnr_model_pkg::mnr_model_rx_result::RECORD_UNVERIFIED] = 1'b0;
      if (record.flags[15:8] != flags)
        error($sformatf("%s: record flags 0x%02h, model 0x%02h", end_name, record.flags[15:8], flags
              ));
      if (!expected.confirmed) continue;
      if (record.stamp != expected.timestamp)
        error($sformatf(
              "%s: record stamp 0x%010h, model 0x%010h", end_name, record.stamp, expected.timestamp
              ));
      if (record.quality != expected.fp_power)
        error($sformatf(
              "%s: record quality 0x%08h, model 0x%08h", end_name, record.quality, expected.fp_power
              ));
      if (record.angle[15:0] != 16'(expected.angle) ||
          record.angle[25:16] != TAP_WIDTH'(expected.fp_tap))
        error($sformatf(
              "%s: record word 3 0x%08h, model angle 0x%04h and tap %0d",
              end_name,
              record.angle,
              16'(expected.angle),
              expected.fp_tap
              ));
    end
  endtask

  // The result registers hold the last receive of each end
  task automatic compare_results(string what);
    for (int index = 0; index < 2; index++) begin
      mnr_tb_env target = side(index);
      mnr_model_pkg::mnr_model_rx_result expected = last_expected[index];
      mnr_rx_result_t model = expected.registers();
      string end_name = $sformatf("%s, %s", what, (index == 0) ? "initiator" : "responder");
      logic [31:0] status;

      target.read(REG_RX_STATUS, status);
      if (status[5:0] != {
            1'b0, expected.tamper, expected.sts_checked, expected.header_ok, expected.header_ok,
            expected.confirmed
          })
        error($sformatf("%s: RX_STATUS 0x%02h against the model", end_name, status));
      if (!expected.confirmed) continue;
      target.expect_reg(REG_RX_TS_LO, model.timestamp[31:0], $sformatf("%s: RX_TS_LO", end_name));
      target.expect_reg(REG_RX_TS_HI, 32'(model.timestamp[TIME_WIDTH-1:32]), $sformatf(
                        "%s: RX_TS_HI", end_name));
      target.expect_reg(REG_RX_FIRST_PATH, 32'(model.fp_tap) | 32'(model.fp_fraction) << 16,
                        $sformatf("%s: RX_FIRST_PATH", end_name));
      target.expect_reg(REG_RX_PEAK_POWER, model.peak_power, $sformatf("%s: RX_PEAK_POWER", end_name
                        ));
      target.expect_reg(REG_RX_NOISE_POWER, model.noise_power, $sformatf(
                        "%s: RX_NOISE_POWER", end_name));
      target.expect_reg(REG_RX_FRAMES, 32'(model.frames), $sformatf("%s: RX_FRAMES", end_name));
      target.expect_reg(REG_RX_ANGLE, 32'(model.angle), $sformatf("%s: RX_ANGLE", end_name));
      target.expect_reg(REG_RX_CARRIER_RATE, model.carrier_rate, $sformatf(
                        "%s: RX_CARRIER_RATE", end_name));
      target.expect_reg(REG_RX_FP_POWER, model.fp_power, $sformatf("%s: RX_FP_POWER", end_name));
      target.expect_reg(REG_RX_FIT_RESIDUAL, model.fit_residual, $sformatf(
                        "%s: RX_FIT_RESIDUAL", end_name));
      target.expect_reg(REG_RX_TIMING_CORRECTION, 32'(expected.timing_correction), $sformatf(
                        "%s: RX_TIMING_CORRECTION", end_name));
      target.expect_reg(REG_RX_CLOCK_RATE, 32'(expected.clock_integral), $sformatf(
                        "%s: RX_CLOCK_RATE", end_name));
      if (expected.sts_checked) begin
        target.expect_reg(REG_RX_STS_FIRST_PATH, 32'(model.sts_tap), $sformatf(
                          "%s: RX_STS_FIRST_PATH", end_name));
        target.expect_reg(REG_RX_STS_POWER, model.sts_power, $sformatf("%s: RX_STS_POWER", end_name
                          ));
      end
      if (expected.header_ok)
        target.expect_reg(REG_RX_HEADER, 32'(model.header), $sformatf("%s: RX_HEADER", end_name));
    end
  endtask

  task automatic random_round(string what);
    logic [31:0] start_counts[2][NUM_COUNTERS];
    logic [31:0] counters[2];
    logic [31:0] irq[2];
    mnr_test_record_t records[2][ROUND_MESSAGES_MAX];
    longint unsigned start_cycle;

    // Clocks, channel and keys
    info($sformatf("%s: %s", what, settings.describe()));
    set_clocks(what);
    connect();
    if (settings.sts_blocks != 0) commit_keys($urandom());
    plan_random();
    if (code_len > LONG_CODE) base_frame.cfg.acq_shift = 3'(ACQ_SHIFT_LONG);
    base_frame.cfg.p_ref = TAP_WIDTH'(settings.p_ref);
    base_frame.cfg.notch_enable = settings.notch_enable ? 2'b11 : 2'b00;
    base_frame.cfg.agc_enable = settings.agc_enable;
    if (settings.agc_enable) begin
      base_frame.cfg.agc_clip_level = 8'(AGC_CONFIG_HOLD[23:16]);
      base_frame.cfg.agc_low = AGC_LEVELS_HOLD[15:0];
      base_frame.cfg.agc_high = AGC_LEVELS_HOLD[31:16];
    end
    info($sformatf(
         "%s: distance %.4f samples, reply %0d units, ROUND_RX_DELAY %0d units",
         what,
         distance,
         reply_delay,
         window_delay
         ));
    info($sformatf(
         "%s: antenna delays TX %0d and %0d, RX %0d and %0d units",
         what,
         tx_delay[0],
         tx_delay[1],
         rx_delay[0],
         rx_delay[1]
         ));

    // Load both ends, then time message 0 on both
    configure(0);
    configure(1);
    receive_settings(0);
    receive_settings(1);
    set_channel();
    for (int index = 0; index < 2; index++) begin
      mnr_tb_env target = side(index);
      target.read_counters(start_counts[index]);
      target.read(REG_COUNTER, counters[index]);
      round_base[index] = counters[index];
      target.dac.clear();
    end
    schedule_first();

    // Run the round and check both ends
    run_both(round_clocks(), irq, start_cycle);
    if (!irq[0][IRQ_ROUND_DONE] || !irq[1][IRQ_ROUND_DONE]) begin
      error($sformatf("%s: ROUND_DONE missing (IRQ_STATUS 0x%02h and 0x%02h)", what, irq[0], irq[1]
            ));
      recover_both(what);
      return;
    end
    env.wait_clocks(20);
    check_round(-1, irq, start_cycle, start_counts, counters, what);
    for (int index = 0; index < 2; index++)
      for (int message = 0; message < ROUND_MESSAGES_MAX; message++)
        read_record(index, message, records[index][message]);
    compare_receives(records, what);
    compare_results(what);
    recover_both(what);
    env.adc.mode  = ADC_SILENT;
    peer.adc.mode = ADC_SILENT;
  endtask
endclass
