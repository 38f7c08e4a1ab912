// Random loopback frames

class mnr_test_random_settings;
  localparam int STS_PULSE_BLOCK = 128;

  rand int code_len;
  rand int pre_symbols;
  rand int sts_blocks;
  rand int payload_len;
  rand bit tx_delayed;
  rand int tx_wait_clocks;
  rand int tx_lane;
  rand int loop_extra_samples;
  rand int rx_lead_clocks;
  rand int p_ref;
  rand int rake_shift;
  rand bit rake_any;
  rand bit agc_enable;
  rand bit notch_enable;

  logic [127:0] key;
  logic [95:0] nonce;
  logic [31:0] counter;

  constraint code_c {
    code_len dist {
      31 := 2,
      127 := 2,
      [32 : 126] :/ 2
    };
  }
  constraint preamble_c {
    pre_symbols dist {
      [16 :  48] :/ 4,
      [49 : 200] :/ 1
    };
  }
  constraint sequence_c {
    sts_blocks dist {
      0 := 1,
      [1 : 2] :/ 2,
      [3 : 8] :/ 1
    };
  }
  constraint payload_c {
    payload_len dist {
      0 := 1,
      [1 : 16] :/ 3,
      [17 : 64] :/ 1
    };
  }
  constraint transmit_c {
    tx_wait_clocks inside {[1500 : 20000]};
    tx_lane inside {[0 : 2]};
  }
  constraint loop_c {loop_extra_samples inside {[0 : 3000]};}

  // A negative lead opens the receiver up to two symbols into the preamble
  constraint receive_c {rx_lead_clocks inside {[-(16 * code_len) / 3 : 2500]};}

  // The delimiter unit needs P_REF at most 8L - 62
  constraint reference_c {p_ref inside {[1 : 8 * code_len - 62]};}

  // Keep the weights well above zero when a payload is sent, so that its bytes are compared. A
  // RAKE_SHIFT of 7 or more clears every weight and gives a header error, and no payload is
  // demodulated.
  constraint rake_c {
    rake_any dist {
      0 := 4,
      1 := 1
    };
    rake_shift inside {[0 : 31]};
    (payload_len != 0) -> rake_shift inside {[0 : 2]};
    (!rake_any) -> rake_shift inside {[0 : 3]};
  }

  function void post_randomize();
    key = {$urandom(), $urandom(), $urandom(), $urandom()};
    nonce = {$urandom(), $urandom(), $urandom()};
    counter = $urandom();
  endfunction

  function int sts_pulses();
    return STS_PULSE_BLOCK * sts_blocks;
  endfunction

  function string describe();
    return $sformatf(
        "L %0d, N %0d, P %0d, LENGTH %0d, %s, loop +%0d samples, receive lead %0d clocks, P_REF %0d, RAKE_SHIFT %0d, AGC %0d, notches %0d, counter 0x%08h, key 0x%032h, nonce 0x%024h",
        code_len,
        pre_symbols,
        sts_pulses(),
        payload_len,
        tx_delayed ? $sformatf(
            "transmit after %0d clocks on lane %0d", tx_wait_clocks, tx_lane
        ) : "transmit at once",
        loop_extra_samples,
        rx_lead_clocks,
        p_ref,
        rake_shift,
        agc_enable,
        notch_enable,
        counter,
        key,
        nonce
    );
  endfunction
endclass

