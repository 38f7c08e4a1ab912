// First path placement tests

class mnr_test_fp_wrap extends mnr_test_rx_base;
  // Largest distance of RX_TS from the channel truth, half a sample
  localparam int TRUTH_LIMIT_UNITS = 32;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    mnr_model_pkg::mnr_model_adc_file reader = new();
    mnr_model_pkg::mnr_model_frame frame = new();
    mnr_model_pkg::mnr_model_rx_result expected;
    longint unsigned handshakes[$];
    logic [31:0] code_words[8];
    logic [31:0] irq;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] first_path;
    longint unsigned rx_cycle;
    longint unsigned effect;
    longint error_units;
    string path;
    real truth;
    real miss;
    int p_ref = 64;

    // Load the two-path stimulus
    if (!$value$plusargs("stimulus=%s", path)) mnr_tb_log::fail("no +stimulus=FILE given");
    if (!$value$plusargs("p_ref=%d", p_ref)) mnr_tb_log::fail("no +p_ref=N given");
    if (!reader.load(path)) mnr_tb_log::fail($sformatf("stimulus %s: %s", path, reader.error));
    reader.code(frame.code);
    frame.cfg.code_len = CODE_LEN_WIDTH'(frame.code.size());
    frame.cfg.pre_symbols = SYMBOL_COUNT_WIDTH'(reader.number("pre_symbols"));
    frame.cfg.p_ref = TAP_WIDTH'(p_ref);
    frame.cfg.rx_delayed = 1'b1;
    frame.cfg.dump_enable = 1'b1;
    info($sformatf("%s: L %0d, N %0d, paths %s, P_REF %0d", path, frame.code.size(),
                   frame.cfg.pre_symbols, reader.text("paths"), p_ref));

    // Program the receiver and play the file from its enable
    env.calibrate_time(error_units);
    code_words = '{default: '0};
    foreach (frame.code[k])
      code_words[k/16][2*(k%16)+:2] = (frame.code[k] > 0) ? 2'd1 : (frame.code[k] < 0) ? 2'd3 : 2'd0;
    for (int word = 0; word < 8; word++) env.write(REG_CODE0 + 12'(4 * word), code_words[word]);
    env.write(REG_CODE_LEN, 32'(frame.cfg.code_len));
    env.write(REG_PRE_SYMBOLS, 32'(frame.cfg.pre_symbols));
    env.write(REG_P_REF, 32'(p_ref));
    rx_config(1024, 4112, 1);
    rx_cycle = env.sys.cycle + 400;
    void'(env.adc.load_file(path, rx_cycle));
    start_rx_at(rx_cycle, effect);
    wait_rx(longint'(reader.clocks.size()) + 40000, irq);
    if (!irq[IRQ_RX_DONE]) begin
      error($sformatf("RX_DONE not raised (IRQ_STATUS 0x%02h)", irq));
      recover("stimulus");
      return;
    end

    // Compare the first path and the timestamp with the model
    rf_handshakes(handshakes);
    expected = predict(frame, rx_cycle, longint'(reader.clocks.size()), handshakes);
    env.read(REG_RX_FIRST_PATH, first_path);
    env.read(REG_RX_TS_LO, low);
    env.read(REG_RX_TS_HI, high);
    info($sformatf("RX_FIRST_PATH %0d (model %0d), RX_TS 0x%02h%08h (model 0x%010h)",
                   first_path[9:0], expected.fp_tap, high[7:0], low, expected.timestamp));
    if (int'(first_path[9:0]) != expected.fp_tap)
      error($sformatf("RX_FIRST_PATH %0d, model %0d", first_path[9:0], expected.fp_tap));
    if ({high[7:0], low} != expected.timestamp)
      error($sformatf("RX_TS 0x%02h%08h, model 0x%010h", high[7:0], low, expected.timestamp));

    // Hold the timestamp to the channel truth, which catches a whole symbol either way
    truth = real'(env.time_at(rx_cycle)) + reader.real_value("rmarker_a", 0);
    miss = real'({high[7:0], low}) - truth;
    info($sformatf("design minus truth %0.1f units", miss));
    if (miss > real'(TRUTH_LIMIT_UNITS) || miss < -real'(TRUTH_LIMIT_UNITS))
      error($sformatf("RX_TS is %0.1f units from the channel truth, limit %0d", miss,
                      TRUTH_LIMIT_UNITS));
    clear_irq();
    env.adc.mode = ADC_SILENT;
  endtask
endclass

class mnr_test_rx_refuse extends mnr_test_rx_base;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Start a receive and check whether it was refused
  task automatic try_start(int command, bit refuse, string what);
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    logic [31:0] status;
    longint unsigned effect;

    env.read_counters(start_counts);
    env.command(1 << command, effect);
    env.wait_clocks(8);
    env.read(REG_STATUS, status);
    info($sformatf("%s: STATUS 0x%02h, %s expected", what, status,
                   string'(refuse ? "refusal" : "a start")));
    if (status[4] == refuse)
      error($sformatf("%s: STATUS 0x%02h, the command was %s", what, status,
                      string'(refuse ? "accepted" : "refused")));
    increments = '{default: 0};
    increments[CNT_CONFIG_ERROR] = int'(refuse);
    if (!refuse) increments[CNT_ABORT] = 1;
    recover(what);
    env.expect_counters(start_counts, increments, what);
    clear_irq();
  endtask

  virtual task run();
    longint error_units;

    env.calibrate_time(error_units);
    env.adc.mode = ADC_SILENT;
    env.write(REG_CODE_LEN, 32'd31);
    rx_config(1024, 4112, 0);

    // P_REF at both limits, 1 and 8L - 62, and beyond them
    env.write(REG_P_REF, 32'd0);
    try_start(CMD_RX_START, 1'b1, "RX_START, P_REF 0");
    env.write(REG_P_REF, 32'd1);
    try_start(CMD_RX_START, 1'b0, "RX_START, P_REF 1");
    env.write(REG_P_REF, 32'd186);
    try_start(CMD_RX_START, 1'b0, "RX_START, P_REF 186 with L 31");
    env.write(REG_P_REF, 32'd187);
    try_start(CMD_RX_START, 1'b1, "RX_START, P_REF 187 with L 31");
    try_start(CMD_ROUND_START, 1'b1, "ROUND_START, P_REF 187 with L 31");
    env.write(REG_CODE_LEN, 32'd127);
    env.write(REG_P_REF, 32'd954);
    try_start(CMD_RX_START, 1'b0, "RX_START, P_REF 954 with L 127");
    env.write(REG_P_REF, 32'd955);
    try_start(CMD_RX_START, 1'b1, "RX_START, P_REF 955 with L 127");
    env.write(REG_P_REF, 32'd64);

    // Delimiter limit at and above 4,112 symbols
    env.write(REG_RX_DELIM_LIMIT, 32'd4113);
    try_start(CMD_RX_START, 1'b1, "RX_START, RX_DELIM_LIMIT 4113");
    try_start(CMD_ROUND_START, 1'b1, "ROUND_START, RX_DELIM_LIMIT 4113");
    env.write(REG_RX_DELIM_LIMIT, 32'd4112);
    try_start(CMD_RX_START, 1'b0, "RX_START, RX_DELIM_LIMIT 4112");
  endtask
endclass
