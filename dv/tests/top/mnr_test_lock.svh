// Loss of lock after the delimiter

class mnr_test_rx_slip extends mnr_test_sts_base;
  localparam int CODE_LENGTH = 31;
  localparam int PREAMBLE_SYMBOLS = 32;
  localparam int PAYLOAD_BYTES = 16;
  localparam int TAIL_SAMPLES = 4096;
  localparam int END_MARGIN_CLOCKS = 40000;
  localparam int ENABLE_HANDSHAKE_CLOCK = 5;
  localparam int STATUS_PAYLOAD_OK = 2;

  string place = "sequence";
  real turns = 0.5;
  int pulses = 1024;
  int offset = 2;
  string meet = "none";
  int meet_clocks = 0;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    longint error_units;
    void'($value$plusargs("place=%s", place));
    void'($value$plusargs("turns=%f", turns));
    void'($value$plusargs("pulses=%d", pulses));
    void'($value$plusargs("offset=%d", offset));
    void'($value$plusargs("meet=%s", meet));
    void'($value$plusargs("meet_clocks=%d", meet_clocks));
    if (!track_loops()) mnr_tb_log::fail("the loss of lock needs the tracking loops (+track=1)");
    env.calibrate_time(error_units);

    // Slip the frame, then receive a clean one
    slip_receive();
    clean_receive();
  endtask

  // Sample of the frame from which the carrier phase steps
  function longint slip_sample(mnr_model_pkg::mnr_model_frame frame);
    case (place)
      "sequence":
      return env.board.tx_model.sequence_start(
          frame
      ) + longint'(offset) * STS_PULSES_PER_BLOCK * STS_PULSE_SPACING;
      "header":
      return env.board.tx_model.header_start(
          frame
      ) + longint'(offset) * HEADER_PERIODS_PER_BIT * DATA_PERIOD_SAMPLES;
      "payload":
      return env.board.tx_model.payload_start(frame) + longint'(offset) * DATA_PERIOD_SAMPLES;
      default: mnr_tb_log::fail($sformatf("+place=%s is not sequence, header or payload", place));
    endcase
    return 0;
  endfunction

  task automatic slip_receive();
    logic [127:0] key = random_key();
    logic [95:0] nonce = random_nonce();
    logic [31:0] counter = $urandom();
    mnr_model_pkg::mnr_model_frame frame = sts_frame(
        CODE_LENGTH, PREAMBLE_SYMBOLS, pulses, PAYLOAD_BYTES, key, nonce, counter
    );
    mnr_model_pkg::mnr_model_rx_result expected;
    logic [TIME_WIDTH-1:0] tx_stamp;
    logic [31:0] start_counts[NUM_COUNTERS];
    logic [31:0] end_counts[NUM_COUNTERS];
    longint unsigned handshakes[$];
    logic [31:0] status;
    logic [31:0] irq;
    longint unsigned effect;
    longint unsigned rx_cycle;
    longint unsigned idle_cycle;
    longint delay;
    longint clocks;
    longint slip;
    int bursts;
    int reasons;
    bit idle;
    string moved;

    // Send the frame and step the carrier phase of its loopback from the slip on
    commit_key(key, nonce, counter, "transmit");
    send(frame, tx_stamp);
    commit_key(key, nonce, counter, "receive");
    delay = env.board.tx_model.frame_samples(frame) + 9000;
    env.adc.set_loopback(delay, LOOPBACK_GAIN);
    env.adc.set_offset(0.0, 8179, 0);
    env.adc.clear_spans();
    slip = slip_sample(frame);
    env.adc.add_phase_step(longint'(launch_index) + slip,
                           longint'(launch_index) + env.board.tx_model.frame_samples(frame
                           ) + TAIL_SAMPLES, turns);
    info($sformatf(
         "L %0d, N %0d, P %0d, LENGTH %0d, carrier phase steps by %0.3f turn from %s sample %0d",
         CODE_LENGTH,
         PREAMBLE_SYMBOLS,
         pulses,
         PAYLOAD_BYTES,
         turns,
         place,
         slip
         ));

    // Receive with the dump on, so that the DMA runs when the frame ends
    rx_config(1024, 4112, 1);
    frame.cfg.rx_delayed = 1'b1;
    frame.cfg.dump_enable = 1'b1;
    rx_cycle = rx_start_clock(frame, delay);
    clocks = arrival_clock(delay, env.board.tx_model.frame_samples(frame)) - longint'(rx_cycle);
    env.read_counters(start_counts);
    bursts = env.memory.write_bursts;
    start_rx_at(rx_cycle, effect);
    env.wait_idle(longint'(rx_cycle) + clocks + END_MARGIN_CLOCKS - longint'(env.sys.cycle), idle,
                  idle_cycle);
    if (!idle) begin
      error("the receive never ended");
      recover("slip");
      return;
    end
    info($sformatf(
         "receive ended in clock %0d, %0d clocks after the end of the frame",
         idle_cycle,
         longint'(idle_cycle) - longint'(rx_cycle) - clocks
         ));

    // Predict from the stream that was driven
    rf_handshakes(handshakes);
    expected = predict(frame, rx_cycle, clocks, handshakes);
    info($sformatf(
         "model: %0d losses of lock, %0d sequence records, %0d data records, header %s, %s",
         expected.lock_losses,
         expected.sequence_records,
         expected.data_records,
         string'(expected.header_done ? (expected.header_ok ? "good" : "bad") : "not decided"),
         string'(expected.tamper ? "TAMPER" : "no flag")
         ));

    // Report what the host sees of the end
    env.read(REG_IRQ_STATUS, irq);
    env.read(REG_RX_STATUS, status);
    moved_counters(start_counts, moved);
    info($sformatf(
         "IRQ_STATUS 0x%02h, RX_STATUS 0x%02h, %0d write bursts, counted:%s",
         irq,
         status,
         env.memory.write_bursts - bursts,
         moved
         ));

    // Every ended receive counts at most one reason and raises RX_DONE or ERROR
    env.read_counters(end_counts);
    reasons = 0;
    for (int counter_index = 0; counter_index < NUM_COUNTERS; counter_index++)
      if (counter_index != CNT_TAMPER && counter_index != CNT_UNVERIFIED &&
          counter_index != CNT_AGC_RESTART)
        reasons += int'(end_counts[counter_index] - start_counts[counter_index]);
    if (reasons > 1) error($sformatf("%0d reason counters counted", reasons));
    if (!irq[IRQ_RX_DONE] && !irq[IRQ_ERROR])
      error($sformatf("IRQ_STATUS 0x%02h without RX_DONE or ERROR", irq));
    clear_irq();
    env.adc.clear_spans();
    env.adc.mode = ADC_SILENT;
  endtask

  // A clean frame after the slip must be received whole
  task automatic clean_receive();
    logic [127:0] key = random_key();
    logic [95:0] nonce = random_nonce();
    logic [31:0] counter = $urandom();
    mnr_model_pkg::mnr_model_frame frame = sts_frame(
        CODE_LENGTH, PREAMBLE_SYMBOLS, pulses, PAYLOAD_BYTES, key, nonce, counter
    );
    logic [TIME_WIDTH-1:0] tx_stamp;
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    logic [31:0] status;
    logic [31:0] irq;
    longint unsigned effect;
    longint unsigned rx_cycle;
    longint delay;
    longint clocks;
    bit done;

    info("clean frame after the slip");
    commit_key(key, nonce, counter, "transmit");
    send(frame, tx_stamp);
    commit_key(key, nonce, counter, "receive");
    delay = env.board.tx_model.frame_samples(frame) + 9000;
    env.adc.set_loopback(delay, LOOPBACK_GAIN);
    env.adc.set_offset(0.0, 8179, 0);
    rx_config(1024, 4112, 0);
    foreach (frame.payload[n]) env.memory.write_byte(rx_buffer + 64'(n), ~frame.payload[n]);
    rx_cycle = rx_start_clock(frame, delay);
    clocks   = arrival_clock(delay, env.board.tx_model.frame_samples(frame)) - longint'(rx_cycle);
    env.read_counters(start_counts);
    start_rx_at(rx_cycle, effect);
    wait_rx_done(clocks + END_MARGIN_CLOCKS, done, irq);
    if (!done) begin
      error($sformatf("clean frame: RX_DONE not raised (IRQ_STATUS 0x%02h)", irq));
      recover("clean frame");
      return;
    end
    env.read(REG_RX_STATUS, status);
    info($sformatf("clean frame: RX_STATUS 0x%02h", status));
    if (!status[STATUS_VALID] || !status[STATUS_HEADER_OK] || !status[STATUS_PAYLOAD_OK] ||
        !status[STATUS_STS_CHECKED] || status[STATUS_TAMPER] || status[STATUS_UNVERIFIED])
      error($sformatf("clean frame: RX_STATUS 0x%02h, a whole clean frame expected", status));
    check_payload_bytes(frame, "clean frame");
    increments = '{default: 0};
    env.expect_counters(start_counts, increments, "clean frame");
    clear_irq();
    env.adc.mode = ADC_SILENT;
  endtask
endclass
