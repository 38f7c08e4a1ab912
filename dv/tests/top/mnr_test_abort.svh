// Abort tests

class mnr_test_abort_base extends mnr_test_random_frames;
  localparam longint IDLE_BOUND_CLOCKS = 64;
  localparam longint QUIET_CLOCKS = 600;
  localparam longint END_MARGIN_CLOCKS = 40000;
  localparam longint START_LEAD_CLOCKS = 1000;
  localparam int P_REF_RESET = 64;
  localparam int STATUS_BUSY = 4;
  localparam logic [7:0] DUMP_FILL_BYTE = 8'hA5;

  // The sent frame, played back for every receive from a later clock on the same lane phase
  mnr_model_pkg::mnr_model_frame frame;
  logic [TIME_WIDTH-1:0] tx_stamp;
  longint base_delay;

  // The receive under way
  longint delay;
  longint unsigned rx_cycle;
  longint clocks;
  logic [31:0] start_counts[NUM_COUNTERS];
  int bursts;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Describe a frame with a sequence that is sent at once and received at the reset settings
  function void fixed_settings(int code_len, int pre_symbols, int sts_blocks, int payload_len);
    settings.code_len = code_len;
    settings.pre_symbols = pre_symbols;
    settings.sts_blocks = sts_blocks;
    settings.payload_len = payload_len;
    settings.tx_delayed = 1'b0;
    settings.tx_wait_clocks = 0;
    settings.tx_lane = 0;
    settings.loop_extra_samples = 0;
    settings.rx_lead_clocks = 0;
    settings.p_ref = P_REF_RESET;
    settings.rake_shift = 0;
    settings.rake_any = 1'b0;
    settings.agc_enable = 1'b0;
    settings.notch_enable = 1'b1;
    settings.key = random_key();
    settings.nonce = random_nonce();
    settings.counter = $urandom();
  endfunction

  // Send the frame once and check it on the DAC port
  task automatic send_once(string what);
    frame = build_frame();
    commit_key(settings.key, settings.nonce, settings.counter, what);
    send_frame(frame, what, tx_stamp);
    env.expect_reg(REG_COUNTER, settings.counter + 32'd32, $sformatf(
                   "%s: COUNTER after the transmission", what));
    base_delay = env.board.tx_model.frame_samples(frame) + 9000;
  endtask

  // Loopback delay that plays the sent frame again from a later clock, on the same lane phase
  function longint next_delay();
    longint earliest = 3 * (longint'(env.sys.cycle) + START_LEAD_CLOCKS) - longint'(launch_index);
    if (earliest <= base_delay) return base_delay;
    return base_delay + 3 * ((earliest - base_delay + 2) / 3);
  endfunction

  // Pick the next delay and receive start, so that clocks of the frame can be planned
  function void plan_receive();
    delay = next_delay();
    rx_cycle = rx_start_clock(frame, delay);
  endfunction

  // Clocks from the receive start to the clock that holds a sample of the frame
  function longint section_clock(longint sample);
    return arrival_clock(delay, sample) - longint'(rx_cycle);
  endfunction

  // Start a receive of the sent frame with the dump on, and watch for RX_DONE and TX_DONE
  task automatic start_receive(string what);
    longint unsigned effect;

    commit_key(settings.key, settings.nonce, settings.counter, what);
    plan_receive();
    env.adc.set_loopback(delay, LOOPBACK_GAIN);
    env.adc.set_offset(0.0, 8179, 0);
    receive_config(frame);
    clocks = arrival_clock(delay, env.board.tx_model.frame_samples(frame)) - longint'(rx_cycle);
    frame.cfg.rx_delayed = 1'b1;
    frame.cfg.dump_enable = 1'b1;

    // Fill the buffer with the inverted payload, so that only a written byte can match
    foreach (frame.payload[n]) env.memory.write_byte(rx_buffer + 64'(n), ~frame.payload[n]);

    // Fill the dump area with words that no estimate can give, because every receive of the
    // frame dumps the same estimates
    for (int n = 0; n < 8 * NUM_ANTENNAS * (8 * settings.code_len + STS_TAPS); n++)
      env.memory.write_byte(dump_buffer + 64'(n), DUMP_FILL_BYTE);
    clear_irq();
    env.write(REG_IRQ_ENABLE, 32'h1 << IRQ_RX_DONE | 32'h1 << IRQ_TX_DONE);
    env.read_counters(start_counts);
    bursts = env.memory.write_bursts;
    mnr_tb_abort_log::clear();
    start_rx_at(rx_cycle, effect);
    fork
      watch_irq();
    join_none
    info($sformatf("%s: receive from clock %0d, delay %0d samples", what, rx_cycle, delay));
  endtask

  // Compare a whole receive with the model, the loop delay and the sent payload
  task automatic compare_receive(string what);
    mnr_model_pkg::mnr_model_rx_result expected;
    longint unsigned handshakes[$];
    int increments[NUM_COUNTERS];

    rf_handshakes(handshakes);
    expected = predict(frame, rx_cycle, clocks, handshakes);
    report_sequence(expected, what);
    if (!expected.confirmed || !expected.header_ok)
      error($sformatf("%s: the model does not receive the clean frame", what));
    check_status(expected, what);
    check_delay(expected, tx_stamp, delay, what);
    check_results(expected, what);
    check_payload(frame, what);
    compare_dump(expected, what, bursts);
    check_notches(what);
    env.expect_reg(REG_COUNTER, settings.counter + 32'd32, $sformatf(
                   "%s: COUNTER after the receive", what));
    increments = '{default: 0};
    increments[CNT_HEADER_ERROR] = int'(expected.confirmed && !expected.header_ok);
    increments[CNT_TAMPER] = int'(expected.tamper && expected.header_ok);
    env.expect_counters(start_counts, increments, what);
  endtask

  // Receive the sent frame whole and return the clocks from the receive start to RX_DONE
  task automatic receive_whole(string what, output longint end_clocks);
    logic [31:0] irq;
    bit done;

    start_receive(what);
    wait_rx_done(clocks + END_MARGIN_CLOCKS, done, irq);
    end_clocks = -1;
    if (!done) begin
      error($sformatf("%s: RX_DONE not raised (IRQ_STATUS 0x%02h)", what, irq));
      recover(what);
      return;
    end
    end_clocks = longint'(irq_rise) - longint'(rx_cycle);
    info($sformatf("%s: RX_DONE %0d clocks after the receive start", what, end_clocks));
    compare_receive(what);
    finish_operation();
  endtask

  // Receive the sent frame with an ABORT that takes effect a number of clocks after the start
  task automatic abort_receive(longint abort_clocks, string what, output longint unsigned effect,
                               output bit aborted);
    start_receive(what);
    timed_command(1 << CMD_ABORT, rx_cycle + longint'(abort_clocks), effect);
    info($sformatf(
         "%s: ABORT in clock %0d, %0d clocks after the receive start",
         what,
         effect,
         longint'(effect) - longint'(rx_cycle)
         ));
    check_end(effect, 1'b1, what, aborted);
    if (!aborted) compare_receive(what);
    finish_operation();
  endtask

  // Leave the interrupt pin and the ADC quiet
  task automatic finish_operation();
    env.write(REG_IRQ_ENABLE, 32'h0);
    clear_irq();
    env.adc.mode = ADC_SILENT;
  endtask

  // Check how an operation ended after an ABORT. An operation that had already raised its done
  // interrupt completes, and every other one ends with one ABORT count within the bound.
  task automatic check_end(longint unsigned effect, bit receive, string what, output bit aborted);
    logic [31:0] end_counts[NUM_COUNTERS];
    logic [31:0] status;
    logic [31:0] irq;
    logic [31:0] rx_status;
    logic [31:0] wanted;
    longint unsigned idle_cycle = 0;
    int done_bit = receive ? IRQ_RX_DONE : IRQ_TX_DONE;
    int quiet_writes;
    int quiet_reads;
    string moved = "";

    // Poll BUSY from the abort on
    forever begin
      env.read(REG_STATUS, status, 1);
      if (!status[STATUS_BUSY]) begin
        idle_cycle = env.host.read_cycle;
        break;
      end
      if (env.host.read_cycle > effect + IDLE_BOUND_CLOCKS) break;
    end

    // Let the bound pass, then check that no unit moves the ports any more
    while (env.sys.cycle <= effect + IDLE_BOUND_CLOCKS) env.wait_clocks(1);
    quiet_writes = env.memory.write_bursts;
    quiet_reads  = env.memory.read_bursts;
    env.wait_clocks(QUIET_CLOCKS);
    if (env.board.count_samples(effect + IDLE_BOUND_CLOCKS, env.sys.cycle) != 0)
      error($sformatf("%s: DAC active more than %0d clocks after ABORT", what, IDLE_BOUND_CLOCKS));
    if (env.memory.write_bursts != quiet_writes || env.memory.read_bursts != quiet_reads)
      error($sformatf(
            "%s: %0d write and %0d read bursts issued more than %0d clocks after ABORT",
            what,
            env.memory.write_bursts - quiet_writes,
            env.memory.read_bursts - quiet_reads,
            IDLE_BOUND_CLOCKS
            ));

    // Read what the host sees
    env.read(REG_IRQ_STATUS, irq);
    env.read(REG_RX_STATUS, rx_status);
    env.read_counters(end_counts);
    for (int counter = 0; counter < NUM_COUNTERS; counter++)
      if (end_counts[counter] != start_counts[counter])
        moved = {moved, " ", mnr_tb_regmap::counter_name(counter)};
    aborted = end_counts[CNT_ABORT] != start_counts[CNT_ABORT];
    info($sformatf(
         "%s: %s, idle %0d clocks after ABORT, IRQ_STATUS 0x%02h, RX_STATUS 0x%02h, counted:%s",
         what,
         string'(aborted ? "aborted" : "not aborted"),
         (idle_cycle == 0) ? -1 : longint'(idle_cycle) - longint'(effect),
         irq,
         rx_status,
         (moved == "") ? " none" : moved
         ));
    env.expect_reg(REG_COUNTER, settings.counter + 32'd32, $sformatf(
                   "%s: COUNTER after the operation", what));

    // An operation that completed first must have raised its done interrupt by the abort. The
    // pin follows IRQ_STATUS one clock later, so a rise in the clock after the abort still means
    // that the bit was set when the abort acted.
    if (!aborted) begin
      info($sformatf(
           "%s: the done interrupt rose %0d clocks before ABORT",
           what,
           longint'(effect) - longint'(irq_rise)
           ));
      if (irq_rise == 0 || irq_rise > effect + 1)
        error(
            $sformatf(
            "%s: ABORT not counted, and the operation had not completed by clock %0d", what, effect
            ));
      if (irq[IRQ_ABORT_DONE])
        error($sformatf("%s: IRQ_STATUS 0x%02h with ABORT_DONE but no ABORT count", what, irq));
      return;
    end

    // An aborted operation is idle within the bound and counts ABORT alone
    if (idle_cycle == 0 || idle_cycle > effect + IDLE_BOUND_CLOCKS)
      error($sformatf("%s: still busy %0d clocks after ABORT", what, IDLE_BOUND_CLOCKS));
    if (moved != " ABORT" || end_counts[CNT_ABORT] != start_counts[CNT_ABORT] + 1)
      error($sformatf("%s: counted%s, expected ABORT once", what, moved));

    // A timestamp published before the abort raised RX_TIMESTAMP with TS_VALID
    wanted = 32'h1 << IRQ_ABORT_DONE | 32'h1 << IRQ_ERROR;
    if (receive) wanted |= 32'(rx_status[STATUS_TS_VALID]) << IRQ_RX_TIMESTAMP;
    if ((irq & ~(32'h1 << done_bit)) != wanted)
      error($sformatf("%s: IRQ_STATUS 0x%02h, expected 0x%02h", what, irq, wanted));
  endtask

  // Transmit the sent frame again and abort it a number of clocks after the command
  task automatic abort_transmit(longint abort_clocks, string what);
    longint unsigned command;
    longint unsigned effect;
    longint unsigned launch_cycle;
    bit aborted;

    commit_key(settings.key, settings.nonce, settings.counter, what);
    env.set_op_ctrl(OP_DC_ENABLE);
    env.load_frame(frame, 64'h1000);
    clear_irq();
    env.write(REG_IRQ_ENABLE, 32'h1 << IRQ_RX_DONE | 32'h1 << IRQ_TX_DONE);
    env.read_counters(start_counts);
    bursts = env.memory.write_bursts;
    env.command(1 << CMD_TX_START, command);
    fork
      watch_irq();
    join_none
    timed_command(1 << CMD_ABORT, command + longint'(abort_clocks), effect);
    launch_cycle = env.cycle_at(env.board.tx_model.launch_time(frame, env.time_at(command)));
    info($sformatf(
         "%s: ABORT in clock %0d, %0d clocks after TX_START, launch in clock %0d",
         what,
         effect,
         longint'(effect) - longint'(command),
         launch_cycle
         ));
    check_end(effect, 1'b0, what, aborted);

    // Compare the frame up to the cut once it has started
    if (effect > launch_cycle + 2)
      void'(env.board.check_tx(frame, command, env.sys.cycle, what, aborted));
    finish_operation();
  endtask
endclass

// ABORT while the sequence check searches
class mnr_test_abort_search extends mnr_test_abort_base;
  localparam int CODE_LENGTH = 35;
  localparam int PREAMBLE_SYMBOLS = 22;
  localparam int STS_BLOCKS = 1;
  localparam int PAYLOAD_BYTES = 20;
  localparam int FIRST_CLOCKS = 160;
  localparam int LAST_CLOCKS = 280;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    longint unsigned effect;
    longint error_units;
    longint last_sample;
    longint end_clocks;
    int after = $urandom_range(FIRST_CLOCKS, LAST_CLOCKS);
    bit aborted;

    void'($value$plusargs("abort_clocks=%d", after));
    env.calibrate_time(error_units);
    tracking_off();
    fixed_settings(CODE_LENGTH, PREAMBLE_SYMBOLS, STS_BLOCKS, PAYLOAD_BYTES);
    info($sformatf("frame: %s", settings.describe()));
    send_once("transmit");

    // Abort after the last sequence sample
    plan_receive();
    last_sample = env.board.tx_model.header_start(frame) - 1;
    info($sformatf("ABORT %0d clocks after the last sequence sample", after));
    abort_receive(section_clock(last_sample) + longint'(after), "abort", effect, aborted);
    if (!aborted) error("abort: the receive was not aborted");
    report_check(longint'(rx_cycle) + section_clock(last_sample));

    // Receive the frame whole
    receive_whole("receive after the abort", end_clocks);
  endtask

  // Place the abort against the search of the sequence check
  function void report_check(longint last_cycle);
    longint unsigned starts[$];
    longint unsigned readies[$];
    longint unsigned dones[$];
    mnr_tb_abort_log::event_t reached;
    bit searching;

    mnr_tb_abort_log::clocks("sequence check", "start", starts);
    mnr_tb_abort_log::clocks("sequence check", "ready", readies);
    mnr_tb_abort_log::clocks("sequence check", "report", dones);
    if (!mnr_tb_abort_log::first_abort("sequence check", reached)) begin
      error("abort: the abort never reached the sequence check");
      return;
    end
    info($sformatf(
         "abort: from the last sequence sample, the sequence check started at %s, had its inputs at %s and met the abort at %0d (%s), %0d done",
         (starts.size() == 0) ? "none" : $sformatf(
             "%0d", longint'(starts[0]) - last_cycle
         ),
         (readies.size() == 0) ? "none" : $sformatf(
             "%0d", longint'(readies[0]) - last_cycle
         ),
         longint'(reached.cycle) - last_cycle,
         string'(reached.busy ? "busy" : "idle"),
         dones.size()
         ));
    searching = reached.busy && readies.size() != 0 && readies[0] < reached.cycle &&
        dones.size() == 0;
    if (!searching) error("abort: the abort did not reach the sequence check while it searched");
  endfunction
endclass

// ABORT that reaches the payload decoder with a soft pair
class mnr_test_abort_pair extends mnr_test_abort_base;
  localparam int CODE_LENGTH = 31;
  localparam int PREAMBLE_SYMBOLS = 32;
  localparam int STS_BLOCKS = 1;
  localparam int PAYLOAD_BYTES = 60;
  localparam int PAIR_SAMPLES = 2 * DATA_PERIOD_SAMPLES;
  localparam int FIRST_PAIR = 4;
  localparam int LAST_PAIR = 120;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    longint error_units;
    longint end_clocks;
    longint abort_clocks;
    longint aimed;
    int pair = $urandom_range(FIRST_PAIR, LAST_PAIR);
    int phase = $urandom_range(0, (PAIR_SAMPLES + NUM_LANES - 1) / NUM_LANES);
    bit met;

    env.calibrate_time(error_units);
    tracking_off();
    fixed_settings(CODE_LENGTH, PREAMBLE_SYMBOLS, STS_BLOCKS, PAYLOAD_BYTES);
    info($sformatf("frame: %s", settings.describe()));
    send_once("transmit");

    // Write ABORT at a drawn clock of the payload
    plan_receive();
    abort_clocks = section_clock(
        env.board.tx_model.payload_start(frame) + longint'(pair) * PAIR_SAMPLES) + longint'(phase);
    void'($value$plusargs("abort_clocks=%d", abort_clocks));
    info($sformatf("ABORT near pair %0d of the payload, %0d clocks into the pair", pair, phase));
    abort_at("abort", abort_clocks, aimed, met);

    // Aim at the last pair that arrived before the abort
    if (!met) begin
      info($sformatf("ABORT aimed %0d clocks after the receive start", aimed));
      abort_at("aimed abort", aimed, aimed, met);
      if (!met) error("aimed abort: the abort did not reach the decoder with a soft pair");
    end

    // Receive the frame whole
    receive_whole("receive after the abort", end_clocks);
  endtask

  // Abort a receive and tell whether the abort reached the decoder in a clock with a soft pair.
  // Return the write clock that would have met the last pair ahead of the abort.
  task automatic abort_at(string what, longint abort_clocks, output longint aimed, output bit met);
    mnr_tb_abort_log::event_t reached;
    longint unsigned effect;
    longint unsigned pairs[$];
    longint unsigned overruns[$];
    longint latency;
    longint last_pair = -1;
    bit aborted;

    aimed = abort_clocks;
    abort_receive(abort_clocks, what, effect, aborted);
    met = 1'b0;
    if (!aborted) error($sformatf("%s: the receive was not aborted", what));
    if (!mnr_tb_abort_log::first_abort("decoder", reached)) begin
      error($sformatf("%s: the abort never reached the decoder", what));
      return;
    end
    mnr_tb_abort_log::clocks("decoder", "arrival", pairs);
    mnr_tb_abort_log::clocks("decoder", "report", overruns);
    foreach (pairs[index]) if (pairs[index] < reached.cycle) last_pair = longint'(pairs[index]);
    latency = longint'(reached.cycle) - longint'(effect);
    met = reached.arrival;
    info($sformatf(
         "%s: abort reached the decoder %0d clocks after it took effect, %s, %0d pairs before it, %0d overruns",
         what,
         latency,
         met ? "with a soft pair" : $sformatf(
             "%0d clocks after the last pair", longint'(reached.cycle) - last_pair
         ),
         pairs.size() - int'(met),
         overruns.size()
         ));
    if (last_pair >= 0) aimed = last_pair - longint'(rx_cycle) - latency;
  endtask
endclass

// ABORT at a random clock of a transmit and of a receive
class mnr_test_abort_sweep extends mnr_test_abort_base;
  localparam string PHASES[8] = '{
      "preamble",
      "delimiter",
      "sequence",
      "check",
      "header",
      "payload",
      "end",
      "done"
  };
  localparam longint CHECK_CLOCKS = 700;
  localparam longint DONE_CLOCKS = 64;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    string phase = PHASES[$urandom_range(0, 7)];
    longint unsigned effect;
    longint error_units;
    longint end_clocks;
    longint first;
    longint last;
    longint abort_clocks;
    longint transmit_clocks;
    longint check_start = -1;
    longint check_done = -1;
    bit aborted;

    void'($value$plusargs("phase=%s", phase));
    env.calibrate_time(error_units);
    tracking_off();
    fixed_settings($urandom_range(31, 48), $urandom_range(24, 32), $urandom_range(1, 2),
                   $urandom_range(4, 16));
    settings.notch_enable = 1'($urandom_range(0, 1));
    info($sformatf("frame: %s", settings.describe()));
    frame = build_frame();

    // Abort a transmit, then send the frame whole
    transmit_clocks = longint'($urandom_range(0, 32'(frame_clocks(frame))));
    abort_transmit(transmit_clocks, "transmit abort");
    send_once("transmit");

    // Receive it whole, and note where the sequence check searched
    receive_whole("first receive", end_clocks);
    begin
      longint unsigned readies[$];
      longint unsigned dones  [$];
      mnr_tb_abort_log::clocks("sequence check", "ready", readies);
      mnr_tb_abort_log::clocks("sequence check", "report", dones);
      if (readies.size() != 0 && dones.size() != 0) begin
        check_start = longint'(readies[0]) - longint'(rx_cycle);
        check_done  = longint'(dones[0]) - longint'(rx_cycle);
        info($sformatf(
             "first receive: sequence check searched from clock %0d to %0d of the receive",
             check_start,
             check_done
             ));
      end
    end

    // Draw the abort clock inside the phase
    plan_receive();
    phase_span(phase, check_start, check_done, end_clocks, first, last);
    abort_clocks = (last < first) ? first : first + longint'($urandom_range(0, 32'(last - first)));
    void'($value$plusargs("abort_clocks=%d", abort_clocks));
    info($sformatf(
         "receive abort: %s phase, clocks %0d to %0d of the receive, ABORT at %0d",
         phase,
         first,
         last,
         abort_clocks
         ));
    abort_receive(abort_clocks, "receive abort", effect, aborted);

    // Receive it whole again
    receive_whole("receive after the abort", end_clocks);
  endtask

  // Clocks of a phase of the receive, counted from the receive start
  function void phase_span(string phase, longint check_start, longint check_done,
                           longint end_clocks, output longint first, output longint last);
    longint symbol = longint'(frame.symbol_samples());
    longint delimiter = section_clock(symbol * frame.pre_symbols());
    longint sequence_start = section_clock(env.board.tx_model.sequence_start(frame));
    longint header = section_clock(env.board.tx_model.header_start(frame));
    longint payload = section_clock(env.board.tx_model.payload_start(frame));
    longint frame_end = section_clock(env.board.tx_model.frame_samples(frame));
    longint done_clocks = (end_clocks > frame_end) ? end_clocks : frame_end + CHECK_CLOCKS;

    if (check_start < 0 || check_done < check_start) begin
      check_start = header;
      check_done  = header + CHECK_CLOCKS;
    end
    case (phase)
      "preamble": begin
        first = 0;
        last  = delimiter - 1;
      end
      "delimiter": begin
        first = delimiter;
        last  = sequence_start - 1;
      end
      "sequence": begin
        first = sequence_start;
        last  = header - 1;
      end
      "check": begin
        first = check_start;
        last  = check_done;
      end
      "header": begin
        first = check_done + 1;
        last  = payload - 1;
      end
      "payload": begin
        first = payload;
        last  = frame_end - 1;
      end
      "end": begin
        first = frame_end;
        last  = done_clocks;
      end
      "done": begin
        first = done_clocks - DONE_CLOCKS;
        last  = done_clocks + DONE_CLOCKS;
      end
      default: mnr_tb_log::fail($sformatf("+phase=%s is not a receive phase", phase));
    endcase
  endfunction
endclass
