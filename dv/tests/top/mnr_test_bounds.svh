// Sequencer exit bound tests

class mnr_test_state_visit;
  int state;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
endclass

class mnr_test_seq_bounds extends mnr_test_rx_base;
  // Operation under watch
  int code_len = 31;
  int pre_symbols = 16;
  int window = 16;
  int delim_limit = 64;
  int bus_timeout = 4096;
  int payload_len = 0;
  int acq_block = 8;
  logic [TIME_WIDTH-1:0] launch;
  longint unsigned enable_cycle;
  mnr_test_state_visit visits[$];
  int checked;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Clocks of a number of symbol periods, rounded up
  function longint symbols(longint count);
    return (count * 512 * code_len + UNITS_PER_CLOCK - 1) / UNITS_PER_CLOCK;
  endfunction

  function longint slack_symbols();
    return symbols(4 * (acq_block + 2));
  endfunction

  // Last clock a visit may still show its state, or -1 for no bound
  function longint bound_cycle(mnr_test_state_visit visit, longint unsigned preamble_start);
    longint entry = longint'(visit.first_cycle);
    longint launch_cycle = longint'(env.cycle_at(launch));
    case (visit.state)
      SEQ_TX_WAIT: return launch_cycle + 64;
      SEQ_TX_RUN:
      return launch_cycle + (64 * (8 * code_len * (pre_symbols + 12) + 32768 +
                                   256 * (8 * payload_len + 22) + 7)) / UNITS_PER_CLOCK + 64;
      SEQ_RX_PREAMBLE: return longint'(preamble_start) + symbols(window) + slack_symbols();
      SEQ_RX_DELIMITER: return entry + symbols(delim_limit) + slack_symbols();
      SEQ_RX_HEADER:
      return entry + (64 * (32 * code_len + 32768)) / UNITS_PER_CLOCK + slack_symbols();
      SEQ_RX_PAYLOAD:
      return entry + (16384 * (8 * payload_len + 22)) / UNITS_PER_CLOCK + slack_symbols() + bus_timeout;
      SEQ_RX_FIRST_PATH: return entry + 6656;
      SEQ_DUMP: return entry + 64 * code_len + 1024 + bus_timeout;
      SEQ_ROUND_NEXT: return entry + 3;
      SEQ_ABORT: return entry + 32;
      default: return -1;
    endcase
  endfunction

  // Poll STATUS.STATE until the block is idle, keeping each visit
  task automatic watch(longint budget, string what);
    longint unsigned limit = env.sys.cycle + budget;
    logic [31:0] status;
    mnr_test_state_visit visit;
    visits.delete();
    forever begin
      env.read(REG_STATUS, status, 1);
      if (visit == null || visit.state != int'(status[3:0])) begin
        visit = new();
        visit.state = int'(status[3:0]);
        visit.first_cycle = env.host.read_cycle;
        visits.push_back(visit);
      end
      visit.last_cycle = env.host.read_cycle;
      if (!status[4] || env.sys.cycle > limit) break;
    end
    if (status[4]) begin
      error($sformatf("%s: still busy after %0d clocks, STATUS 0x%02h", what, budget, status));
      recover(what);
    end
  endtask

  // Compare every visit with its bound; the compare is registered, so allow three clocks
  function void check_visits(string what);
    longint unsigned preamble_start = enable_cycle;
    string path = "";
    foreach (visits[index]) begin
      mnr_test_state_visit visit = visits[index];
      longint bound = bound_cycle(visit, preamble_start);
      mnr_seq_state_t state = mnr_seq_state_t'(visit.state);
      path = {path, " ", state.name()};
      if (bound < 0) continue;
      checked++;
      if (longint'(visit.last_cycle) > bound + 3)
        error($sformatf(
              "%s: %s seen in clock %0d, bound clock %0d (entered %0d)",
              what,
              state.name(),
              visit.last_cycle,
              bound,
              visit.first_cycle
              ));
    end
    info($sformatf("%s: states%s", what, path));
  endfunction

  task automatic receive_case(string what, longint budget);
    longint unsigned effect;
    int gap = 3000;
    void'($value$plusargs("gap=%d", gap));
    env.wait_clocks(gap);
    env.write(REG_BUS_TIMEOUT, 32'(bus_timeout));
    rx_config(window, delim_limit, 0);
    env.command(1 << CMD_RX_START, effect);
    enable_cycle = effect + 1;
    watch(budget, what);
    check_visits(what);
    env.write(REG_IRQ_STATUS, 32'h7F);
  endtask

  // Fill the ADC with white noise from the next clock on
  function void play_noise(longint clocks, int amplitude);
    env.adc.file_clocks.delete();
    for (longint clock = 0; clock < clocks; clock++) begin
      mnr_model_pkg::mnr_model_adc_clock_t entry;
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++)
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        entry.sample[antenna][lane].i = 8'($urandom_range(0, 2 * amplitude) - amplitude);
        entry.sample[antenna][lane].q = 8'($urandom_range(0, 2 * amplitude) - amplitude);
      end
      env.adc.file_clocks.push_back(entry);
    end
    env.adc.file_start_cycle = env.sys.cycle + 1;
    env.adc.mode = ADC_FILE;
  endfunction

  task automatic transmit_case(mnr_model_pkg::mnr_model_frame frame, string what);
    longint unsigned effect;
    env.write(REG_BUS_TIMEOUT, 32'(bus_timeout));
    frame.cfg.tx_delayed = 1'b0;
    env.set_op_ctrl(32'h10);
    env.load_frame(frame, 64'h3000);
    env.command(1 << CMD_TX_START, effect);
    launch = env.board.tx_model.launch_time(frame, env.time_at(effect));
    watch(frame_clocks(frame) + bus_timeout + 4000, what);
    check_visits(what);
    env.write(REG_IRQ_STATUS, 32'h7F);
  endtask

  task automatic abort_case(int state, string what);
    longint unsigned effect;
    logic [31:0] status;
    longint unsigned limit = env.sys.cycle + 40000;
    mnr_test_state_visit visit;
    do env.read(REG_STATUS, status, 1); while (status[3:0] != 4'(state) && env.sys.cycle < limit);
    if (status[3:0] != 4'(state)) begin
      error($sformatf("%s: state %0d never seen, STATUS 0x%02h", what, state, status));
      recover(what);
      return;
    end
    env.command(1 << CMD_ABORT, effect);
    watch(200, what);
    check_visits(what);
    foreach (visits[index])
      if (visits[index].state == SEQ_ABORT && visits[index].last_cycle > effect + 33)
        error($sformatf(
              "%s: SEQ_ABORT seen %0d clocks after ABORT", what, visits[index].last_cycle - effect
              ));
    env.write(REG_IRQ_STATUS, 32'h7F);
  endtask

  // Loop back a frame and receive it with the write address stalled
  task automatic loop_case(int bytes, bit dump, string what);
    mnr_model_pkg::mnr_model_frame frame = make_frame(code_len, pre_symbols, bytes);
    logic [TIME_WIDTH-1:0] tx_stamp;
    longint unsigned effect;
    longint delay;
    payload_len = bytes;
    send(frame, tx_stamp);
    delay = env.board.tx_model.frame_samples(frame) + 9000;
    env.adc.set_loopback(delay, 96);
    env.adc.set_offset(0.0, 8179, 0);
    env.write(REG_BUS_TIMEOUT, 32'(bus_timeout));
    rx_config(1024, delim_limit, dump);
    env.memory.stall_aw = 1;
    env.command(1 << CMD_RX_START, effect);
    enable_cycle = effect + 1;
    window = 1024;
    watch(delay / 3 + frame_clocks(frame) + 40000, what);
    check_visits(what);
    env.memory.stall_aw = 0;
    env.wait_clocks(2000);
    env.adc.mode = ADC_SILENT;
    env.write(REG_IRQ_STATUS, 32'h7F);
    window = 16;
  endtask

  virtual task run();
    mnr_model_pkg::mnr_model_frame frame;
    longint unsigned effect;
    longint error_units;
    int gap = 3000;

    env.calibrate_time(error_units);
    measure_command_latency();
    env.write(REG_IRQ_STATUS, 32'h7F);
    frame = make_frame(code_len, pre_symbols, 0);
    env.load_frame(frame, 64'h3000);

    // Silence, noise and an endless preamble in the receive states
    info("no signal");
    env.adc.mode = ADC_SILENT;
    receive_case("no signal", 20000);
    info("preamble without a delimiter");
    window = 60;
    delim_limit = 20;
    env.adc.set_preamble(frame.code, 3 * longint'(env.sys.cycle) + 300, 96);
    receive_case("endless preamble", 60000);
    env.adc.mode = ADC_SILENT;
    window = 16;
    delim_limit = 64;

    // RF ready held low in a receive and a transmit
    info("RF ready held low");
    // Lower BUS_TIMEOUT before the stall, because the RF checker fails when it drops under the wait
    // of a request that is already stalled
    bus_timeout = 1000;
    env.write(REG_BUS_TIMEOUT, 32'(bus_timeout));
    env.rf.stalled = 1;
    receive_case("receive with RF ready low", 20000);
    env.rf.stalled = 0;
    env.wait_clocks(2000);
    env.rf.stalled = 1;
    transmit_case(make_frame(code_len, pre_symbols, 2), "transmit with RF ready low");
    env.rf.stalled = 0;
    env.wait_clocks(2000);

    // AXI slave that never answers
    info("AXI read data never returned");
    env.memory.stall_r = 1;
    transmit_case(make_frame(code_len, pre_symbols, 4), "transmit with read data stalled");
    env.memory.stall_r = 0;
    env.wait_clocks(2000);
    info("AXI write address never taken");
    loop_case(16, 0, "receive payload with AW stalled");
    loop_case(0, 1, "dump with AW stalled");
    bus_timeout = 4096;
    env.write(REG_BUS_TIMEOUT, 32'(bus_timeout));

    // Abort in the receive states
    info("abort in the preamble search");
    env.adc.mode = ADC_SILENT;
    rx_config(1024, delim_limit, 0);
    env.command(1 << CMD_RX_START, effect);
    enable_cycle = effect + 1;
    abort_case(SEQ_RX_PREAMBLE, "abort in SEQ_RX_PREAMBLE");
    info("abort in the delimiter wait");
    void'($value$plusargs("gap=%d", gap));
    env.wait_clocks(gap);
    env.adc.set_preamble(frame.code, 3 * longint'(env.sys.cycle) + 300, 96);
    env.command(1 << CMD_RX_START, effect);
    enable_cycle = effect + 1;
    abort_case(SEQ_RX_DELIMITER, "abort in SEQ_RX_DELIMITER");
    env.adc.mode = ADC_SILENT;

    // Run noise last, because an assertion failure ends the run
    info("noise only");
    play_noise(20000, 60);
    receive_case("noise only", 30000);
    env.adc.mode = ADC_SILENT;
    info($sformatf("%0d state visits checked against their bounds", checked));
  endtask
endclass
