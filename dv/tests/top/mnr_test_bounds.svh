// Sequencer bound, wrap and counter tests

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

class mnr_test_seq_wrap extends mnr_test_rx_base;
  localparam longint WrapUnits = longint'(1) << TIME_WIDTH;

  longint lead = longint'(UNITS_PER_CLOCK) * (TX_LEAD_CLOCKS + TX_ARM_CLOCKS);

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Load the time base and line the testbench up with the clock after the command clock
  task automatic load_time(logic [TIME_WIDTH-1:0] value);
    longint error_units;
    longint unsigned load_cycle;
    env.write(REG_TIME_LO, value[31:0]);
    env.write(REG_TIME_HI, 32'(value[TIME_WIDTH-1:32]), 4'hF, 1);
    load_cycle = env.host.write_cycle + 2;
    env.time_adjust += longint'(mnr_pkg::time_diff(value, env.time_at(load_cycle)));
    env.calibrate_time(error_units);
    if (error_units != 0)
      error($sformatf("load of 0x%010h: time base %0d units off", value, error_units));
    else info($sformatf("time base loaded with 0x%010h in clock %0d", value, load_cycle));
  endtask

  // First clock whose time base is at or past a time
  function longint unsigned first_clock_at(logic [TIME_WIDTH-1:0] value);
    longint unsigned cycle = env.cycle_at(value);
    while (mnr_pkg::time_diff(env.time_at(cycle), value) < 0) cycle++;
    while (mnr_pkg::time_diff(env.time_at(cycle - 1), value) >= 0) cycle--;
    return cycle;
  endfunction

  // Poll STATUS.RX_ACTIVE and check it rises in a given clock, to the poll spacing
  task automatic expect_enable(longint unsigned expected, string what);
    logic [31:0] status;
    longint unsigned last_off = 0;
    longint unsigned first_on = 0;
    longint unsigned limit = expected + 2000;
    do begin
      env.read(REG_STATUS, status, 1);
      if (status[7]) first_on = env.host.read_cycle;
      else last_off = env.host.read_cycle;
    end while (!status[7] && env.sys.cycle < limit);
    info($sformatf(
         "%s: receiver off in clock %0d, on in clock %0d, expected from clock %0d",
         what,
         last_off,
         first_on,
         expected
         ));
    if (!status[7]) error($sformatf("%s: receiver never enabled", what));
    else if (last_off >= expected || first_on < expected)
      error($sformatf("%s: enable outside clocks %0d to %0d", what, last_off + 1, first_on));
  endtask

  // Command a delayed transmit in a chosen clock, then check it as the model says
  task automatic try_launch(longint unsigned target, longint difference, string what);
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, 1);
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    longint unsigned effect;
    bit idle;
    longint unsigned idle_cycle;
    bit late;

    frame.cfg.tx_delayed = 1'b1;
    frame.cfg.tx_time = TIME_WIDTH'(longint'(env.time_at(target)) + difference);
    env.load_frame(frame, 64'h2_0000);
    env.set_op_ctrl(32'h11);
    env.read_counters(start_counts);
    timed_command(1 << CMD_TX_START, target, effect);
    late = env.board.tx_model.is_late(env.time_at(effect), frame.cfg.tx_time);
    info($sformatf(
         "%s: command at 0x%010h, launch 0x%010h, %s",
         what,
         env.time_at(
             effect
         ),
         frame.cfg.tx_time,
         late ? "late" : "on time"
         ));
    increments = '{default: 0};
    if (late) begin
      env.wait_idle(200, idle, idle_cycle);
      if (!idle) error($sformatf("%s: still busy after a late transmit", what));
      env.wait_clocks(50);
      if (env.board.count_samples(effect, env.sys.cycle) != 0)
        error($sformatf("%s: samples on the DAC after a late transmit", what));
      increments[CNT_LATE_TX] = 1;
      clear_irq();
    end else begin
      transmit(frame, effect, what);
    end
    env.expect_counters(start_counts, increments, what);
    env.set_op_ctrl(32'h10);
  endtask

  // A load while busy leaves the time base alone
  task automatic busy_load();
    logic [TIME_WIDTH-1:0] start = env.time_at(env.sys.cycle + 100000);
    longint unsigned effect;
    longint error_units;
    bit idle;
    longint unsigned idle_cycle;

    info("load while a delayed receive waits");
    env.adc.mode = ADC_SILENT;
    rx_config(16, 64, 0);
    env.write(REG_RX_TIME_LO, start[31:0]);
    env.write(REG_RX_TIME_HI, 32'(start[TIME_WIDTH-1:32]));
    env.set_op_ctrl(32'h12);
    env.command(1 << CMD_RX_START, effect);
    env.write(REG_TIME_LO, 32'h0000_1000);
    env.write(REG_TIME_HI, 32'h0000_0055);
    env.calibrate_time(error_units);
    if (error_units != 0)
      error($sformatf("load while busy moved the time base by %0d units", error_units));
    env.expect_reg(REG_STATUS, 32'h10 | 32'(SEQ_RX_WAIT), "STATUS after the dropped load", 32'h1F);
    env.command(1 << CMD_ABORT, effect);
    env.wait_idle(64, idle, idle_cycle);
    if (!idle) error("still busy 64 clocks after ABORT");
    env.write(REG_IRQ_STATUS, 32'h7F);
    env.set_op_ctrl(32'h10);
  endtask

  // Send a frame past the wrap and receive it with a delayed receive past the wrap
  task automatic loop_across_wrap();
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, 2);
    logic [TIME_WIDTH-1:0] rx_time;
    logic [TIME_WIDTH-1:0] tx_stamp;
    logic [31:0] irq;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] status;
    longint unsigned effect;
    longint unsigned target;
    longint delay;
    longint difference;

    info("delayed transmit and delayed receive past the wrap");
    load_time(TIME_WIDTH'(WrapUnits - longint'(UNITS_PER_CLOCK) * 3000));
    delay = env.board.tx_model.frame_samples(frame) + 9000;
    env.adc.set_loopback(delay, 96);
    env.adc.set_offset(0.0, 8179, 0);
    target = env.sys.cycle + 200;
    frame.cfg.tx_delayed = 1'b1;
    frame.cfg.tx_time = TIME_WIDTH'(longint'(UNITS_PER_CLOCK) * 1000 + UNITS_PER_SAMPLE);
    env.load_frame(frame, 64'h2_0000);
    env.set_op_ctrl(32'h11);
    timed_command(1 << CMD_TX_START, target, effect);
    transmit(frame, effect, "transmit past the wrap");
    env.read(REG_TX_TS_LO, low);
    env.read(REG_TX_TS_HI, high);
    tx_stamp = {high[7:0], low};

    // Enable the receiver between the end of the frame and its echo
    rx_time = TIME_WIDTH'(longint'(frame.cfg.tx_time) + longint'(UNITS_PER_SAMPLE) *
                          (env.board.tx_model.frame_samples(frame) + 3000) + 5);
    rx_config(1024, 4112, 0);
    env.write(REG_RX_TIME_LO, rx_time[31:0]);
    env.write(REG_RX_TIME_HI, 32'(rx_time[TIME_WIDTH-1:32]));
    env.set_op_ctrl(32'h12);
    env.command(1 << CMD_RX_START, effect);
    expect_enable(first_clock_at(rx_time), "receive past the wrap");
    wait_rx(delay / 3 + env.board.tx_model.frame_samples(frame) / 3 + 30000, irq);
    if (!irq[IRQ_RX_DONE]) begin
      error($sformatf("receive past the wrap: RX_DONE not raised (IRQ_STATUS 0x%02h)", irq));
      recover("receive past the wrap");
      return;
    end
    env.read(REG_RX_STATUS, status);
    env.read(REG_RX_TS_LO, low);
    env.read(REG_RX_TS_HI, high);
    difference = longint'(mnr_pkg::time_diff({high[7:0], low}, tx_stamp));
    info($sformatf(
         "receive past the wrap: TX_TS 0x%010h, RX_TS 0x%02h%08h, difference %0d units, delay %0d",
         tx_stamp,
         high[7:0],
         low,
         difference,
         64 * delay
         ));
    if (difference < 64 * delay - 1 || difference > 64 * delay + 1)
      error($sformatf("receive minus transmit %0d units, expected %0d +/- 1", difference, 64 * delay
            ));
    if (status[1:0] != 2'b11)
      error($sformatf("receive past the wrap: RX_STATUS 0x%02h without VALID and HEADER_OK", status
            ));
    clear_irq();
    env.adc.mode = ADC_SILENT;
    env.set_op_ctrl(32'h10);
  endtask

  // A receive time just before the wrap, seen just after it, enables at once
  task automatic passed_receive();
    logic [TIME_WIDTH-1:0] rx_time = TIME_WIDTH'(WrapUnits - longint'(UNITS_PER_SAMPLE));
    longint unsigned effect;
    bit idle;
    longint unsigned idle_cycle;

    info("delayed receive whose time passed just before the wrap");
    load_time(TIME_WIDTH'(WrapUnits - longint'(UNITS_PER_CLOCK) * 300));
    env.adc.mode = ADC_SILENT;
    rx_config(16, 64, 0);
    env.write(REG_RX_TIME_LO, rx_time[31:0]);
    env.write(REG_RX_TIME_HI, 32'(rx_time[TIME_WIDTH-1:32]));
    env.set_op_ctrl(32'h12);
    while (mnr_pkg::time_diff(
        env.time_at(env.sys.cycle), TIME_WIDTH'(UNITS_PER_CLOCK * 10)
    ) < 0)
      env.wait_clocks(1);
    env.command(1 << CMD_RX_START, effect);
    info($sformatf("command at 0x%010h", env.time_at(effect)));
    expect_enable(effect + 3, "receive time passed");
    env.command(1 << CMD_ABORT, effect);
    env.wait_idle(64, idle, idle_cycle);
    if (!idle) error("still busy 64 clocks after ABORT");
    env.write(REG_IRQ_STATUS, 32'h7F);
    env.set_op_ctrl(32'h10);
  endtask

  virtual task run();
    longint unsigned target;
    longint error_units;

    env.calibrate_time(error_units);
    measure_command_latency();

    // Load, and a dropped load while busy
    load_time(TIME_WIDTH'(40'h12_3456_7840));
    busy_load();

    // Launch past the wrap from about 3,000 clocks before it
    info("delayed transmit past the wrap");
    load_time(TIME_WIDTH'(WrapUnits - longint'(UNITS_PER_CLOCK) * 3000));
    try_launch(env.sys.cycle + 200, longint'(UNITS_PER_CLOCK) * 3500 + UNITS_PER_SAMPLE,
               "launch past the wrap");

    // Late rule across the wrap, commanded six clocks before it
    info("late rule across the wrap");
    load_time(TIME_WIDTH'(WrapUnits - longint'(UNITS_PER_CLOCK) * 2000));
    target = first_clock_at(TIME_WIDTH'(WrapUnits - longint'(UNITS_PER_CLOCK) * 6));
    try_launch(target, lead - UNITS_PER_CLOCK, "one clock short across the wrap");
    load_time(TIME_WIDTH'(WrapUnits - longint'(UNITS_PER_CLOCK) * 2000));
    target = first_clock_at(TIME_WIDTH'(WrapUnits - longint'(UNITS_PER_CLOCK) * 6));
    try_launch(target, lead - UNITS_PER_SAMPLE, "one sample short across the wrap");
    load_time(TIME_WIDTH'(WrapUnits - longint'(UNITS_PER_CLOCK) * 2000));
    target = first_clock_at(TIME_WIDTH'(WrapUnits - longint'(UNITS_PER_CLOCK) * 6));
    try_launch(target, lead, "exactly the lead across the wrap");

    // Passed launches and far launches seen from the other side of the wrap
    load_time(TIME_WIDTH'(WrapUnits - longint'(UNITS_PER_CLOCK) * 1000));
    target = first_clock_at(TIME_WIDTH'(longint'(UNITS_PER_CLOCK) * 10));
    try_launch(target, -longint'(UNITS_PER_CLOCK) * 10 - UNITS_PER_SAMPLE,
               "passed just before the wrap");
    load_time(TIME_WIDTH'(WrapUnits - longint'(UNITS_PER_CLOCK) * 300));
    try_launch(env.sys.cycle + 200, longint'(1) << (TIME_WIDTH - 1), "2^39 ahead across the wrap");

    // Receives past the wrap
    loop_across_wrap();
    passed_receive();
  endtask
endclass

class mnr_test_seq_counter extends mnr_test_rx_base;
  logic [31:0] base;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Commit a random key with a known counter base
  task automatic commit(logic [31:0] value);
    longint unsigned effect;
    for (int word = 0; word < 4; word++) env.write(REG_KEY0 + 12'(4 * word), $urandom());
    for (int word = 0; word < 3; word++) env.write(REG_NONCE0 + 12'(4 * word), $urandom());
    env.write(REG_COUNTER_BASE, value);
    env.command(1 << CMD_KEY_COMMIT, effect);
    base = value;
  endtask

  // Compare the stored counter with the count of operations since the commit
  task automatic expect_counter(int operations, string what);
    logic [31:0] counter;
    env.read(REG_COUNTER, counter);
    if (counter != base + 32'(32 * operations))
      error($sformatf(
            "%s: COUNTER 0x%08h, expected 0x%08h after %0d operations",
            what,
            counter,
            base + 32'(32 * operations),
            operations
            ));
    else info($sformatf("%s: COUNTER 0x%08h", what, counter));
  endtask

  task automatic wait_done(string what);
    bit idle;
    longint unsigned idle_cycle;
    env.wait_idle(4000, idle, idle_cycle);
    if (!idle) error($sformatf("%s: still busy", what));
    env.write(REG_IRQ_STATUS, 32'h7F);
  endtask

  virtual task run();
    mnr_model_pkg::mnr_model_frame frame;
    logic [TIME_WIDTH-1:0] start;
    longint unsigned effect;
    longint unsigned command_clock;
    longint error_units;

    env.calibrate_time(error_units);
    measure_command_latency();
    env.adc.mode = ADC_SILENT;
    frame = make_frame(31, 16, 0);
    frame.cfg.sts_pulses = SYMBOL_COUNT_WIDTH'(128);
    env.load_frame(frame, 64'h2_0000);
    commit($urandom());

    // Late transmit, never armed
    info("late transmit with a sequence");
    start = env.time_at(env.sys.cycle - 100);
    env.write(REG_TX_TIME_LO, start[31:0]);
    env.write(REG_TX_TIME_HI, 32'(start[TIME_WIDTH-1:32]));
    env.set_op_ctrl(32'h11);
    env.command(1 << CMD_TX_START, effect);
    wait_done("late transmit");
    expect_counter(1, "late transmit");

    // Transmit aborted while it waits for its launch
    info("transmit aborted before its launch");
    start = env.time_at(env.sys.cycle + 100000);
    env.write(REG_TX_TIME_LO, start[31:0]);
    env.write(REG_TX_TIME_HI, 32'(start[TIME_WIDTH-1:32]));
    env.command(1 << CMD_TX_START, effect);
    env.wait_clocks(200);
    env.command(1 << CMD_ABORT, effect);
    wait_done("aborted transmit");
    expect_counter(2, "aborted transmit");

    // Delayed receive aborted before its enable
    info("receive aborted before its enable");
    rx_config(16, 64, 0);
    start = env.time_at(env.sys.cycle + 100000);
    env.write(REG_RX_TIME_LO, start[31:0]);
    env.write(REG_RX_TIME_HI, 32'(start[TIME_WIDTH-1:32]));
    env.set_op_ctrl(32'h12);
    env.command(1 << CMD_RX_START, effect);
    env.wait_clocks(200);
    env.command(1 << CMD_ABORT, effect);
    wait_done("aborted receive");
    expect_counter(3, "aborted receive");

    // Immediate receive that times out in silence
    info("receive that times out");
    env.set_op_ctrl(32'h10);
    env.command(1 << CMD_RX_START, effect);
    env.wait_clocks(2000);
    wait_done("timed-out receive");
    expect_counter(4, "timed-out receive");

    // Transmit refused by the transmitter at arming
    info("transmit refused at arming");
    env.write(REG_PRE_SYMBOLS, 32'd8);
    env.command(1 << CMD_TX_START, effect);
    wait_done("refused transmit");
    env.write(REG_PRE_SYMBOLS, 32'd16);
    expect_counter(5, "refused transmit");

    // Refused command while busy moves nothing
    info("command refused while busy");
    env.command(1 << CMD_RX_START, effect);
    env.command(1 << CMD_TX_START, effect);
    wait_done("receive with a refused command");
    expect_counter(6, "refused command");

    // A commit inside an operation that never started wins over its advance
    info("commit while a transmit waits, then abort");
    commit($urandom());
    start = env.time_at(env.sys.cycle + 100000);
    env.write(REG_TX_TIME_LO, start[31:0]);
    env.write(REG_TX_TIME_HI, 32'(start[TIME_WIDTH-1:32]));
    env.set_op_ctrl(32'h11);
    env.command(1 << CMD_TX_START, effect);
    env.wait_clocks(100);
    commit($urandom());
    env.wait_clocks(100);
    env.command(1 << CMD_ABORT, effect);
    wait_done("commit then abort");
    expect_counter(0, "commit then abort");

    // Check a commit right behind a late command
    // It cancels the advance only from the third clock after the command, in
    // which an armed transmit would have captured the counter.
    info("commit directly after a late transmit");
    start = env.time_at(env.sys.cycle - 100);
    env.write(REG_TX_TIME_LO, start[31:0]);
    env.write(REG_TX_TIME_HI, 32'(start[TIME_WIDTH-1:32]));
    env.command(1 << CMD_TX_START, command_clock);
    env.command(1 << CMD_KEY_COMMIT, effect);
    info($sformatf("commit %0d clocks after the command", effect - command_clock));
    wait_done("commit after a late transmit");
    expect_counter(effect - command_clock >= 3 ? 0 : 1, "commit after a late transmit");
    env.set_op_ctrl(32'h10);
  endtask
endclass
