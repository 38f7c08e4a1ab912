// Sequencer tests

class mnr_test_seq_abort extends mnr_test_tx_lanes;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Abort and check the exit bound, the DAC and the counters
  task automatic abort_and_check(string what);
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    longint unsigned effect;
    bit idle;
    longint unsigned idle_cycle;
    logic [31:0] rx_status;

    env.read_counters(start_counts);
    env.command(1 << CMD_ABORT, effect);
    env.wait_idle(64, idle, idle_cycle);
    if (!idle) error($sformatf("%s: still busy 64 clocks after ABORT", what));
    else info($sformatf("%s: idle %0d clocks after ABORT", what, idle_cycle - effect));
    env.wait_clocks(64);
    if (env.board.count_samples(effect + 64, env.sys.cycle) != 0)
      error($sformatf("%s: DAC active more than 64 clocks after ABORT", what));
    increments = '{default: 0};
    increments[CNT_ABORT] = 1;
    env.expect_counters(start_counts, increments, what);

    // A timestamp published before the abort raised RX_TIMESTAMP with TS_VALID
    env.read(REG_RX_STATUS, rx_status);
    env.expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ABORT_DONE | 32'h1 << IRQ_ERROR |
                   32'(rx_status[6]) << IRQ_RX_TIMESTAMP, $sformatf("%s: IRQ_STATUS", what),
                   ~(32'h1 << IRQ_TX_DONE | 32'h1 << IRQ_RX_DONE));
    clear_irq();
  endtask

  virtual task run();
    mnr_model_pkg::mnr_model_frame frame;
    longint unsigned effect;
    longint error_units;

    env.calibrate_time(error_units);
    measure_command_latency();

    // Abort while waiting for a launch
    info("abort while waiting for the launch");
    frame = make_frame(31, 16, 0);
    delayed_launch(frame, 192 * 100000, effect);
    env.wait_clocks(300);
    abort_and_check("wait for launch");
    env.set_op_ctrl(32'h10);

    // Abort at several points of a frame
    for (int round = 0; round < 4; round++) begin
      int delay = $urandom_range(20, 14000);
      frame = make_frame(31, 16, 1);
      env.load_frame(frame, 64'h8000);
      env.command(1 << CMD_TX_START, effect);
      env.wait_clocks(delay);
      info($sformatf("abort %0d clocks into a frame", delay));
      abort_and_check($sformatf("transmit %0d", round));
    end

    // Send a clean frame
    frame = make_frame(127, 16, 2);
    env.load_frame(frame, 64'h8100);
    env.command(1 << CMD_TX_START, effect);
    transmit(frame, effect, "frame after aborts");
  endtask
endclass

class mnr_test_seq_busy extends mnr_test_tx_lanes;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    mnr_model_pkg::mnr_model_frame frame;
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    longint unsigned effect;
    longint unsigned ignored;
    longint error_units;

    env.calibrate_time(error_units);

    // Command while transmitting
    frame = make_frame(31, 16, 2);
    env.load_frame(frame, 64'h9000);
    env.read_counters(start_counts);
    env.command(1 << CMD_TX_START, effect);
    env.wait_clocks(3000);
    info("TX_START and RX_START while transmitting");
    env.command(1 << CMD_TX_START, ignored);
    env.command(1 << CMD_RX_START, ignored);
    env.command(1 << CMD_TX_START | 1 << CMD_RX_START, ignored);
    env.expect_reg(REG_STATUS, 32'h50 | 32'(SEQ_TX_RUN), "STATUS while transmitting", 32'h5F);
    transmit(frame, effect, "frame with refused commands");
    increments = '{default: 0};
    increments[CNT_CONFIG_ERROR] = 3;
    env.expect_counters(start_counts, increments, "commands while transmitting");

    // Command while waiting for a launch
    info("TX_START while waiting for a launch");
    measure_command_latency();
    frame = make_frame(31, 16, 0);
    env.read_counters(start_counts);
    delayed_launch(frame, 192 * 6000, effect);
    env.wait_clocks(100);
    env.command(1 << CMD_TX_START, ignored);
    transmit(frame, effect, "delayed frame with a refused command");
    increments = '{default: 0};
    increments[CNT_CONFIG_ERROR] = 1;
    env.expect_counters(start_counts, increments, "command while waiting");
    env.set_op_ctrl(32'h10);
  endtask
endclass

class mnr_test_dma_stall extends mnr_test_seq_abort;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Send a frame whose payload fetch cannot finish and check one counter moved
  task automatic starved_frame(string what, logic [63:0] buffer);
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, 4);
    logic [31:0] start_counts[NUM_COUNTERS];
    logic [31:0] end_counts[NUM_COUNTERS];
    longint unsigned effect;
    bit idle;
    longint unsigned idle_cycle;
    int total = 0;

    env.load_frame(frame, buffer);
    env.read_counters(start_counts);
    env.command(1 << CMD_TX_START, effect);
    env.wait_idle(frame_clocks(frame) + 2000, idle, idle_cycle);
    if (!idle) error($sformatf("%s: still busy after the frame time", what));
    env.read_counters(end_counts);
    for (int counter = 0; counter < NUM_COUNTERS; counter++)
      total += int'(end_counts[counter] - start_counts[counter]);
    if (total != 1 || end_counts[CNT_DMA_TIMEOUT] - start_counts[CNT_DMA_TIMEOUT] +
        end_counts[CNT_TX_UNDERRUN] - start_counts[CNT_TX_UNDERRUN] != 1)
      error($sformatf(
            "%s: %0d counter increments, DMA_TIMEOUT +%0d, TX_UNDERRUN +%0d",
            what,
            total,
            end_counts[CNT_DMA_TIMEOUT] - start_counts[CNT_DMA_TIMEOUT],
            end_counts[CNT_TX_UNDERRUN] - start_counts[CNT_TX_UNDERRUN]
            ));
    clear_irq();
  endtask

  virtual task run();
    mnr_model_pkg::mnr_model_frame frame;
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    logic [31:0] status;
    longint unsigned effect;
    longint error_units;

    env.calibrate_time(error_units);
    env.write(REG_BUS_TIMEOUT, 32'd200);

    // Stall read data for good
    info("read data stalled, bus timeout 200 clocks");
    env.memory.stall_r = 1;
    starved_frame("stalled fetch", 64'hA000);
    env.expect_reg(REG_STATUS, 32'h20, "STATUS with a timed-out read open", 32'h30);

    // Fail at once while the timed-out read is open
    info("second frame while the read is still open");
    starved_frame("frame behind an open timeout", 64'hA100);

    // Abort without waiting on the bus
    info("abort with the bus stalled");
    frame = make_frame(31, 16, 4);
    env.load_frame(frame, 64'hA200);
    env.command(1 << CMD_TX_START, effect);
    env.wait_clocks(400);
    env.read(REG_STATUS, status);
    if (status[4]) abort_and_check("abort with the bus stalled");

    // Release the stall and let the pending state clear
    info("stall released");
    env.memory.stall_r = 0;
    env.wait_clocks(500);
    env.expect_reg(REG_STATUS, 32'h0, "STATUS after the late data", 32'h30);

    // Drop a late SLVERR uncounted
    info("SLVERR arriving after the bus timeout");
    env.memory.error_low  = 64'hB000;
    env.memory.error_high = 64'hC000;
    env.memory.min_delay  = 1000;
    env.memory.max_delay  = 1000;
    starved_frame("late SLVERR", 64'hB000);
    env.read_counters(start_counts);
    env.wait_clocks(1500);
    increments = '{default: 0};
    env.expect_counters(start_counts, increments, "after the late SLVERR landed");

    // Send a clean frame
    env.memory.error_low  = '1;
    env.memory.error_high = '0;
    env.memory.min_delay  = 1;
    env.memory.max_delay  = 20;
    env.write(REG_BUS_TIMEOUT, 32'd4096);
    frame = make_frame(31, 16, 5);
    env.load_frame(frame, 64'hD000);
    env.command(1 << CMD_TX_START, effect);
    transmit(frame, effect, "frame after the stalls");
  endtask
endclass
