// Loss of lock after the delimiter

class mnr_test_rx_slip extends mnr_test_sts_base;
  localparam int CODE_LENGTH = 31;
  localparam int PREAMBLE_SYMBOLS = 32;
  localparam int TAIL_SAMPLES = 4096;
  localparam int END_MARGIN_CLOCKS = 40000;
  localparam int END_BOUND_CLOCKS = 200;
  localparam int STATUS_PAYLOAD_OK = 2;
  localparam int STATUS_LOCK_LOST = 7;
  localparam int SWEEP_BEFORE = 4;
  localparam int SWEEP_AFTER = 2;
  localparam int DATA_RECORD_PERIODS = 8;
  localparam int SLIP_WINDOW = 64;
  localparam real CARRIER_HZ = 8.0e9;
  localparam real SAMPLE_HZ = 998.4e6;

  typedef enum int {
    OUTCOME_DROPPED,
    OUTCOME_ABORT_WITH_LOSS,
    OUTCOME_LOSS_ENDS,
    OUTCOME_OTHER
  } outcome_e;

  string place = "sequence";
  real turns = 0.5;
  real step_ppm = 0.0;
  int pulses = 1024;
  int length = 16;
  int offset = 1;
  string meet = "none";

  // Clocks from the receive start to the rise of the interrupt pin on ERROR in the first receive
  longint error_rise;

  // The slipped frame, sent once and played back for every receive with a delay of whole clocks
  mnr_model_pkg::mnr_model_frame frame;
  logic [127:0] key;
  logic [95:0] nonce;
  logic [31:0] counter;
  longint base_delay;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    logic [TIME_WIDTH-1:0] tx_stamp;
    outcome_e outcome;
    longint error_units;
    void'($value$plusargs("place=%s", place));
    void'($value$plusargs("turns=%f", turns));
    void'($value$plusargs("step_ppm=%f", step_ppm));
    void'($value$plusargs("pulses=%d", pulses));
    void'($value$plusargs("length=%d", length));
    void'($value$plusargs("offset=%d", offset));
    void'($value$plusargs("meet=%s", meet));
    if (!track_loops()) mnr_tb_log::fail("the loss of lock needs the tracking loops (+track=1)");
    if (meet != "none" && meet != "abort")
      mnr_tb_log::fail($sformatf("+meet=%s is not none or abort", meet));
    env.calibrate_time(error_units);

    // Send the frame once
    key = random_key();
    nonce = random_nonce();
    counter = $urandom();
    frame = sts_frame(CODE_LENGTH, PREAMBLE_SYMBOLS, pulses, length, key, nonce, counter);
    commit_key(key, nonce, counter, "transmit");
    send(frame, tx_stamp);
    base_delay = env.board.tx_model.frame_samples(frame) + 9000;

    // Slip it, meet its loss with an abort if asked, then receive a clean frame
    error_rise = -1;
    slip_receive(-1, outcome);
    if (meet == "abort") abort_sweep();
    clean_receive();
  endtask

  // Loopback delay that plays the sent frame again from a clock ahead, on the same lane phase
  function longint next_delay();
    longint earliest = 3 * (longint'(env.sys.cycle) + 1000) - longint'(launch_index);
    if (earliest <= base_delay) return base_delay;
    return base_delay + 3 * ((earliest - base_delay + 2) / 3);
  endfunction

  // Sample of the frame from which the carrier steps
  function longint slip_sample();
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
      return env.board.tx_model.payload_start(
          frame
      ) + longint'(offset) * DATA_RECORD_PERIODS * DATA_PERIOD_SAMPLES;
      default: mnr_tb_log::fail($sformatf("+place=%s is not sequence, header or payload", place));
    endcase
    return 0;
  endfunction

  // Receive a slipped frame. With abort_clocks zero or more, an ABORT takes effect that many
  // clocks after the receive start clock.
  task automatic slip_receive(longint abort_clocks, output outcome_e outcome);
    mnr_model_pkg::mnr_model_rx_result expected;
    logic [31:0] start_counts[NUM_COUNTERS];
    logic [31:0] end_counts[NUM_COUNTERS];
    longint unsigned handshakes[$];
    logic [31:0] status;
    logic [31:0] irq;
    longint unsigned effect;
    longint unsigned rx_cycle;
    longint unsigned idle_cycle;
    longint unsigned abort_cycle;
    longint delay;
    longint clocks;
    longint slip;
    int bursts;
    bit idle;
    string moved;
    string what = (abort_clocks < 0) ? "slip" : $sformatf("abort %0d", abort_clocks);

    // Play the frame back with its carrier stepped from the slip on
    outcome = OUTCOME_OTHER;
    commit_key(key, nonce, counter, "receive");
    delay = next_delay();
    env.adc.set_loopback(delay, LOOPBACK_GAIN);
    env.adc.set_offset(0.0, 8179, 0);
    env.adc.clear_spans();
    slip = slip_sample();
    env.adc.add_phase_step(longint'(launch_index) + slip,
                           longint'(launch_index) + env.board.tx_model.frame_samples(frame
                           ) + TAIL_SAMPLES, turns, step_ppm * 1.0e-6 * CARRIER_HZ / SAMPLE_HZ);
    info($sformatf(
         "%s: L %0d, N %0d, P %0d, LENGTH %0d, carrier steps by %0.3f turn and %0.1f ppm from %s sample %0d",
         what,
         CODE_LENGTH,
         PREAMBLE_SYMBOLS,
         pulses,
         length,
         turns,
         step_ppm,
         place,
         slip
         ));

    // Receive with the dump on, so that the DMA would run at the end of a whole frame. The window
    // closes before the header, so that a loss there ends the receive instead of returning it to
    // acquisition.
    rx_config(SLIP_WINDOW, 4112, 1);
    frame.cfg.rx_window = 16'(SLIP_WINDOW);
    frame.cfg.rx_delayed = 1'b1;
    frame.cfg.dump_enable = 1'b1;
    rx_cycle = rx_start_clock(frame, delay);
    clocks = arrival_clock(delay, env.board.tx_model.frame_samples(frame)) - longint'(rx_cycle);
    clear_irq();
    env.write(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);
    env.read_counters(start_counts);
    bursts = env.memory.write_bursts;
    mnr_tb_track_log::clear();
    start_rx_at(rx_cycle, effect);
    fork
      watch_irq();
    join_none
    if (abort_clocks >= 0) begin
      timed_command(1 << CMD_ABORT, rx_cycle + longint'(abort_clocks), abort_cycle);
      info($sformatf(
           "%s: ABORT in clock %0d, %0d after the receive start",
           what,
           abort_cycle,
           longint'(abort_cycle) - longint'(rx_cycle)
           ));
    end
    env.wait_idle(longint'(rx_cycle) + clocks + END_MARGIN_CLOCKS - longint'(env.sys.cycle), idle,
                  idle_cycle);
    env.write(REG_IRQ_ENABLE, 32'h0);
    if (!idle) begin
      error($sformatf("%s: the receive never ended", what));
      recover(what);
      return;
    end

    // Predict from the stream that was driven
    rf_handshakes(handshakes);
    expected = predict(frame, rx_cycle, clocks, handshakes);
    info($sformatf(
         "%s: model %0d losses of lock, %0d sequence and %0d data records, header %s, %s",
         what,
         expected.lock_losses,
         expected.sequence_records,
         expected.data_records,
         string'(expected.header_done ? (expected.header_ok ? "good" : "bad") : "not decided"),
         string'(expected.tamper ? "TAMPER" : "no flag")
         ));
    info($sformatf(
         "%s: receive ended %0d clocks after the receive start, ERROR pin rose %0d clocks after it",
         what,
         longint'(idle_cycle) - longint'(rx_cycle),
         (irq_rise == 0) ? -1 : longint'(irq_rise) - longint'(rx_cycle)
         ));
    if (abort_clocks < 0 && irq_rise != 0) error_rise = longint'(irq_rise) - longint'(rx_cycle);

    // Report what the host sees of the end
    env.read(REG_IRQ_STATUS, irq);
    env.read(REG_RX_STATUS, status);
    moved_counters(start_counts, moved);
    info($sformatf(
         "%s: IRQ_STATUS 0x%02h, RX_STATUS 0x%02h, %0d write bursts, counted:%s",
         what,
         irq,
         status,
         env.memory.write_bursts - bursts,
         moved
         ));
    env.read_counters(end_counts);
    env.expect_reg(REG_COUNTER, counter + 32, $sformatf("%s: COUNTER after the receive", what));
    if (abort_clocks >= 0) outcome = classify(status, start_counts, end_counts);
    else if (place == "payload") check_payload_loss(expected, status, irq, start_counts, bursts);
    else begin
      if (expected.lock_report_clock < 0)
        error($sformatf("%s: the model loses no lock after the delimiter on this stimulus", what));
      compare_losses(expected, idle_cycle, arrival_clock(
                     delay, env.board.tx_model.header_start(frame)), what);
      check_against_model(expected, status, irq, start_counts, bursts, what);
    end
    clear_irq();
    env.adc.clear_spans();
    env.adc.mode = ADC_SILENT;
  endtask

  // Compare the clocks of trk_ctl_lock_lost with the model's, both counted from the acquisition
  // load, and bound the end of the receive after the last loss
  task automatic compare_losses(mnr_model_pkg::mnr_model_rx_result expected,
                                longint unsigned idle_cycle, longint sequence_end, string what);
    longint bound;
    string seen = "";
    string predicted = "";
    longint offset;
    bit same;
    if (mnr_tb_track_log::loads.size() == 0 || expected.load_clocks.size() == 0) begin
      error($sformatf("%s: no acquisition load to count the losses of lock from", what));
      return;
    end
    offset = longint'(mnr_tb_track_log::loads[0].cycle) - expected.load_clocks[0];
    same   = mnr_tb_track_log::lock_losses.size() == expected.lock_loss_clocks.size();
    foreach (mnr_tb_track_log::lock_losses[n]) begin
      longint clock = longint'(mnr_tb_track_log::lock_losses[n]) - offset;
      seen = {seen, $sformatf(" %0d", clock)};
      if (n < expected.lock_loss_clocks.size() && clock != expected.lock_loss_clocks[n]) same = 0;
    end
    foreach (expected.lock_loss_clocks[n])
      predicted = {predicted, $sformatf(" %0d", expected.lock_loss_clocks[n])};
    info($sformatf(
         "%s: losses of lock in clocks%s, model%s",
         what,
         (seen == "") ? " none" : seen,
         (predicted == "") ? " none" : predicted
         ));
    if (!same) error($sformatf("%s: the losses of lock differ from the model", what));
    if (mnr_tb_track_log::lock_losses.size() == 0) return;

    // A loss in the sequence waits for the timestamp group, which Result timing bounds
    bound = longint'(mnr_tb_track_log::lock_losses[$]) + END_BOUND_CLOCKS;
    if (expected.sts_checked && sequence_end + LATENCY_LIMIT_CLOCKS + END_BOUND_CLOCKS > bound)
      bound = sequence_end + LATENCY_LIMIT_CLOCKS + END_BOUND_CLOCKS;
    if (longint'(idle_cycle) > bound)
      error($sformatf(
            "%s: the receive ended %0d clocks after the loss, %0d after its bound",
            what,
            longint'(idle_cycle) - longint'(mnr_tb_track_log::lock_losses[$]),
            longint'(idle_cycle) - bound
            ));
  endtask

  // RX_STATUS, counters, interrupts and the DMA against the model
  task automatic check_against_model(
      mnr_model_pkg::mnr_model_rx_result expected, logic [31:0] status, logic [31:0] irq,
      logic [31:0] start_counts[NUM_COUNTERS], int bursts, string what);
    int increments[NUM_COUNTERS];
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
    logic [7:0] mask = 8'hFF;

    // PAYLOAD_OK is predicted only as clear after a loss
    if (!expected.lock_lost) mask[STATUS_PAYLOAD_OK] = 1'b0;
    if ((status[7:0] & mask) != (model_status & mask))
      error($sformatf(
            "%s: RX_STATUS 0x%02h, model 0x%02h (mask 0x%02h)", what, status, model_status, mask));

    // LOCK_LOST counts on its own beside the frame's reason
    increments = '{default: 0};
    increments[CNT_LOCK_LOST] = expected.lock_lost_count;
    increments[CNT_HEADER_ERROR] = expected.header_errors;
    increments[CNT_PAYLOAD_ERROR] = int'(expected.lock_lost && expected.header_ok);
    increments[CNT_TAMPER] = int'(expected.tamper && expected.header_ok);
    increments[CNT_DELIM_TIMEOUT] = expected.delim_timeouts;
    increments[CNT_RX_TIMEOUT] = int'(expected.receive_timeout);
    env.expect_counters(start_counts, increments, what);

    // The sequencer ends the receive, and a frame without a good header moves no data
    if (!irq[IRQ_RX_DONE]) error($sformatf("%s: IRQ_STATUS 0x%02h without RX_DONE", what, irq));
    if (expected.lock_lost && !irq[IRQ_ERROR])
      error($sformatf("%s: IRQ_STATUS 0x%02h without ERROR", what, irq));
    if (!expected.header_ok && env.memory.write_bursts != bursts)
      error($sformatf(
            "%s: %0d write bursts after a frame without a good header",
            what,
            env.memory.write_bursts - bursts
            ));
  endtask

  // The model ends at the header, so a loss in the payload is taken from trk_ctl_lock_lost and the
  // rest from the model. The payload and the dump then run to their end, and the frame ends with
  // LOCK_LOST and PAYLOAD_ERROR.
  task automatic check_payload_loss(mnr_model_pkg::mnr_model_rx_result expected,
                                    logic [31:0] status, logic [31:0] irq,
                                    logic [31:0] start_counts[NUM_COUNTERS], int bursts);
    int increments[NUM_COUNTERS];
    logic [7:0] wanted = {
      1'b1, expected.ts_valid, 1'b0, expected.tamper, expected.sts_checked, 1'b0, 2'b11
    };
    info($sformatf(
         "payload: %0d losses of lock from the tracking unit", mnr_tb_track_log::lock_losses.size()
         ));
    if (!expected.header_ok || expected.lock_lost)
      error("payload: the model does not receive a good header before the slip");
    if (mnr_tb_track_log::lock_losses.size() == 0) begin
      error("payload: no loss of lock, so the stimulus does not make the case");
      return;
    end
    if (status[7:0] != wanted)
      error($sformatf("payload: RX_STATUS 0x%02h, expected 0x%02h", status, wanted));
    increments = '{default: 0};
    increments[CNT_LOCK_LOST] = 1;
    increments[CNT_PAYLOAD_ERROR] = 1;
    increments[CNT_TAMPER] = int'(expected.tamper);
    env.expect_counters(start_counts, increments, "payload");
    if (!irq[IRQ_RX_DONE] || !irq[IRQ_ERROR] || !irq[IRQ_DUMP_DONE])
      error($sformatf("payload: IRQ_STATUS 0x%02h without RX_DONE, ERROR and DUMP_DONE", irq));
    if (env.memory.write_bursts == bursts) error("payload: no payload or dump was written");
  endtask

  // Name the outcome of an abort near the loss
  function outcome_e classify(logic [31:0] status, logic [31:0] start_counts[NUM_COUNTERS],
                              logic [31:0] end_counts[NUM_COUNTERS]);
    int moved[NUM_COUNTERS];
    int others = 0;
    foreach (moved[index]) moved[index] = int'(end_counts[index] - start_counts[index]);
    foreach (moved[index])
    if (index != CNT_ABORT && index != CNT_LOCK_LOST && index != CNT_HEADER_ERROR)
      others += moved[index];
    if (others != 0) return OUTCOME_OTHER;
    if (moved[CNT_ABORT] == 1 && moved[CNT_LOCK_LOST] == 0 && moved[CNT_HEADER_ERROR] == 0 &&
        status[7:0] == 8'h00)
      return OUTCOME_DROPPED;
    if (moved[CNT_ABORT] == 1 && moved[CNT_LOCK_LOST] == 1 && moved[CNT_HEADER_ERROR] == 0)
      return OUTCOME_ABORT_WITH_LOSS;
    if (moved[CNT_ABORT] == 0 && moved[CNT_LOCK_LOST] == 1 && moved[CNT_HEADER_ERROR] == 1 &&
        status[7:0] == (8'h01 | 8'h1 << STATUS_LOCK_LOST))
      return OUTCOME_LOSS_ENDS;
    return OUTCOME_OTHER;
  endfunction

  // Move an ABORT clock by clock across the loss. An abort up to the report clock takes the enable
  // down before the loss acts and drops it. From the clock after the report on, the abort is the
  // frame's reason and the loss is still counted, because the header waits for the timestamp
  // group.
  task automatic abort_sweep();
    outcome_e outcomes[$];
    int with_loss = 0;
    int last_dropped = -1;
    int first_ended = -1;
    if (error_rise < 0) begin
      error("abort: the first receive raised no ERROR, so the loss cannot be placed");
      return;
    end
    for (
        longint clocks = error_rise - SWEEP_BEFORE; clocks <= error_rise + SWEEP_AFTER; clocks++
    ) begin
      outcome_e outcome;
      slip_receive(clocks, outcome);
      info($sformatf("abort %0d: %s", clocks, outcome.name()));
      outcomes.push_back(outcome);
    end

    // Expect dropped losses, then exactly one abort with the loss, then losses that end the frame
    foreach (outcomes[index]) begin
      if (outcomes[index] == OUTCOME_OTHER)
        error($sformatf("abort step %0d: outcome not stated", index));
      if (outcomes[index] == OUTCOME_DROPPED) last_dropped = index;
      if (outcomes[index] == OUTCOME_ABORT_WITH_LOSS) with_loss++;
      if (outcomes[index] == OUTCOME_LOSS_ENDS && first_ended < 0) first_ended = index;
    end
    if (last_dropped < 0 || with_loss == 0) error("abort: the sweep does not cross the loss");
    if (first_ended >= 0)
      error("abort: a loss ended the frame before an abort that came before the timestamp group");
    foreach (outcomes[index])
      if (index > 0 && outcomes[index] == OUTCOME_DROPPED && outcomes[index-1] != OUTCOME_DROPPED)
        error($sformatf("abort step %0d: a loss is dropped after one that was counted", index));
  endtask

  // A clean frame after the slip must be received whole
  task automatic clean_receive();
    logic [127:0] clean_key = random_key();
    logic [95:0] clean_nonce = random_nonce();
    logic [31:0] clean_counter = $urandom();
    mnr_model_pkg::mnr_model_frame clean = sts_frame(
        CODE_LENGTH, PREAMBLE_SYMBOLS, pulses, length, clean_key, clean_nonce, clean_counter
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
    commit_key(clean_key, clean_nonce, clean_counter, "transmit");
    send(clean, tx_stamp);
    commit_key(clean_key, clean_nonce, clean_counter, "receive");
    delay = env.board.tx_model.frame_samples(clean) + 9000;
    env.adc.set_loopback(delay, LOOPBACK_GAIN);
    env.adc.set_offset(0.0, 8179, 0);
    rx_config(1024, 4112, 0);
    foreach (clean.payload[n]) env.memory.write_byte(rx_buffer + 64'(n), ~clean.payload[n]);
    rx_cycle = rx_start_clock(clean, delay);
    clocks   = arrival_clock(delay, env.board.tx_model.frame_samples(clean)) - longint'(rx_cycle);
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
        !status[STATUS_STS_CHECKED] || status[STATUS_TAMPER] || status[STATUS_UNVERIFIED] ||
        status[STATUS_LOCK_LOST])
      error($sformatf("clean frame: RX_STATUS 0x%02h, a whole clean frame expected", status));
    check_payload_bytes(clean, "clean frame");
    increments = '{default: 0};
    env.expect_counters(start_counts, increments, "clean frame");
    clear_irq();
    env.adc.mode = ADC_SILENT;
  endtask
endclass
