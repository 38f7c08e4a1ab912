// Two-way ranging round tests

typedef struct {
  logic [TIME_WIDTH-1:0] stamp;
  logic [31:0] flags;
  logic [31:0] quality;
  logic [31:0] angle;
} mnr_test_record_t;

class mnr_test_round_base extends mnr_test_rx_base;
  // Second instance, created by the testbench top under +peer
  static mnr_tb_env peer;

  localparam logic [63:0] TX_BASE = 64'h4_0000;
  localparam logic [63:0] RX_BASE = 64'h8_0000;
  localparam int BUF_STRIDE = 'h400;
  localparam int ROUND_WINDOW = 32;
  localparam int FIRST_WINDOW = 400;

  // Round plan and channel
  bit double_sided;
  int code_len = 31;
  int pre_symbols = 16;
  int sts_pulses = 0;
  int payload_len = 4;
  longint distance = 100;
  int tx_delay[2];
  int rx_delay[2];
  longint reply_delay;
  longint window_delay;
  mnr_model_pkg::mnr_model_frame base_frame;
  byte unsigned payloads[2][ROUND_MESSAGES_MAX][$];
  bit round_over;
  logic [127:0] key;
  logic [95:0] nonce;
  logic [31:0] round_base[2];

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Instance 0 is the initiator, instance 1 the responder
  function mnr_tb_env side(int index);
    return (index == 0) ? env : peer;
  endfunction

  function int messages();
    return double_sided ? 3 : 2;
  endfunction

  // Message m is sent by the initiator when m is even
  function bit sends(int index, int message);
    return (message % 2 == 0) == (index == 0);
  endfunction

  // Join the DAC of each instance to the ADCs of the other
  task automatic connect();
    longint error_units;
    if (peer == null) mnr_tb_log::fail("round tests need +peer");
    env.adc.dac  = peer.dac;
    peer.adc.dac = env.dac;
    env.calibrate_time(error_units);
    peer.calibrate_time(error_units);
    measure_command_latency();
  endtask

  task automatic set_channel();
    env.adc.set_loopback(distance, 96);
    peer.adc.set_loopback(distance, 96);
    env.adc.set_offset(0.0, 8179, 0);
    peer.adc.set_offset(0.0, 8179, 0);
  endtask

  // Offset from the launch to the transmit timestamp of an instance
  function longint stamp_offset(int index);
    return longint'(UNITS_PER_SAMPLE) * 8 * code_len * (pre_symbols + DELIM_SYMBOLS) +
        PULSE_GROUP_DELAY_UNITS + tx_delay[index];
  endfunction

  // Time of the responder's time base minus the initiator's
  function longint base_skew();
    return longint'(mnr_pkg::time_diff(peer.time_at(env.sys.cycle), env.time_at(env.sys.cycle)));
  endfunction

  // Pick the frame, delays and payloads of one round
  function void plan_round();
    longint frame_samples;
    base_frame = make_frame(code_len, pre_symbols, payload_len);
    base_frame.cfg.sts_pulses = SYMBOL_COUNT_WIDTH'(sts_pulses);
    frame_samples = env.board.tx_model.frame_samples(base_frame);
    for (int index = 0; index < 2; index++) begin
      tx_delay[index] = $urandom_range(0, 2047);
      rx_delay[index] = $urandom_range(0, 2047);
      for (int message = 0; message < ROUND_MESSAGES_MAX; message++) begin
        payloads[index][message].delete();
        for (int n = 0; n < payload_len; n++) payloads[index][message].push_back(8'($urandom()));
      end
    end

    // Leave time for the receive to finish, then open the next window eight symbols early
    reply_delay  = longint'(UNITS_PER_SAMPLE) * (frame_samples + 10000);
    window_delay = reply_delay - longint'(UNITS_PER_SAMPLE) * 8 * code_len * (pre_symbols + 16);
  endfunction

  // Frame of one message as the model sees it
  function mnr_model_pkg::mnr_model_frame message_frame(int index, int message);
    mnr_model_pkg::mnr_model_frame frame = new();
    frame.cfg = base_frame.cfg;
    frame.code = base_frame.code;
    frame.cfg.tx_ant_delay = 16'(tx_delay[index]);
    frame.payload = payloads[index][message];
    frame.key = key;
    frame.nonce = nonce;
    frame.counter = round_base[index] + 32'(32 * message);
    return frame;
  endfunction

  // Load one instance with the round descriptor
  task automatic configure(int index);
    mnr_tb_env target = side(index);
    mnr_model_pkg::mnr_model_frame frame = message_frame(index, 0);
    logic [63:0] rx_buffer = RX_BASE;
    target.load_frame(frame, TX_BASE);
    for (int message = 0; message < ROUND_MESSAGES_MAX; message++)
      foreach (payloads[index][message][n])
        target.memory.write_byte(TX_BASE + 64'(message * BUF_STRIDE + n),
                                 payloads[index][message][n]);
    target.write(REG_RX_ANT_DELAY, 32'(rx_delay[index]));
    target.write(REG_RX_WINDOW, FIRST_WINDOW);
    target.write(REG_RX_DELIM_LIMIT, 32'd64);
    target.write(REG_RX_BUF_ADDR_LO, rx_buffer[31:0]);
    target.write(REG_RX_BUF_ADDR_HI, rx_buffer[63:32]);
    target.write(REG_RX_BUF_LEN, 32'd1023);
    target.write(REG_ROUND_CTRL, 32'(index) | 32'(double_sided) << 1);
    target.write(REG_ROUND_REPLY_DELAY, 32'(reply_delay));
    target.write(REG_ROUND_RX_DELAY, 32'(window_delay));
    target.write(REG_ROUND_RX_WINDOW, ROUND_WINDOW);
    target.write(REG_ROUND_BUF_STRIDE, BUF_STRIDE);
    target.set_op_ctrl(32'h10);
    target.write(REG_IRQ_STATUS, 32'h7F);
  endtask

  // Commit the same key on both instances
  task automatic commit_keys(logic [31:0] base);
    longint unsigned effect;
    key   = {$urandom(), $urandom(), $urandom(), $urandom()};
    nonce = {$urandom(), $urandom(), $urandom()};
    for (int index = 0; index < 2; index++) begin
      mnr_tb_env target = side(index);
      for (int word = 0; word < 4; word++)
      target.write(REG_KEY0 + 12'(4 * word), key[127-32*word-:32]);
      for (int word = 0; word < 3; word++)
      target.write(REG_NONCE0 + 12'(4 * word), nonce[95-32*word-:32]);
      target.write(REG_COUNTER_BASE, base);
      target.command(1 << CMD_KEY_COMMIT, effect);
    end
  endtask

  task automatic read_record(int index, int message, output mnr_test_record_t record);
    mnr_tb_env target = side(index);
    logic [31:0] words[4];
    for (int word = 0; word < 4; word++)
      target.read(REG_RECORD0 + 12'(16 * message + 4 * word), words[word]);
    record.stamp   = {words[1][7:0], words[0]};
    record.flags   = words[1];
    record.quality = words[2];
    record.angle   = words[3];
  endtask

  // Start both ends, the responder first, and wait for both to finish
  task automatic run_both(longint timeout, output logic [31:0] irq[2],
                          output longint unsigned start_cycle);
    longint unsigned effect;
    logic [31:0] seen0;
    logic [31:0] seen1;
    peer.command(1 << CMD_ROUND_START, effect);
    env.command(1 << CMD_ROUND_START, start_cycle);
    fork
      env.wait_irq(32'h1 << IRQ_ROUND_DONE | 32'h1 << IRQ_ABORT_DONE, timeout, seen0);
      peer.wait_irq(32'h1 << IRQ_ROUND_DONE | 32'h1 << IRQ_ABORT_DONE, timeout, seen1);
    join
    irq[0] = seen0;
    irq[1] = seen1;
  endtask

  // Clocks a round may take, with every window running to its bound
  function longint round_clocks();
    return (longint'(messages()) * reply_delay + longint'(UNITS_PER_SAMPLE) * 8 * code_len *
            FIRST_WINDOW) / UNITS_PER_CLOCK + 60000;
  endfunction

  // Check a received stamp against the sender's stamp and the channel
  function void check_flight(int index, int message, logic [TIME_WIDTH-1:0] sent,
                             logic [TIME_WIDTH-1:0] received, string what);
    longint skew = (index == 1) ? base_skew() : -base_skew();
    longint expected = longint'(sent) - tx_delay[1-index] + skew +
        longint'(UNITS_PER_SAMPLE) * distance - rx_delay[index];
    longint error_units = longint'(mnr_pkg::time_diff(received, TIME_WIDTH'(expected)));
    if (error_units < -1 || error_units > 1)
      error($sformatf(
            "%s: message %0d received at 0x%010h, expected 0x%010h +/- 1 (error %0d units)",
            what,
            message,
            received,
            TIME_WIDTH'(expected),
            error_units
            ));
  endfunction

  // Check a reply stamp and its DAC samples against the launch rule
  function void check_reply(int index, int message, logic [TIME_WIDTH-1:0] previous,
                            logic [TIME_WIDTH-1:0] sent, string what);
    mnr_tb_env target = side(index);
    mnr_model_pkg::mnr_model_frame frame = message_frame(index, message);
    longint raw = longint'(previous) + reply_delay - stamp_offset(index);
    logic [TIME_WIDTH-1:0] launch = TIME_WIDTH'(((raw + 63) >>> 6) << 6);
    logic [TIME_WIDTH-1:0] expected = TIME_WIDTH'(longint'(launch) + stamp_offset(index));
    longint unsigned launch_cycle = target.cycle_at(launch);
    if (sent != expected)
      error($sformatf(
            "%s: message %0d sent at 0x%010h, launch rule gives 0x%010h",
            what,
            message,
            sent,
            expected
            ));
    frame.cfg.tx_delayed = 1'b1;
    frame.cfg.tx_time = launch;
    void'(target.board.check_tx(
        frame,
        launch_cycle - 20,
        launch_cycle + frame_clocks(
            frame
        ),
        $sformatf(
            "%s: message %0d", what, message)
    ));
  endfunction

  // List the receive buffer bytes that were written, to locate a misplaced payload
  function void show_buffer(int index);
    mnr_tb_env target = side(index);
    logic [63:0] addr;
    string line = "";
    int shown = 0;
    if (target.memory.mem.first(addr))
      do
      if (addr >= RX_BASE && addr < RX_BASE + 64'(ROUND_MESSAGES_MAX * BUF_STRIDE) && shown < 32) begin
        line = {line, $sformatf(" %0h:%02h", addr - RX_BASE, target.memory.mem[addr])};
        shown++;
      end
      while (target.memory.mem.next(
          addr
      ));
    info($sformatf(
         "instance %0d: %0d write bursts, last in clock %0d, receive buffer%s",
         index,
         target.memory.write_bursts,
         target.memory.last_write_cycle,
         line
         ));
  endfunction

  // Distance in units from the records of both ends
  function real measured_flight(mnr_test_record_t records[2][ROUND_MESSAGES_MAX]);
    real round_a = real'(mnr_pkg::time_diff(records[0][1].stamp, records[0][0].stamp));
    real reply_b = real'(mnr_pkg::time_diff(records[1][1].stamp, records[1][0].stamp));
    real round_b;
    real reply_a;
    if (!double_sided) return (round_a - reply_b) / 2.0;
    round_b = real'(mnr_pkg::time_diff(records[1][2].stamp, records[1][1].stamp));
    reply_a = real'(mnr_pkg::time_diff(records[0][2].stamp, records[0][1].stamp));
    return (round_a * round_b - reply_a * reply_b) / (round_a + round_b + reply_a + reply_b);
  endfunction

  // The channel holds both antenna delays, so the air path is shorter by their mean
  function real true_flight();
    return real'(UNITS_PER_SAMPLE * distance) -
        real'(tx_delay[0] + rx_delay[0] + tx_delay[1] + rx_delay[1]) / 2.0;
  endfunction

  // Check both ends after a round that lost message lost (or none for -1)
  task automatic check_round(int lost, logic [31:0] irq[2], longint unsigned start_cycle,
                             logic [31:0] start_counts[2][NUM_COUNTERS], logic [31:0] counters[2],
                             string what);
    mnr_test_record_t records[2][ROUND_MESSAGES_MAX];
    int failed_at[2];
    logic [TIME_WIDTH-1:0] first_launch;

    // Work out where each end stops
    for (int index = 0; index < 2; index++) begin
      failed_at[index] = -1;
      if (lost >= 0) begin
        if (!sends(index, lost)) failed_at[index] = lost;
        else if (lost + 1 < messages()) failed_at[index] = lost + 1;
      end
    end

    for (int index = 0; index < 2; index++) begin
      mnr_tb_env target = side(index);
      string end_name = $sformatf("%s, %s", what, (index == 0) ? "initiator" : "responder");
      int increments[NUM_COUNTERS];
      logic [31:0] expected_status;
      logic [31:0] irq_expected;
      logic [31:0] counter;

      // Status, interrupt and counters
      if (failed_at[index] < 0) begin
        expected_status = 32'h2 | 32'(messages() - 1) << 4;
        irq_expected = 32'h1 << IRQ_ROUND_DONE;
      end else begin
        expected_status = 32'h4 | 32'(failed_at[index]) << 4 | 32'(CNT_RX_TIMEOUT) << 8;
        irq_expected = 32'h1 << IRQ_ROUND_DONE | 32'h1 << IRQ_ERROR;
      end
      target.expect_reg(REG_ROUND_STATUS, expected_status, $sformatf("%s: ROUND_STATUS", end_name));
      if ((irq[index] & ~(32'h1 << IRQ_RX_TIMESTAMP)) != irq_expected)
        error($sformatf(
              "%s: IRQ_STATUS 0x%02h, expected 0x%02h besides RX_TIMESTAMP",
              end_name,
              irq[index],
              irq_expected
              ));
      increments = '{default: 0};
      if (failed_at[index] >= 0) increments[CNT_RX_TIMEOUT] = 1;
      target.expect_counters(start_counts[index], increments, end_name);
      target.read(REG_COUNTER, counter);
      if (sts_pulses != 0 && counter != counters[index] + 32'(32 * messages()))
        error($sformatf(
              "%s: COUNTER 0x%08h, expected 0x%08h",
              end_name,
              counter,
              counters[index] + 32'(32 * messages())
              ));
      if (sts_pulses == 0 && counter != counters[index])
        error($sformatf("%s: COUNTER moved without a sequence", end_name));

      // Records
      for (int message = 0; message < ROUND_MESSAGES_MAX; message++) begin
        mnr_test_record_t record;
        logic [31:0] flags;
        read_record(index, message, record);
        records[index][message] = record;
        if (message >= messages() || (failed_at[index] >= 0 && message > failed_at[index])) begin
          if (record.flags != 0 || record.stamp != 0 || record.quality != 0 || record.angle != 0)
            error($sformatf("%s: record %0d is not clear", end_name, message));
          continue;
        end
        if (message == failed_at[index]) begin
          if (record.flags[9:8] != 2'b00)
            error($sformatf(
                  "%s: record %0d of the failed receive has flags 0x%04h",
                  end_name,
                  message,
                  record.flags[14:8]
                  ));
          continue;
        end
        if (sends(index, message)) flags = 32'h3 << 8;
        else flags = 32'h1 << 8 | 32'h3 << 10 | 32'(sts_pulses != 0) << 12;
        if (record.flags[14:8] != flags[14:8])
          error($sformatf(
                "%s: record %0d flags 0x%04h, expected 0x%04h",
                end_name,
                message,
                record.flags[14:8],
                flags[14:8]
                ));
      end
    end

    // Poll on the DAC port, then the timestamps message by message
    first_launch = env.board.tx_model.launch_time(message_frame(0, 0), env.time_at(start_cycle));
    void'(env.board.check_tx(
        message_frame(
            0, 0
        ),
        start_cycle,
        start_cycle + frame_clocks(
            message_frame(0, 0)
        ),
        $sformatf(
            "%s: message 0", what)
    ));
    if (records[0][0].stamp != TIME_WIDTH'(longint'(first_launch) + stamp_offset(0)))
      error($sformatf(
            "%s: poll stamp 0x%010h, expected 0x%010h",
            what,
            records[0][0].stamp,
            TIME_WIDTH'(longint'(first_launch) + stamp_offset(
                0
            ))
            ));
    for (int message = 0; message < messages(); message++) begin
      int sender = (message % 2 == 0) ? 0 : 1;
      int receiver = 1 - sender;
      if (message > 0 && (failed_at[sender] < 0 || failed_at[sender] > message))
        check_reply(sender, message, records[sender][message-1].stamp,
                    records[sender][message].stamp, what);
      if (failed_at[receiver] < 0 || failed_at[receiver] > message)
        check_flight(receiver, message, records[sender][message].stamp,
                     records[receiver][message].stamp, what);
    end

    // Payloads that arrived
    for (int message = 0; message < messages(); message++) begin
      int sender = (message % 2 == 0) ? 0 : 1;
      int receiver = 1 - sender;
      if (failed_at[receiver] >= 0 && failed_at[receiver] <= message) continue;
      foreach (payloads[sender][message][n]) begin
        logic [7:0] seen = side(receiver).memory.read_byte(RX_BASE + 64'(message * BUF_STRIDE + n));
        if (seen != payloads[sender][message][n]) begin
          error($sformatf(
                "%s: message %0d payload byte %0d is 0x%02h, sent 0x%02h",
                what,
                message,
                n,
                seen,
                payloads[sender][message][n]
                ));
          show_buffer(receiver);
          break;
        end
      end
    end

    // Distance from the records
    if (lost < 0) begin
      real measured = measured_flight(records);
      real truth = true_flight();
      real limit = double_sided ? 2.0 : 1.0;
      info($sformatf(
           "%s: flight %.2f units, truth %.2f units, error %.2f mm",
           what,
           measured,
           truth,
           (measured - truth) * 15.65e-12 * 299792458.0 * 1000.0
           ));
      if (measured - truth > limit || truth - measured > limit)
        error($sformatf("%s: flight error above %.0f units", what, limit));
    end
  endtask

  // Run one round, losing message lost on the air (-1 for none)
  task automatic one_round(int lost, string what);
    logic [31:0] start_counts[2][NUM_COUNTERS];
    logic [31:0] counters[2];
    logic [31:0] irq[2];
    longint unsigned start_cycle;

    plan_round();
    info($sformatf(
         "%s: %s, L %0d, N %0d, P %0d, LENGTH %0d, distance %0d samples, reply %0d units, lost %0d",
         what,
         double_sided ? "double-sided" : "single-sided",
         code_len,
         pre_symbols,
         sts_pulses,
         payload_len,
         distance,
         reply_delay,
         lost
         ));
    info($sformatf(
         "%s: antenna delays TX %0d and %0d, RX %0d and %0d units",
         what,
         tx_delay[0],
         tx_delay[1],
         rx_delay[0],
         rx_delay[1]
         ));
    configure(0);
    configure(1);
    set_channel();
    for (int index = 0; index < 2; index++) begin
      mnr_tb_env target = side(index);
      target.read_counters(start_counts[index]);
      target.read(REG_COUNTER, counters[index]);
      round_base[index] = counters[index];
      target.dac.clear();
    end

    // Silence the receiving end of the lost message
    if (lost == 0) peer.adc.mode = ADC_SILENT;
    if (lost == 1) env.adc.mode = ADC_SILENT;
    round_over = 0;
    fork
      if (lost == 2) begin
        while (peer.dac.open_frame == null && !round_over) @(posedge peer.sys.clk);
        peer.adc.mode = ADC_SILENT;
      end
    join_none

    run_both(round_clocks(), irq, start_cycle);
    round_over = 1;
    if (!irq[0][IRQ_ROUND_DONE] || !irq[1][IRQ_ROUND_DONE]) begin
      error($sformatf("%s: ROUND_DONE missing (IRQ_STATUS 0x%02h and 0x%02h)", what, irq[0], irq[1]
            ));
      recover_both(what);
      return;
    end
    env.wait_clocks(20);
    check_round(lost, irq, start_cycle, start_counts, counters, what);
    recover_both(what);
  endtask

  // Abort whatever still runs and silence both channels
  task automatic recover_both(string what);
    for (int index = 0; index < 2; index++) begin
      mnr_tb_env target = side(index);
      logic [31:0] status;
      longint unsigned effect;
      bit idle;
      longint unsigned idle_cycle;
      target.read(REG_STATUS, status);
      if (status[4]) begin
        info($sformatf("%s: aborting instance %0d, STATUS 0x%02h", what, index, status));
        target.command(1 << CMD_ABORT, effect);
        target.wait_idle(200, idle, idle_cycle);
      end
      target.write(REG_IRQ_STATUS, 32'h7F);
    end
  endtask

  function void read_plan();
    int value;
    if ($value$plusargs("double=%d", value)) double_sided = value != 0;
    if ($value$plusargs("sts=%d", value)) sts_pulses = value;
    if ($value$plusargs("code=%d", value)) code_len = value;
  endfunction
endclass

class mnr_test_round_pair extends mnr_test_round_base;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    int rounds = 1;
    void'($value$plusargs("rounds=%d", rounds));
    read_plan();
    connect();
    if (sts_pulses != 0) commit_keys($urandom());
    for (int round = 0; round < rounds; round++) begin
      distance = $urandom_range(80, 300);
      payload_len = $urandom_range(1, 8);
      one_round(-1, $sformatf("round %0d", round));
    end
  endtask
endclass

class mnr_test_round_lost extends mnr_test_round_base;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    int lost = 0;
    logic [31:0] counters[2];
    void'($value$plusargs("lost=%d", lost));
    read_plan();
    connect();
    if (sts_pulses != 0) commit_keys($urandom());
    distance = $urandom_range(80, 300);
    one_round(lost, $sformatf("message %0d lost", lost));

    // Run a clean round and compare the stored counters
    info("clean round after the loss");
    one_round(-1, "clean round");
    env.read(REG_COUNTER, counters[0]);
    peer.read(REG_COUNTER, counters[1]);
    if (counters[0] != counters[1])
      error($sformatf("stored counters 0x%08h and 0x%08h are out of step", counters[0], counters[1]
            ));
  endtask
endclass

class mnr_test_round_reset extends mnr_test_round_base;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Reset one end while the round runs, then read ID in the first clock the port allows
  task automatic reset_in_round(int victim, int message);
    mnr_tb_env target = side(victim);
    mnr_tb_env other = side(1 - victim);
    logic [31:0] start_counts[NUM_COUNTERS];
    logic [31:0] irq;
    logic [31:0] value;
    longint unsigned effect;
    longint unsigned limit;
    longint error_units;
    int increments[NUM_COUNTERS];
    string what = $sformatf(
        "%s reset in message %0d", (victim == 0) ? "initiator" : "responder", message
    );

    plan_round();
    configure(0);
    configure(1);
    set_channel();
    other.read_counters(start_counts);
    peer.command(1 << CMD_ROUND_START, effect);
    env.command(1 << CMD_ROUND_START, effect);

    // Wait until the victim works on the chosen message
    limit = env.sys.cycle + round_clocks();
    do begin
      target.read(REG_ROUND_STATUS, value, 1);
      target.wait_clocks(50);
    end while (value[5:4] != 2'(message) && env.sys.cycle < limit);
    target.wait_clocks($urandom_range(100, 2000));
    info($sformatf("%s: reset asserted, ROUND_STATUS 0x%03h", what, value));
    target.reset(4);
    target.read(REG_ID, value, 1);
    info($sformatf(
         "%s: first read accepted %0d clocks after the release",
         what,
         target.host.read_cycle - target.release_cycle
         ));
    if (value != 32'h4D4E_5255)
      error($sformatf("%s: ID reads 0x%08h after the reset", what, value));
    target.calibrate_time(error_units);
    if (error_units != 0)
      error($sformatf("%s: time base %0d units off a restart from zero", what, error_units));
    target.expect_reg(REG_STATUS, 32'h0, $sformatf("%s: STATUS", what));
    target.expect_reg(REG_ROUND_STATUS, 32'h0, $sformatf("%s: ROUND_STATUS", what));
    for (int word = 0; word < 4 * ROUND_MESSAGES_MAX; word++)
      target.expect_reg(REG_RECORD0 + 12'(4 * word), 32'h0, $sformatf(
                        "%s: record word %0d", what, word));
    for (int counter = 0; counter < NUM_COUNTERS; counter++)
      target.expect_reg(REG_COUNTER0 + 12'(4 * counter), 32'h0, $sformatf(
                        "%s: %s", what, mnr_tb_regmap::counter_name(counter)));
    if (target.dac.open_frame != null)
      error($sformatf("%s: DAC enable high after the reset", what));

    // The other end waits in vain for the next message, or finishes if nothing was left
    other.wait_irq(32'h1 << IRQ_ROUND_DONE, round_clocks(), irq);
    if (!irq[IRQ_ROUND_DONE]) begin
      error($sformatf("%s: the other end raised no ROUND_DONE", what));
      recover_both(what);
      return;
    end
    other.read(REG_ROUND_STATUS, value);
    increments = '{default: 0};
    if (value[2]) increments[CNT_RX_TIMEOUT] = 1;
    if (value[2] && value[11:8] != 4'(CNT_RX_TIMEOUT))
      error($sformatf("%s: other end ROUND_STATUS 0x%03h, cause not RX_TIMEOUT", what, value));
    info($sformatf("%s: other end ROUND_STATUS 0x%03h", what, value));
    other.expect_counters(start_counts, increments, what);
    recover_both(what);
  endtask

  virtual task run();
    read_plan();
    double_sided = 1;
    connect();
    distance = $urandom_range(80, 300);
    reset_in_round(1, 1);
    reset_in_round(0, 1);
    reset_in_round(1, 0);

    // A clean round after the resets
    connect();
    one_round(-1, "clean round after the resets");
  endtask
endclass
