// Transmitter tests

class mnr_test_tx_frames extends mnr_tb_test;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    mnr_model_pkg::mnr_model_frame frames[$];
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    longint unsigned effect;
    longint error_units;
    int extra = 2;
    int unaligned = 0;

    // Pick fixed corners and random frames
    void'($value$plusargs("frames=%d", extra));
    void'($value$plusargs("unaligned=%d", unaligned));
    frames.push_back(make_frame(31, 16, 0));
    frames.push_back(make_frame(127, 16, 3, 16'h1234));
    frames.push_back(make_frame(31, 40, 17));
    frames.push_back(make_frame(127, 24, 1, 16'hFFFF));
    repeat (extra) frames.push_back(random_frame());

    env.calibrate_time(error_units);
    env.memory.configure_backpressure(50, 60, 1, 30);
    env.read_counters(start_counts);
    foreach (frames[index]) begin
      info($sformatf(
           "frame %0d: L %0d, N %0d, %0d payload bytes, antenna delay %0d",
           index,
           frames[index].code_len(),
           frames[index].pre_symbols(),
           frames[index].payload_len(),
           frames[index].cfg.tx_ant_delay
           ));
      env.load_frame(frames[index], 64'h1_0000 + 64'(index) * 64'h1_000);

      // Point TX_BUF_ADDR past the payload, which the DMA must fetch from the aligned address
      if (unaligned != 0) begin
        logic [63:0] address = frames[index].cfg.tx_buf_addr + 64'(1 + index % 7);
        env.write(REG_TX_BUF_ADDR_LO, address[31:0]);
        env.expect_reg(REG_TX_BUF_ADDR_LO, address[31:0], "TX_BUF_ADDR_LO low bits kept");
        info($sformatf("TX_BUF_ADDR 0x%0h, payload at 0x%0h", address, frames[index].cfg.tx_buf_addr
             ));
        frames[index].cfg.tx_buf_addr = address;
      end
      env.command(1 << CMD_TX_START, effect);
      transmit(frames[index], effect, $sformatf("frame %0d", index));
    end
    increments = '{default: 0};
    env.expect_counters(start_counts, increments, "after clean frames");
  endtask
endclass

class mnr_test_tx_lanes extends mnr_tb_test;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Delayed launch at a chosen arming difference
  task automatic delayed_launch(mnr_model_pkg::mnr_model_frame frame, longint difference,
                                output longint unsigned effect);
    longint unsigned target = env.sys.cycle + 200;
    frame.cfg.tx_delayed = 1'b1;
    frame.cfg.tx_time = TIME_WIDTH'(longint'(env.time_at(target)) + difference);
    env.load_frame(frame, 64'h2_0000);
    env.set_op_ctrl(32'h11);
    timed_command(1 << CMD_TX_START, target, effect);
  endtask

  virtual task run();
    longint error_units;
    env.calibrate_time(error_units);
    measure_command_latency();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, $urandom_range(0, 2));
      longint difference = longint'(UNITS_PER_CLOCK) * (TX_LEAD_CLOCKS + TX_ARM_CLOCKS +
                                                       $urandom_range(
          0, 40
      )) + UNITS_PER_SAMPLE * lane;
      longint unsigned effect;
      info($sformatf("launch on lane %0d, arming difference %0d units", lane, difference));
      delayed_launch(frame, difference, effect);
      transmit(frame, effect, $sformatf("lane %0d", lane));
    end
    env.set_op_ctrl(32'h10);
  endtask
endclass

class mnr_test_tx_late extends mnr_test_tx_lanes;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // One launch, late or not as the model says
  task automatic try_difference(longint difference, string what);
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, 0);
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    longint unsigned effect;
    logic [31:0] irq;
    bit idle;
    longint unsigned idle_cycle;
    bit late;

    env.read_counters(start_counts);
    delayed_launch(frame, difference, effect);
    late = env.board.tx_model.is_late(env.time_at(effect), frame.cfg.tx_time);
    info($sformatf(
         "%s: difference %0d units at the command, %s",
         what,
         longint'(mnr_pkg::time_diff(
             frame.cfg.tx_time, env.time_at(effect)
         )),
         late ? "late" : "on time"
         ));
    increments = '{default: 0};
    if (late) begin
      env.wait_idle(200, idle, idle_cycle);
      if (!idle) error($sformatf("%s: still busy after a late transmit", what));
      env.wait_clocks(50);
      if (env.board.count_samples(effect, env.sys.cycle) != 0)
        error($sformatf("%s: samples on the DAC after a late transmit", what));
      env.expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR, $sformatf("%s: IRQ_STATUS", what),
                     ~(32'h1 << IRQ_TX_DONE));
      increments[CNT_LATE_TX] = 1;
      clear_irq();
    end else begin
      transmit(frame, effect, what);
    end
    env.expect_counters(start_counts, increments, what);
  endtask

  virtual task run();
    longint lead = longint'(UNITS_PER_CLOCK) * (TX_LEAD_CLOCKS + TX_ARM_CLOCKS);
    longint error_units;
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    longint unsigned effect;
    bit idle;
    longint unsigned idle_cycle;
    mnr_model_pkg::mnr_model_frame frame;

    env.calibrate_time(error_units);
    measure_command_latency();

    // Try differences around the lead
    try_difference(lead - UNITS_PER_CLOCK, "one clock short");
    try_difference(lead - UNITS_PER_SAMPLE, "one sample short");
    try_difference(lead, "exactly the lead");
    try_difference(lead + UNITS_PER_SAMPLE, "one sample over");
    try_difference(lead + UNITS_PER_CLOCK, "one clock over");

    // Try differences that wrap
    try_difference(-longint'(UNITS_PER_SAMPLE), "just passed");
    try_difference(-longint'(env.time_at(env.sys.cycle)) - 64 * 1000, "passed, before zero");
    try_difference(longint'(1) << 39, "2^39 ahead");

    // Wait just under 2^39 ahead, then abort
    info("launch 2^39 - 64 units ahead, then abort");
    env.read_counters(start_counts);
    frame = make_frame(31, 16, 0);
    delayed_launch(frame, (longint'(1) << 39) - UNITS_PER_SAMPLE, effect);
    env.wait_clocks(500);
    env.expect_reg(REG_STATUS, 32'h10 | 32'(SEQ_TX_WAIT), "STATUS while waiting far ahead", 32'h1F);
    env.command(1 << CMD_ABORT, effect);
    env.wait_idle(64, idle, idle_cycle);
    if (!idle) error("still busy 64 clocks after ABORT");
    increments = '{default: 0};
    increments[CNT_ABORT] = 1;
    env.expect_counters(start_counts, increments, "abort of a far launch");
    env.set_op_ctrl(32'h10);
  endtask
endclass

class mnr_test_tx_underrun extends mnr_tb_test;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    mnr_model_pkg::mnr_model_frame frame;
    logic [31:0] start_counts[NUM_COUNTERS];
    logic [31:0] end_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    longint unsigned effect;
    longint error_units;
    logic [31:0] irq;
    bit idle;
    longint unsigned idle_cycle;
    int total;

    env.calibrate_time(error_units);
    env.write(REG_BUS_TIMEOUT, 32'hFFFF);

    // Delay the payload past its use
    info("payload memory slower than the frame");
    env.memory.min_delay = 30000;
    env.memory.max_delay = 30000;
    frame = make_frame(31, 16, 4);
    env.load_frame(frame, 64'h5000);
    env.read_counters(start_counts);
    env.command(1 << CMD_TX_START, effect);
    env.wait_irq(32'h1 << IRQ_ERROR, frame_clocks(frame) + 2000, irq);
    env.wait_idle(2000, idle, idle_cycle);
    if (!idle) error("still busy after the underrun");
    env.wait_clocks(20);
    void'(env.board.check_tx(frame, effect, env.sys.cycle, "underrun frame", 1));
    increments = '{default: 0};
    increments[CNT_TX_UNDERRUN] = 1;
    env.expect_counters(start_counts, increments, "slow payload");
    clear_irq();

    // Let the late burst land
    env.wait_clocks(32000);
    env.memory.min_delay = 1;
    env.memory.max_delay = 20;

    // Send a clean frame
    frame = make_frame(31, 16, 4);
    env.load_frame(frame, 64'h6000);
    env.command(1 << CMD_TX_START, effect);
    transmit(frame, effect, "frame after the slow payload");

    // Answer the payload fetch with SLVERR
    info("payload fetch answered with SLVERR");
    env.memory.error_low = 64'h7000;
    env.memory.error_high = 64'h8000;
    frame = make_frame(31, 16, 6);
    env.load_frame(frame, 64'h7000);
    env.read_counters(start_counts);
    env.command(1 << CMD_TX_START, effect);
    env.wait_irq(32'h1 << IRQ_ERROR, frame_clocks(frame) + 2000, irq);
    env.wait_idle(frame_clocks(frame), idle, idle_cycle);
    if (!idle) error("still busy after the payload error");
    env.wait_clocks(20);
    void'(env.board.check_tx(frame, effect, env.sys.cycle, "payload error frame", 1));
    env.read_counters(end_counts);
    total = 0;
    for (int counter = 0; counter < NUM_COUNTERS; counter++)
      total += int'(end_counts[counter] - start_counts[counter]);
    if (total != 1 || end_counts[CNT_DMA_ERROR] - start_counts[CNT_DMA_ERROR] +
        end_counts[CNT_TX_UNDERRUN] - start_counts[CNT_TX_UNDERRUN] != 1)
      error($sformatf(
            "payload error: %0d counter increments, DMA_ERROR +%0d, TX_UNDERRUN +%0d",
            total,
            end_counts[CNT_DMA_ERROR] - start_counts[CNT_DMA_ERROR],
            end_counts[CNT_TX_UNDERRUN] - start_counts[CNT_TX_UNDERRUN]
            ));
    clear_irq();

    // Send a clean frame
    env.memory.error_low = '1;
    env.memory.error_high = '0;
    frame = make_frame(31, 16, 2);
    env.load_frame(frame, 64'h9000);
    env.command(1 << CMD_TX_START, effect);
    transmit(frame, effect, "frame after the payload error");
  endtask
endclass
