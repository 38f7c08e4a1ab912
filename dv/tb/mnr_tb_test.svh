// Test base and frame choices

class mnr_tb_frame_choice;
  rand int code_len;
  rand int pre_symbols;
  rand int payload_len;
  rand int tx_ant_delay;

  constraint code_c {
    code_len dist {
      31 := 2,
      127 := 2,
      [32 : 126] := 1
    };
  }
  constraint preamble_c {pre_symbols inside {[16 : 40]};}
  constraint payload_c {
    payload_len dist {
      0 := 2,
      [1 : 4] := 2,
      [5 : 24] := 1
    };
  }
  constraint delay_c {tx_ant_delay inside {[0 : 16'hFFFF]};}
endclass

class mnr_tb_test;
  string name;
  mnr_tb_env env;
  mnr_tb_frame_choice choice;
  int command_latency = -1;

  function new(string name, mnr_tb_env env);
    this.name = name;
    this.env = env;
    choice = new();
  endfunction

  virtual task run();
    mnr_tb_log::fail("test has no body");
  endtask

  function void info(string message);
    mnr_tb_log::info(name, message);
  endfunction

  function void error(string message);
    mnr_tb_log::error(name, message);
  endfunction

  // Build a frame with random code and payload
  function mnr_model_pkg::mnr_model_frame make_frame(int code_len, int pre_symbols, int payload_len,
                                                     int ant_delay = 0);
    mnr_model_pkg::mnr_model_frame frame = new();
    frame.cfg.code_len = CODE_LEN_WIDTH'(code_len);
    frame.cfg.pre_symbols = SYMBOL_COUNT_WIDTH'(pre_symbols);
    frame.cfg.sts_pulses = '0;
    frame.cfg.tx_header = HEADER_FIELD_BITS'(payload_len | ($urandom_range(0, 15) << 10));
    frame.cfg.tx_ant_delay = 16'(ant_delay);
    frame.code.delete();
    for (int k = 0; k < code_len; k++) frame.code.push_back(int'($urandom_range(0, 2)) - 1);

    // Keep the first element non-zero so the launch sample is visible
    if (frame.code[0] == 0) frame.code[0] = 1;
    frame.payload.delete();
    for (int n = 0; n < payload_len; n++) frame.payload.push_back(8'($urandom()));
    return frame;
  endfunction

  function mnr_model_pkg::mnr_model_frame random_frame();
    if (!choice.randomize()) mnr_tb_log::fail("frame choice did not randomize");
    return make_frame(choice.code_len, choice.pre_symbols, choice.payload_len, choice.tx_ant_delay);
  endfunction

  // Bound the clocks of a frame
  function longint frame_clocks(mnr_model_pkg::mnr_model_frame frame);
    return env.board.tx_model.frame_samples(frame) / NUM_LANES + 200;
  endfunction

  // Measure the clocks from a quick command write to its effect
  task automatic measure_command_latency();
    longint unsigned start;
    longint unsigned effect;
    @(posedge env.sys.clk);
    start = env.sys.cycle;
    env.command(0, effect);
    command_latency = int'(effect - start);
    info($sformatf("command takes effect %0d clocks after its call", command_latency));
  endtask

  // Issue a command that takes effect in a chosen clock
  task automatic timed_command(int bits, longint unsigned effect_cycle,
                               output longint unsigned actual_cycle);
    if (command_latency < 0) measure_command_latency();
    while (env.sys.cycle + longint'(command_latency) < effect_cycle) @(posedge env.sys.clk);
    env.command(bits, actual_cycle);
    if (actual_cycle != effect_cycle)
      info($sformatf("command took effect in clock %0d, aimed at %0d", actual_cycle, effect_cycle));
  endtask

  // List the counters that moved since a snapshot
  task automatic moved_counters(logic [31:0] start_counts[NUM_COUNTERS], output string moved);
    logic [31:0] end_counts[NUM_COUNTERS];
    env.read_counters(end_counts);
    moved = "";
    for (int counter = 0; counter < NUM_COUNTERS; counter++)
      if (end_counts[counter] != start_counts[counter])
        moved = {moved, " ", mnr_tb_regmap::counter_name(counter)};
    if (moved == "") moved = " none";
  endtask

  // Clear IRQ_STATUS and check it reads back zero
  task automatic clear_irq();
    logic [31:0] value;
    env.write(REG_IRQ_STATUS, 32'h3F);
    env.read(REG_IRQ_STATUS, value);
    if (value != 0) error($sformatf("IRQ_STATUS reads 0x%02h after clearing", value));
  endtask

  // Transmit a loaded frame and compare the DAC port and the timestamp
  task automatic transmit(mnr_model_pkg::mnr_model_frame frame, longint unsigned command_cycle,
                          string what);
    logic [31:0] irq;
    logic [31:0] low;
    logic [31:0] high;
    logic [TIME_WIDTH-1:0] launch;
    logic [TIME_WIDTH-1:0] expected;

    launch = env.board.tx_model.launch_time(frame, env.time_at(command_cycle));
    env.wait_irq(32'h1 << IRQ_TX_DONE, longint'(env.cycle_at(launch
                 ) - env.sys.cycle) + frame_clocks(frame) + 2000, irq);
    if (!irq[IRQ_TX_DONE]) begin
      error($sformatf("%s: TX_DONE not raised (IRQ_STATUS 0x%02h)", what, irq));
      return;
    end
    env.wait_clocks(8);
    void'(env.board.check_tx(frame, command_cycle, env.sys.cycle, what));

    // Check the timestamp
    expected = env.board.tx_model.tx_timestamp(frame, launch);
    env.read(REG_TX_TS_LO, low);
    env.read(REG_TX_TS_HI, high);
    if ({high[7:0], low} != expected)
      error($sformatf("%s: TX_TS 0x%02h%08h, expected 0x%010h", what, high[7:0], low, expected));
    clear_irq();
  endtask
endclass
