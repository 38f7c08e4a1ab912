// Event counter tests

class mnr_test_counters extends mnr_test_rx_base;
  logic [31:0] start_counts[NUM_COUNTERS];
  int increments[NUM_COUNTERS];

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  task automatic snapshot();
    env.read_counters(start_counts);
    increments = '{default: 0};
  endtask

  // Wait for the block to go idle, then compare the counters
  task automatic settle_and_check(string what, longint timeout = 5000);
    bit idle;
    longint unsigned idle_cycle;
    env.wait_idle(timeout, idle, idle_cycle);
    if (!idle) begin
      error($sformatf("%s: still busy after %0d clocks", what, timeout));
      recover(what);
    end
    env.wait_clocks(20);
    env.expect_counters(start_counts, increments, what);
    env.write(REG_IRQ_STATUS, 32'h7F);
  endtask

  task automatic immediate_tx(mnr_model_pkg::mnr_model_frame frame, logic [63:0] buffer,
                              output longint unsigned effect);
    frame.cfg.tx_delayed = 1'b0;
    env.set_op_ctrl(32'h10);
    env.load_frame(frame, buffer);
    env.command(1 << CMD_TX_START, effect);
  endtask

  // Refused start with a sequence length off the grid
  task automatic count_config_error();
    longint unsigned effect;
    info("CONFIG_ERROR: TX_START with STS_PULSES 100");
    snapshot();
    env.write(REG_STS_PULSES, 32'd100);
    env.command(1 << CMD_TX_START, effect);
    env.write(REG_STS_PULSES, 32'd0);
    increments[CNT_CONFIG_ERROR] = 1;
    settle_and_check("CONFIG_ERROR");
  endtask

  task automatic count_late_tx();
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, 0);
    longint unsigned effect;
    info("LATE_TX: launch 1000 samples in the past");
    snapshot();
    delayed_launch(frame, -64 * 1000, effect);
    increments[CNT_LATE_TX] = 1;
    settle_and_check("LATE_TX");
    env.set_op_ctrl(32'h10);
  endtask

  task automatic count_abort();
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, 2);
    longint unsigned effect;
    info("ABORT: abort 500 clocks into a frame");
    immediate_tx(frame, 64'h3000, effect);
    env.wait_clocks(500);
    abort_and_check("ABORT");
  endtask

  task automatic count_rx_timeout();
    longint unsigned effect;
    info("RX_TIMEOUT: silent receive of 4 symbol periods");
    env.adc.mode = ADC_SILENT;
    env.write(REG_CODE_LEN, 32'd31);
    rx_config(4, 64, 0);
    snapshot();
    env.command(1 << CMD_RX_START, effect);
    increments[CNT_RX_TIMEOUT] = 1;
    settle_and_check("RX_TIMEOUT", 20000);
  endtask

  task automatic count_dma_error();
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, 6);
    longint unsigned effect;
    info("DMA_ERROR: payload fetch answered with SLVERR");
    env.memory.error_low  = 64'h7000;
    env.memory.error_high = 64'h8000;
    snapshot();
    immediate_tx(frame, 64'h7000, effect);
    increments[CNT_DMA_ERROR] = 1;
    settle_and_check("DMA_ERROR", frame_clocks(frame));
    env.memory.error_low  = '1;
    env.memory.error_high = '0;
  endtask

  // The stall is lifted as soon as the error shows, so the off request does not time out too
  task automatic count_dma_timeout();
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, 0);
    longint unsigned effect;
    logic [31:0] irq;
    info("DMA_TIMEOUT: RF port stalled, BUS_TIMEOUT 1000 clocks");
    env.write(REG_BUS_TIMEOUT, 32'd1000);
    env.rf.stalled = 1;
    snapshot();
    immediate_tx(frame, 64'h3000, effect);
    env.wait_irq(32'h1 << IRQ_ERROR, frame_clocks(frame), irq);
    env.rf.stalled = 0;
    increments[CNT_DMA_TIMEOUT] = 1;
    settle_and_check("DMA_TIMEOUT", frame_clocks(frame));
    env.write(REG_BUS_TIMEOUT, 32'd4096);
  endtask

  task automatic count_tx_underrun();
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, 4);
    longint unsigned effect;
    info("TX_UNDERRUN: payload memory slower than the frame");
    env.write(REG_BUS_TIMEOUT, 32'hFFFF);
    env.memory.min_delay = 30000;
    env.memory.max_delay = 30000;
    snapshot();
    immediate_tx(frame, 64'h5000, effect);
    increments[CNT_TX_UNDERRUN] = 1;
    settle_and_check("TX_UNDERRUN", frame_clocks(frame) + 2000);

    // Let the late burst land
    env.wait_clocks(32000);
    env.memory.min_delay = 1;
    env.memory.max_delay = 20;
    env.write(REG_BUS_TIMEOUT, 32'd4096);
  endtask

  // Loop a frame back and receive it with a given buffer length
  task automatic loop_frame(mnr_model_pkg::mnr_model_frame frame, int buffer_len, bit flip_payload,
                            string what, int window = 1024);
    logic [TIME_WIDTH-1:0] tx_stamp;
    longint unsigned effect;
    longint delay;
    logic [31:0] irq;
    send(frame, tx_stamp);
    delay = env.board.tx_model.frame_samples(frame) + 9000;
    if (flip_payload) begin
      longint first = longint'(launch_index) + env.board.tx_model.payload_start(frame);
      env.adc.add_flip(first, first + 128 * 2 * 8 * frame.payload_len());
    end
    env.adc.set_loopback(delay, 96);
    env.adc.set_offset(0.0, 8179, 0);
    rx_config(window, 4112, 0);
    env.write(REG_RX_BUF_LEN, 32'(buffer_len));
    snapshot();
    env.command(1 << CMD_RX_START, effect);
    wait_rx(delay / 3 + frame_clocks(frame) + 30000, irq);
    if (!irq[IRQ_RX_DONE])
      error($sformatf("%s: RX_DONE not raised (IRQ_STATUS 0x%02h)", what, irq));
  endtask

  task automatic count_header_error();
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, 8);
    // Close the window before the header, because a header error inside it returns the receive to
    // acquisition
    info("HEADER_ERROR: LENGTH 8 against RX_BUF_LEN 4, window 64");
    loop_frame(frame, 4, 0, "HEADER_ERROR", 64);
    increments[CNT_HEADER_ERROR] = 1;
    settle_and_check("HEADER_ERROR");
    env.adc.mode = ADC_SILENT;
  endtask

  task automatic count_payload_error();
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, 4);
    info("PAYLOAD_ERROR: first half of the coded payload inverted on the air");
    loop_frame(frame, 1023, 1, "PAYLOAD_ERROR");
    increments[CNT_PAYLOAD_ERROR] = 1;
    settle_and_check("PAYLOAD_ERROR");
    env.adc.mode = ADC_SILENT;
    env.adc.flip_first.delete();
    env.adc.flip_last.delete();
  endtask

  // Endless preamble, so a detection is never followed by a delimiter
  task automatic start_preamble_rx(int window, int delim_limit, output longint unsigned effect);
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, 0);
    env.load_frame(frame, 64'h3000);
    env.adc.set_preamble(frame.code, 3 * longint'(env.sys.cycle) + 300, 96);
    rx_config(window, delim_limit, 0);
    env.command(1 << CMD_RX_START, effect);
  endtask

  // The window closes before the delimiter limit, so the timeout ends the receive
  task automatic count_delim_timeout();
    longint unsigned effect;
    info("DELIM_TIMEOUT: preamble only, window 24 and delimiter limit 40 symbol periods");
    snapshot();
    start_preamble_rx(24, 40, effect);
    increments[CNT_DELIM_TIMEOUT] = 1;
    settle_and_check("DELIM_TIMEOUT", 40000);
    env.adc.mode = ADC_SILENT;
  endtask

  // Lift an RF stall after the detection, so the settle marks samples invalid mid-estimate. The
  // estimator restarts, but a restart from settle time alone counts no AGC_RESTART.
  task automatic count_agc_restart();
    longint unsigned effect;
    logic [31:0] status;
    longint unsigned limit;
    info("settle restart: receive enable request held until the delimiter wait");
    env.write(REG_BUS_TIMEOUT, 32'hFFFF);
    env.rf.stalled = 1;
    snapshot();
    start_preamble_rx(24, 40, effect);
    limit = env.sys.cycle + 20000;
    do begin
      env.read(REG_STATUS, status, 1);
      env.wait_clocks(8);
    end while (status[3:0] != 4'(SEQ_RX_DELIMITER) && env.sys.cycle < limit);
    if (status[3:0] != 4'(SEQ_RX_DELIMITER))
      error($sformatf("settle restart: no detection, STATUS 0x%02h", status));
    env.wait_clocks(200);
    env.rf.stalled = 0;
    increments[CNT_DELIM_TIMEOUT] = 1;
    settle_and_check("settle restart", 40000);
    env.adc.mode = ADC_SILENT;
    env.write(REG_BUS_TIMEOUT, 32'd4096);
  endtask

  // A refused command in every clock around the transmitter's own refusal counts two
  task automatic count_two_in_one_clock();
    for (int shift = 1; shift <= 6; shift++) begin
      mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, 0);
      longint unsigned effect;
      longint unsigned second;
      info($sformatf("two CONFIG_ERROR events: CODE_LEN 20, second TX_START %0d clocks later", shift
           ));
      env.set_op_ctrl(32'h10);
      env.load_frame(frame, 64'h3000);
      env.write(REG_CODE_LEN, 32'd20);
      snapshot();
      timed_command(1 << CMD_TX_START, env.sys.cycle + 100, effect);
      timed_command(1 << CMD_TX_START, effect + longint'(shift), second);
      increments[CNT_CONFIG_ERROR] = 2;
      settle_and_check($sformatf("two CONFIG_ERROR, shift %0d", shift));
    end
    env.write(REG_CODE_LEN, 32'd31);
  endtask

  virtual task run();
    longint error_units;
    env.calibrate_time(error_units);
    measure_command_latency();
    env.write(REG_IRQ_STATUS, 32'h7F);
    count_config_error();
    count_late_tx();
    count_abort();
    count_rx_timeout();
    count_dma_error();
    count_dma_timeout();
    count_tx_underrun();
    count_header_error();
    count_payload_error();
    count_delim_timeout();
    count_agc_restart();
    count_two_in_one_clock();
  endtask
endclass