class mnr_test_random_frames extends mnr_test_sts_base;
  localparam int PAYLOAD_SHIFT_DEFAULT = 9;
  localparam logic [31:0] NOTCH_CONFIG_OFF = 32'h0000_8600;
  localparam logic [31:0] NOTCH_CONFIG_ON = 32'h0000_8603;
  localparam int NOTCH_FOUND_BIT = 31;
  localparam int STATUS_PAYLOAD_OK = 2;
  localparam longint START_MARGIN_CLOCKS = 300;

  // An AGC band that holds the gain, because the loopback level does not follow RF_GAIN
  localparam logic [31:0] AGC_CONFIG_HOLD = 32'h00FF_0408;
  localparam logic [31:0] AGC_LEVELS_HOLD = 32'hFFFF_0000;
  localparam logic [31:0] AGC_CONFIG_RESET = 32'h0008_0408;
  localparam logic [31:0] AGC_LEVELS_RESET = 32'h1000_0400;

  mnr_test_random_settings settings;
  int received;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
    settings = new();
  endfunction

  virtual task run();
    int frames = 3;
    int seed = 1;
    longint error_units;

    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("seed=%d", seed));
    settings.srandom(seed);
    env.calibrate_time(error_units);
    tracking_off();
    received = 0;
    for (int index = 0; index < frames; index++) begin
      if (!settings.randomize()) mnr_tb_log::fail("frame settings did not randomize");
      info($sformatf("frame %0d of %0d: %s", index, frames, settings.describe()));
      run_frame(index);
    end
    if (received == 0) error("the model received no frame, so no result was compared");
    info($sformatf("%0d of %0d frames received and compared", received, frames));
  endtask

  // Build the frame from the drawn settings
  function mnr_model_pkg::mnr_model_frame build_frame();
    mnr_model_pkg::mnr_model_frame frame = sts_frame(
        settings.code_len,
        settings.pre_symbols,
        settings.sts_pulses(),
        settings.payload_len,
        settings.key,
        settings.nonce,
        settings.counter
    );
    frame.cfg.p_ref = TAP_WIDTH'(settings.p_ref);
    frame.cfg.rake_shift = 5'(settings.rake_shift);
    frame.cfg.agc_enable = settings.agc_enable;
    if (settings.agc_enable) begin
      frame.cfg.agc_clip_level = 8'(AGC_CONFIG_HOLD[23:16]);
      frame.cfg.agc_low = AGC_LEVELS_HOLD[15:0];
      frame.cfg.agc_high = AGC_LEVELS_HOLD[31:16];
    end
    frame.cfg.notch_enable = settings.notch_enable ? 2'b11 : 2'b00;
    return frame;
  endfunction

  // Send the frame at once or at TX_TIME, and return its timestamp
  task automatic send_frame(mnr_model_pkg::mnr_model_frame frame, string what,
                            output logic [TIME_WIDTH-1:0] stamp);
    longint unsigned effect;
    logic [TIME_WIDTH-1:0] launch;
    logic [31:0] low;
    logic [31:0] high;

    // Keep TX_TIME on a sample. The transmit model keeps the low six bits, which the transmitter
    // clears, so an unaligned time would fail on TX_TS alone.
    frame.cfg.tx_delayed = settings.tx_delayed;
    if (settings.tx_delayed)
      frame.cfg.tx_time = mnr_model_pkg::mnr_model_math::time_add(
          env.time_at(
              env.sys.cycle + longint'(settings.tx_wait_clocks)
          ),
          longint'(UNITS_PER_SAMPLE) * longint'(settings.tx_lane)
      );
    env.set_op_ctrl(OP_DC_ENABLE | (settings.tx_delayed ? 32'h1 : 32'h0));
    env.load_frame(frame, 64'h1000);
    env.command(1 << CMD_TX_START, effect);
    launch = env.board.tx_model.launch_time(frame, env.time_at(effect));
    launch_index = 3 * env.cycle_at(launch) + (launch - env.time_at(env.cycle_at(launch))) / 64;
    info($sformatf(
         "%s: launch at sample %0d, %0d clocks after the command",
         what,
         launch_index,
         longint'(env.cycle_at(
             launch
         )) - longint'(effect)
         ));
    transmit(frame, effect, what);
    env.read(REG_TX_TS_LO, low);
    env.read(REG_TX_TS_HI, high);
    stamp = {high[7:0], low};
  endtask

  // Program the receive settings the draw changes
  task automatic receive_config(mnr_model_pkg::mnr_model_frame frame);
    logic [31:0] control;

    rx_config(1024, 4112, 1);
    env.write(REG_ACQ_CONFIG, {21'd0, frame.cfg.acq_shift, 2'd0, frame.cfg.acq_block});
    env.write(REG_P_REF, 32'(settings.p_ref));
    env.write(REG_RAKE_SHIFT, 32'(PAYLOAD_SHIFT_DEFAULT) << 8 | 32'(settings.rake_shift));
    env.write(REG_NOTCH_CONFIG, settings.notch_enable ? NOTCH_CONFIG_ON : NOTCH_CONFIG_OFF);
    env.write(REG_AGC_CONFIG, settings.agc_enable ? AGC_CONFIG_HOLD : AGC_CONFIG_RESET);
    env.write(REG_AGC_LEVELS, settings.agc_enable ? AGC_LEVELS_HOLD : AGC_LEVELS_RESET);
    env.read(REG_OP_CTRL, control);
    env.set_op_ctrl(control | (settings.agc_enable ? OP_AGC_ENABLE : 32'h0));
  endtask

  task automatic run_frame(int index);
    mnr_model_pkg::mnr_model_frame frame = build_frame();
    mnr_model_pkg::mnr_model_rx_result expected;
    logic [TIME_WIDTH-1:0] tx_stamp;
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    longint unsigned handshakes[$];
    longint unsigned effect;
    longint unsigned rx_cycle;
    longint arrival;
    longint delay;
    longint clocks;
    logic [31:0] irq;
    int requests;
    int bursts;
    bit done;
    string what = $sformatf("frame %0d", index);

    // Send under the drawn key
    commit_key(settings.key, settings.nonce, settings.counter, what);
    send_frame(frame, what, tx_stamp);
    env.expect_reg(REG_COUNTER, settings.counter + ((settings.sts_blocks != 0) ? 32'd32 : 32'd0),
                   $sformatf("%s: COUNTER after the transmission", what));
    commit_key(settings.key, settings.nonce, settings.counter, what);

    // Loop it back and open the receiver around the arrival
    delay = env.board.tx_model.frame_samples(frame) + 9000 + longint'(settings.loop_extra_samples);
    env.adc.set_loopback(delay, LOOPBACK_GAIN);
    env.adc.set_offset(0.0, 8179, 0);
    receive_config(frame);
    arrival  = arrival_clock(delay, 0);
    rx_cycle = longint'(arrival - longint'(settings.rx_lead_clocks));
    if (rx_cycle < env.sys.cycle + START_MARGIN_CLOCKS) begin
      rx_cycle = env.sys.cycle + START_MARGIN_CLOCKS;
      info($sformatf(
           "%s: receive start moved to %0d clocks before the arrival",
           what,
           arrival - longint'(rx_cycle)
           ));
    end
    clocks = arrival_clock(delay, env.board.tx_model.frame_samples(frame)) - longint'(rx_cycle);
    frame.cfg.rx_delayed = 1'b1;
    frame.cfg.dump_enable = 1'b1;
    env.read_counters(start_counts);
    bursts   = env.memory.write_bursts;
    requests = env.rf.requests.size();
    start_rx_at(rx_cycle, effect);
    info($sformatf(
         "%s: receive from clock %0d, frame arrives in clock %0d, delay %0d samples",
         what,
         rx_cycle,
         arrival,
         delay
         ));
    wait_rx_done(((clocks < receive_end_clocks(frame)) ? receive_end_clocks(frame) : clocks) + 40000,
                 done, irq);
    if (!done) begin
      error($sformatf("%s: RX_DONE not raised (IRQ_STATUS 0x%02h)", what, irq));
      recover(what);
      return;
    end

    // Predict from the driven stream with the settle of every RF handshake
    rf_handshakes(handshakes);
    expected = predict(frame, rx_cycle, clocks, handshakes);
    info($sformatf(
         "%s: model %s, detect frame %0d, %0d frames, header %s, sequence %s, %0d RF requests",
         what,
         string'(expected.confirmed ? "receives" : "misses"),
         expected.detect_frame,
         expected.frames,
         string'(expected.header_ok ? "good" : "bad"),
         string'(expected.sts_checked ? (expected.tamper ? "flagged" : "clean") : "not checked"),
         env.rf.requests.size() - requests
         ));
    if (settings.sts_blocks != 0) report_sequence(expected, what);

    // Compare every result with the model and the loop delay
    check_status(expected, what);
    if (expected.confirmed) begin
      received++;
      check_delay(expected, tx_stamp, delay, what);
      check_results(expected, what);
    end

    // Compare the payload only when the header came through as sent. Cleared weights give a
    // header error, so this guards only against a wrong header that passes its CRC.
    if (expected.header_ok && expected.header_fields == frame.cfg.tx_header)
      check_payload(frame, what);
    else if (expected.header_ok)
      info($sformatf(
           "%s: the model decodes header 0x%04h for the sent 0x%04h, so no payload is compared",
           what,
           expected.header_fields,
           frame.cfg.tx_header
           ));
    compare_dump(expected, what, bursts);
    check_notches(what);
    env.expect_reg(REG_COUNTER, settings.counter + ((settings.sts_blocks != 0) ? 32'd32 : 32'd0),
                   $sformatf("%s: COUNTER after the receive", what));

    // Compare the counters with the model's outcome
    increments = '{default: 0};
    increments[CNT_RX_TIMEOUT] = int'(expected.receive_timeout);
    increments[CNT_DELIM_TIMEOUT] = expected.delim_timeouts;

    // A frame counts one reason only, so a bad header hides a sequence flag
    increments[CNT_HEADER_ERROR] = expected.header_errors;
    increments[CNT_TAMPER] = int'(expected.tamper && expected.header_ok);
    increments[CNT_AGC_RESTART] = expected.agc_restarts;
    env.expect_counters(start_counts, increments, what);
    clear_irq();
    env.adc.mode = ADC_SILENT;
  endtask

  // Check RX_STATUS bit by bit, PAYLOAD_OK against the clean channel
  task automatic check_status(mnr_model_pkg::mnr_model_rx_result expected, string what);
    logic [31:0] status;
    logic [ 6:0] wanted;

    env.read(REG_RX_STATUS, status);
    wanted = '0;
    wanted[STATUS_VALID] = expected.confirmed;
    wanted[STATUS_HEADER_OK] = expected.header_ok;
    wanted[STATUS_PAYLOAD_OK] = expected.header_ok;
    wanted[STATUS_STS_CHECKED] = expected.sts_checked;
    wanted[STATUS_TAMPER] = expected.tamper;
    wanted[STATUS_TS_VALID] = expected.confirmed;
    if (status != 32'(wanted))
      error($sformatf("%s: RX_STATUS 0x%02h, expected 0x%02h", what, status, wanted));
  endtask

  // Receive minus transmit timestamp must equal the loop delay within one unit
  task automatic check_delay(mnr_model_pkg::mnr_model_rx_result expected,
                             logic [TIME_WIDTH-1:0] tx_stamp, longint delay, string what);
    logic [31:0] low;
    logic [31:0] high;
    longint difference;
    longint model_difference = longint'(mnr_pkg::time_diff(expected.timestamp, tx_stamp));

    env.read(REG_RX_TS_LO, low);
    env.read(REG_RX_TS_HI, high);
    difference = longint'(mnr_pkg::time_diff({high[7:0], low}, tx_stamp));
    info($sformatf(
         "%s: receive minus transmit %0d units, model %0d, delay %0d units",
         what,
         difference,
         model_difference,
         64 * delay
         ));
    if (difference < 64 * delay - 1 || difference > 64 * delay + 1)
      error($sformatf(
            "%s: receive minus transmit %0d units, expected %0d +/- 1", what, difference, 64 * delay
            ));
    if (model_difference < 64 * delay - 1 || model_difference > 64 * delay + 1)
      error($sformatf(
            "%s: the model's receive minus transmit is %0d units, expected %0d +/- 1",
            what,
            model_difference,
            64 * delay
            ));
  endtask

  // Compare the result registers the model predicts
  task automatic check_results(mnr_model_pkg::mnr_model_rx_result expected, string what);
    mnr_rx_result_t model = expected.registers();

    env.expect_reg(REG_RX_TS_LO, model.timestamp[31:0], $sformatf("%s: RX_TS_LO", what));
    env.expect_reg(REG_RX_TS_HI, 32'(model.timestamp[TIME_WIDTH-1:32]), $sformatf(
                   "%s: RX_TS_HI", what));
    env.expect_reg(REG_RX_FIRST_PATH, 32'(model.fp_tap) | 32'(model.fp_fraction) << 16, $sformatf(
                   "%s: RX_FIRST_PATH", what));
    env.expect_reg(REG_RX_PEAK_POWER, model.peak_power, $sformatf("%s: RX_PEAK_POWER", what));
    env.expect_reg(REG_RX_NOISE_POWER, model.noise_power, $sformatf("%s: RX_NOISE_POWER", what));
    env.expect_reg(REG_RX_FRAMES, 32'(model.frames), $sformatf("%s: RX_FRAMES", what));
    env.expect_reg(REG_RX_ANGLE, 32'(model.angle), $sformatf("%s: RX_ANGLE", what));
    env.expect_reg(REG_RX_CARRIER_RATE, model.carrier_rate, $sformatf("%s: RX_CARRIER_RATE", what));
    env.expect_reg(REG_RX_FP_POWER, model.fp_power, $sformatf("%s: RX_FP_POWER", what));
    env.expect_reg(REG_RX_FIT_RESIDUAL, model.fit_residual, $sformatf("%s: RX_FIT_RESIDUAL", what));
    env.expect_reg(REG_RX_TIMING_CORRECTION, 32'(expected.timing_correction), $sformatf(
                   "%s: RX_TIMING_CORRECTION", what));
    env.expect_reg(REG_RX_CLOCK_RATE, 32'(expected.clock_integral), $sformatf(
                   "%s: RX_CLOCK_RATE", what));
    if (expected.sts_checked) begin
      env.expect_reg(REG_RX_STS_FIRST_PATH, 32'(model.sts_tap), $sformatf(
                     "%s: RX_STS_FIRST_PATH", what));
      env.expect_reg(REG_RX_STS_POWER, model.sts_power, $sformatf("%s: RX_STS_POWER", what));
    end
    if (expected.header_ok)
      env.expect_reg(REG_RX_HEADER, 32'(model.header), $sformatf("%s: RX_HEADER", what));
  endtask

  // The sent bytes must arrive in the receive buffer
  task automatic check_payload(mnr_model_pkg::mnr_model_frame frame, string what);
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
  endtask

  // A clean frame must not trigger a notch
  task automatic check_notches(string what);
    logic [31:0] value;

    for (int notch = 0; notch < NUM_ANTENNAS * NOTCHES_PER_ANTENNA; notch++) begin
      env.read(REG_NOTCH_STATUS0 + 12'(4 * notch), value);
      if (value[NOTCH_FOUND_BIT])
        error($sformatf("%s: NOTCH_STATUS%0d reads 0x%08h, a notch found a tone", what, notch, value
              ));
    end
  endtask
endclass
