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
  localparam int CHANNEL_GAIN = 96;
  localparam int CARRIER_RATIO = 8179;
  localparam logic [31:0] TRACK_OFF = 32'h0E06_0804;
  localparam int TAIL_SYMBOLS = 40;

  // The requirements' timestamp accuracy of 3 cm in units, applied to every stamp and to the
  // distance once the channel has a fractional delay or the clocks an offset
  localparam real ACCURACY_UNITS = 0.03 / (15.65e-12 * 299792458.0);

  // Round plan and channel
  bit double_sided;
  int code_len = 31;
  int pre_symbols = 16;
  int sts_pulses = 0;
  int payload_len = 4;
  real distance = 100.0;
  bit fractional;
  int clock_rate[2];
  int tx_delay[2];
  int rx_delay[2];
  longint reply_delay;
  longint window_delay;
  mnr_model_pkg::mnr_model_frame base_frame;
  byte unsigned payloads[2][ROUND_MESSAGES_MAX][$];
  bit round_over;
  bit loops_off;
  int delim_limit = 64;
  longint unsigned rx_cycle;
  longint model_clocks;
  logic [127:0] key;
  logic [95:0] nonce;
  logic [31:0] round_base[2];

  // Instance that takes the initiator's role, 0 for env and 1 for peer
  int initiator_unit;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Role 0 is the initiator and role 1 the responder
  function int unit(int index);
    return index ^ initiator_unit;
  endfunction

  function mnr_tb_env side(int index);
    return (unit(index) == 0) ? env : peer;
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
    env.adc.channel  = new(peer.dac, 1, 0);
    peer.adc.channel = new(env.dac, 0, 1);
    env.calibrate_time(error_units);
    peer.calibrate_time(error_units);
    measure_command_latency();
  endtask

  // Both directions share the distance, and each gets its own carrier phase
  task automatic set_channel();
    env.adc.channel.configure(distance, CHANNEL_GAIN, CARRIER_RATIO, real'($urandom()) / 2.0 ** 32);
    peer.adc.channel.configure(distance, CHANNEL_GAIN, CARRIER_RATIO,
                               real'($urandom()) / 2.0 ** 32);
    env.adc.mode  = ADC_CHANNEL;
    peer.adc.mode = ADC_CHANNEL;
  endtask

  // A distance of whole samples between equal clocks keeps the loopback's one-unit rule
  function bit exact_channel();
    return !fractional && mnr_tb_channel::offset_ppm[0] == mnr_tb_channel::offset_ppm[1] &&
        mnr_tb_channel::phase_ps[0] == mnr_tb_channel::phase_ps[1];
  endfunction

  // Draw the distance in samples, with a fraction under +fraction=1
  function void draw_distance();
    distance = real'($urandom_range(80, 300));
    if (fractional) distance += real'($urandom()) / 2.0 ** 32;
  endfunction

  // Offset from the launch to the transmit timestamp of an instance
  function longint stamp_offset(int index);
    return longint'(UNITS_PER_SAMPLE) * 8 * code_len * (pre_symbols + DELIM_SYMBOLS) +
        PULSE_GROUP_DELAY_UNITS + tx_delay[index];
  endfunction

  // Real time of a port time of an instance, through its own clock
  function real port_time_ps(int index, logic [TIME_WIDTH-1:0] port_time);
    mnr_tb_env target = side(index);
    real clock = real'(target.zero_cycle) + real'(mnr_pkg::time_diff(
        port_time, target.time_at(target.zero_cycle)
    )) / real'(UNITS_PER_CLOCK);
    return mnr_tb_channel::sample_ps(unit(index), 3.0 * clock);
  endfunction

  // Port time of an instance at a real time, as units past its time base at the reset release
  function real units_at_ps(int index, real time_ps);
    mnr_tb_env target = side(index);
    real clock = mnr_tb_channel::sample_at_ps(unit(index), time_ps) / 3.0;
    return (clock - real'(target.zero_cycle)) * real'(UNITS_PER_CLOCK);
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
    target.write(REG_RX_DELIM_LIMIT, 32'(delim_limit));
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
    if (loops_off) target.write(REG_TRACK_CONFIG, TRACK_OFF);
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
    side(1).command(1 << CMD_ROUND_START, effect);
    side(0).command(1 << CMD_ROUND_START, start_cycle);
    fork
      side(0).wait_irq(32'h1 << IRQ_ROUND_DONE | 32'h1 << IRQ_ABORT_DONE, timeout, seen0);
      side(1).wait_irq(32'h1 << IRQ_ROUND_DONE | 32'h1 << IRQ_ABORT_DONE, timeout, seen1);
    join
    irq[0] = seen0;
    irq[1] = seen1;
  endtask

  // Clocks a round may take, with every window running to its bound
  function longint round_clocks();
    return (longint'(messages()) * reply_delay + longint'(UNITS_PER_SAMPLE) * 8 * code_len *
            FIRST_WINDOW) / UNITS_PER_CLOCK + 60000;
  endfunction

  // Check a received stamp against the sender's stamp carried over the channel in real time
  function void check_flight(int index, int message, logic [TIME_WIDTH-1:0] sent,
                             logic [TIME_WIDTH-1:0] received, string what);
    mnr_tb_env target = side(index);
    logic [TIME_WIDTH-1:0] peak = mnr_model_pkg::mnr_model_math::time_add(
        sent, -longint'(tx_delay[1-index])
    );
    real arrival_ps = port_time_ps(
        1 - index, peak
    ) + mnr_tb_channel::NOMINAL_PERIOD_PS / 3.0 * distance;
    real expected = units_at_ps(index, arrival_ps) - real'(rx_delay[index]);
    real seen = real'(mnr_pkg::time_diff(received, target.time_at(target.zero_cycle)));
    real error_units = seen - expected;
    // Allow for the rounding of the real-valued truth, so that a stamp exactly
    // one unit off still meets the one-unit limit
    real limit = (exact_channel() ? 1.0 : ACCURACY_UNITS) + 1.0e-6;
    info($sformatf(
         "%s: message %0d received at 0x%010h, %.4f units from the channel's arrival",
         what,
         message,
         received,
         error_units
         ));
    if (error_units < -limit || error_units > limit)
      error($sformatf(
            "%s: message %0d received %.2f units from the channel's arrival, limit %.2f",
            what,
            message,
            error_units,
            limit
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

  // Distance in units from the records of both ends. A single-sided round takes the responder's
  // reply onto the initiator's clock with the clock rate the initiator measured on the reply.
  function real measured_flight(mnr_test_record_t records[2][ROUND_MESSAGES_MAX]);
    real round_a = real'(mnr_pkg::time_diff(records[0][1].stamp, records[0][0].stamp));
    real reply_b = real'(mnr_pkg::time_diff(records[1][1].stamp, records[1][0].stamp));
    real round_b;
    real reply_a;
    if (!double_sided) return (round_a - reply_b * (1.0 - real'(clock_rate[0]) / 2.0 ** 32)) / 2.0;
    round_b = real'(mnr_pkg::time_diff(records[1][2].stamp, records[1][1].stamp));
    reply_a = real'(mnr_pkg::time_diff(records[0][2].stamp, records[0][1].stamp));
    return (round_a * round_b - reply_a * reply_b) / (round_a + round_b + reply_a + reply_b);
  endfunction

  // The channel holds both antenna delays, so the air path is shorter by their mean
  function real true_flight();
    return real'(UNITS_PER_SAMPLE) * distance -
        real'(tx_delay[0] + rx_delay[0] + tx_delay[1] + rx_delay[1]) / 2.0;
  endfunction

  // Check both ends after a round that lost message lost (or none for -1)
  task automatic check_round(int lost, logic [31:0] irq[2], longint unsigned start_cycle,
                             logic [31:0] start_counts[2][NUM_COUNTERS], logic [31:0] counters[2],
                             string what);
    mnr_tb_env initiator = side(0);
    mnr_test_record_t records[2][ROUND_MESSAGES_MAX];
    int failed_at[2];
    logic [TIME_WIDTH-1:0] first_launch;

    // With the loops off the model predicts the initiator's receive of the response
    if (loops_off && lost < 0) compare_stamp(what);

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
        // A receive that timed out published no header group, so LOCK_LOST stays clear
        if (message == failed_at[index]) begin
          if (record.flags[9:8] != 2'b00 || record.flags[15])
            error($sformatf(
                  "%s: record %0d of the failed receive has flags 0x%02h",
                  end_name,
                  message,
                  record.flags[15:8]
                  ));
          continue;
        end
        if (sends(index, message)) flags = 32'h3 << 8;
        else flags = 32'h1 << 8 | 32'h3 << 10 | 32'(sts_pulses != 0) << 12;
        if (record.flags[15:8] != flags[15:8])
          error($sformatf(
                "%s: record %0d flags 0x%02h, expected 0x%02h",
                end_name,
                message,
                record.flags[15:8],
                flags[15:8]
                ));
      end
    end

    // Poll on the DAC port, then the timestamps message by message
    first_launch =
        initiator.board.tx_model.launch_time(message_frame(0, 0), initiator.time_at(start_cycle));
    void'(initiator.board.check_tx(
        message_frame(
            0, 0
        ),
        start_cycle,
        initiator.cycle_at(
            first_launch
        ) + frame_clocks(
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
      real measured;
      real truth = true_flight();
      real limit = exact_channel() ? (double_sided ? 2.0 : 1.0) : ACCURACY_UNITS;
      for (int index = 0; index < 2; index++) begin
        logic [31:0] rate;
        int own = unit(index);
        int other = unit(1 - index);
        real offset = mnr_tb_channel::offset_ppm[other] - mnr_tb_channel::offset_ppm[own];
        side(index).read(REG_RX_CLOCK_RATE, rate);
        clock_rate[index] = int'(rate);
        info($sformatf(
             "%s: %s measured the clock rate %.3f ppm, the clocks differ by %.3f ppm",
             what,
             (index == 0) ? "initiator" : "responder",
             real'(clock_rate[index]) / 2.0 ** 32 * 1.0e6,
             offset
             ));
      end
      measured = measured_flight(records);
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
    mnr_tb_env initiator = side(0);
    mnr_tb_env responder = side(1);
    logic [31:0] start_counts[2][NUM_COUNTERS];
    logic [31:0] counters[2];
    logic [31:0] irq[2];
    longint unsigned start_cycle;

    plan_round();
    info($sformatf(
         "%s: %s, L %0d, N %0d, P %0d, LENGTH %0d, distance %.4f samples, reply %0d units, lost %0d",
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
    if (lost == 0) responder.adc.mode = ADC_SILENT;
    if (lost == 1) initiator.adc.mode = ADC_SILENT;
    round_over = 0;
    fork
      if (lost == 2) begin
        while (responder.dac.open_frame == null && !round_over) @(posedge responder.sys.clk);
        responder.adc.mode = ADC_SILENT;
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

  // Initiator's receive of the response, for the model
  task automatic find_response_window();
    mnr_test_record_t poll;
    logic [TIME_WIDTH-1:0] window_start;
    longint unsigned first;

    // The receive starts in the first clock at or past the poll stamp plus the delay
    read_record(0, 0, poll);
    window_start = mnr_model_pkg::mnr_model_math::time_add(poll.stamp, window_delay);
    first = side(0).cycle_at(window_start);
    if (side(0).time_at(first) != window_start) first++;
    rx_cycle = first;
    model_clocks = symbol_clocks(base_frame, longint'(ROUND_WINDOW + TAIL_SYMBOLS)) +
        env.board.tx_model.frame_samples(base_frame) / NUM_LANES;
    info($sformatf("the initiator's response window opens in clock %0d", rx_cycle));
  endtask

  // The model predicts the initiator's receive of the response, on the stream it was given
  function mnr_model_pkg::mnr_model_rx_result model_at(int limit);
    mnr_model_pkg::mnr_model_frame frame = message_frame(1, 1);
    longint unsigned handshakes[$];
    frame.cfg.rx_window = 16'(ROUND_WINDOW);
    frame.cfg.rx_delim_limit = SYMBOL_COUNT_WIDTH'(limit);
    frame.cfg.rx_ant_delay = 16'(rx_delay[0]);
    rf_handshakes(handshakes);
    return predict(frame, rx_cycle, model_clocks, handshakes, 0);
  endfunction

  // With the loops off the model predicts the initiator's receive of the response bit for bit
  task automatic compare_stamp(string what);
    mnr_model_pkg::mnr_model_rx_result expected;
    mnr_test_record_t response;
    find_response_window();
    expected = model_at(delim_limit);
    read_record(0, 1, response);
    info($sformatf(
         "%s: response stamp 0x%010h, HEADER_OK %0d, model 0x%010h, HEADER_OK %0d, detect frame %0d, last delimiter %0d",
         what,
         response.stamp,
         response.flags[10],
         expected.timestamp,
         expected.header_ok,
         expected.detect_frame,
         expected.last_delim_frame
         ));
    if (response.stamp != expected.timestamp || response.flags[10] != expected.header_ok)
      error($sformatf(
            "%s: response stamp 0x%010h with HEADER_OK %0d, the model gives 0x%010h with %0d",
            what,
            response.stamp,
            response.flags[10],
            expected.timestamp,
            expected.header_ok
            ));
  endtask

  function void read_plan();
    int value;
    if ($value$plusargs("double=%d", value)) double_sided = value != 0;
    if ($value$plusargs("sts=%d", value)) sts_pulses = value;
    if ($value$plusargs("code=%d", value)) code_len = value;
    if ($value$plusargs("fraction=%d", value)) fractional = value != 0;
    if ($value$plusargs("track=%d", value)) loops_off = value == 0;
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
      draw_distance();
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
    draw_distance();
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
    draw_distance();
    reset_in_round(1, 1);
    reset_in_round(0, 1);
    reset_in_round(1, 0);

    // A clean round after the resets
    connect();
    one_round(-1, "clean round after the resets");
  endtask
endclass

class mnr_test_round_wrap extends mnr_test_round_base;
  localparam longint TIME_SPAN = longint'(1) << TIME_WIDTH;
  localparam longint START_MARGIN_CLOCKS = 100;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Load the responder's time base so that it wraps halfway between the poll and the reply. The
  // value is kept on a sample, because the load clears bits 5:0.
  task automatic load_responder_time();
    longint ahead = stamp_offset(
        1
    ) + longint'(real'(UNITS_PER_SAMPLE) * distance) + reply_delay / 2 +
        longint'(UNITS_PER_CLOCK) * START_MARGIN_CLOCKS;
    logic [TIME_WIDTH-1:0] value =
        TIME_WIDTH'(TIME_SPAN - ahead) & ~TIME_WIDTH'(UNITS_PER_SAMPLE - 1);
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned load_cycle;
    longint unsigned read_cycle;
    longint error_units;

    // Write the value, then read it back against the load clock
    peer.write(REG_TIME_LO, value[31:0]);
    peer.write(REG_TIME_HI, 32'(value[TIME_WIDTH-1:32]), 4'hF, 1);
    load_cycle = peer.host.write_cycle + 2;
    peer.read(REG_TIME_LO, low, 1);
    read_cycle = peer.host.read_cycle;
    peer.read(REG_TIME_HI, high, 1);
    peer.time_adjust = 0;
    peer.time_adjust = longint'(mnr_pkg::time_diff(value, peer.time_at(load_cycle)));
    error_units = longint'(mnr_pkg::time_diff({high[7:0], low}, peer.time_at(read_cycle)));
    info($sformatf(
         "responder time base loaded with 0x%010h, %0d units before the wrap, read 0x%02h%08h",
         value,
         ahead,
         high[7:0],
         low
         ));
    if (error_units != 0)
      error($sformatf(
            "time base reads %0d units off the load 0x%010h in the second clock after the write",
            error_units,
            value
            ));
    peer.calibrate_time(error_units);
  endtask

  virtual task run();
    logic [31:0] start_counts[2][NUM_COUNTERS];
    logic [31:0] counters[2];
    logic [31:0] irq[2];
    longint unsigned start_cycle;
    mnr_test_record_t received;
    mnr_test_record_t sent;

    read_plan();
    connect();
    if (sts_pulses != 0) commit_keys($urandom());
    draw_distance();
    plan_round();
    info($sformatf(
         "%s round across the responder's wrap, L %0d, N %0d, P %0d, distance %.4f samples, reply %0d units",
         double_sided ? "double-sided" : "single-sided",
         code_len,
         pre_symbols,
         sts_pulses,
         distance,
         reply_delay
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
    load_responder_time();

    // Run the round and check it as any other
    run_both(round_clocks(), irq, start_cycle);
    if (!irq[0][IRQ_ROUND_DONE] || !irq[1][IRQ_ROUND_DONE]) begin
      error($sformatf("ROUND_DONE missing (IRQ_STATUS 0x%02h and 0x%02h)", irq[0], irq[1]));
      recover_both("wrap");
      return;
    end
    env.wait_clocks(20);
    check_round(-1, irq, start_cycle, start_counts, counters, "wrap");

    // The wrap must lie between the poll's arrival and the reply's launch
    read_record(1, 0, received);
    read_record(1, 1, sent);
    info($sformatf(
         "responder received the poll at 0x%010h and replied at 0x%010h", received.stamp, sent.stamp
         ));
    if (!(received.stamp > sent.stamp && sent.stamp < TIME_WIDTH'(reply_delay)))
      error("the responder's time base did not wrap between the poll and the reply");
    recover_both("wrap");
  endtask
endclass

class mnr_test_round_reset_both extends mnr_test_round_base;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Both ends are reset together, each on its own clock, then read in the first clock allowed
  task automatic reset_both(int message);
    logic [31:0] value;
    longint unsigned effect;
    longint unsigned limit;
    string what = $sformatf("both ends reset in message %0d", message);

    plan_round();
    configure(0);
    configure(1);
    set_channel();
    peer.command(1 << CMD_ROUND_START, effect);
    env.command(1 << CMD_ROUND_START, effect);

    // Wait until the initiator works on the chosen message
    limit = env.sys.cycle + round_clocks();
    do begin
      env.read(REG_ROUND_STATUS, value, 1);
      env.wait_clocks(50);
    end while (value[5:4] != 2'(message) && env.sys.cycle < limit);
    env.wait_clocks($urandom_range(100, 2000));
    info($sformatf(
         "%s: reset asserted, initiator ROUND_STATUS 0x%03h, DAC enables %0b and %0b",
         what,
         value,
         env.dac.vif.dac_enable,
         peer.dac.vif.dac_enable
         ));
    fork
      env.reset($urandom_range(1, 5));
      peer.reset($urandom_range(1, 5));
    join
    fork
      check_after_reset(0, what);
      check_after_reset(1, what);
    join
  endtask

  task automatic check_after_reset(int index, string what);
    mnr_tb_env target = side(index);
    string end_name = $sformatf("%s, %s", what, (index == 0) ? "initiator" : "responder");
    logic [31:0] value;
    longint error_units;

    target.read(REG_ID, value, 1);
    info($sformatf(
         "%s: first read accepted %0d clocks after the release",
         end_name,
         target.host.read_cycle - target.release_cycle
         ));
    if (value != 32'h4D4E_5255)
      error($sformatf("%s: ID reads 0x%08h after the reset", end_name, value));
    target.calibrate_time(error_units);
    if (error_units != 0)
      error($sformatf("%s: time base %0d units off a restart from zero", end_name, error_units));
    target.expect_reg(REG_STATUS, 32'h0, $sformatf("%s: STATUS", end_name));
    target.expect_reg(REG_ROUND_STATUS, 32'h0, $sformatf("%s: ROUND_STATUS", end_name));
    target.expect_reg(REG_IRQ_STATUS, 32'h0, $sformatf("%s: IRQ_STATUS", end_name));
    for (int word = 0; word < 4 * ROUND_MESSAGES_MAX; word++)
      target.expect_reg(REG_RECORD0 + 12'(4 * word), 32'h0, $sformatf(
                        "%s: record word %0d", end_name, word));
    for (int counter = 0; counter < NUM_COUNTERS; counter++)
      target.expect_reg(REG_COUNTER0 + 12'(4 * counter), 32'h0, $sformatf(
                        "%s: %s", end_name, mnr_tb_regmap::counter_name(counter)));
    if (target.dac.open_frame != null)
      error($sformatf("%s: DAC enable high after the reset", end_name));
  endtask

  virtual task run();
    read_plan();
    double_sided = 1;
    connect();
    draw_distance();
    reset_both(0);
    reset_both(1);

    // A clean round after the resets
    connect();
    if (sts_pulses != 0) commit_keys($urandom());
    one_round(-1, "clean round after the resets");
  endtask
endclass

class mnr_test_round_delim extends mnr_test_round_base;
  localparam int SEARCH_BELOW = 4;
  localparam int SEARCH_ABOVE = 12;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  function bit received_first(mnr_model_pkg::mnr_model_rx_result expected);
    return expected.confirmed && expected.detections == 1 && expected.delim_timeouts == 0;
  endfunction

  // Run one round with a delimiter limit on the initiator and find its receive clock
  task automatic attempt(int limit, output logic [31:0] irq[2],
                         output logic [31:0] start_counts[2][NUM_COUNTERS],
                         output logic [31:0] counters[2], output longint unsigned start_cycle);
    loops_off   = 1;
    delim_limit = 64;
    configure(0);
    configure(1);
    delim_limit = limit;
    env.write(REG_RX_DELIM_LIMIT, 32'(limit));
    set_channel();
    for (int index = 0; index < 2; index++) begin
      mnr_tb_env target = side(index);
      target.read_counters(start_counts[index]);
      target.read(REG_COUNTER, counters[index]);
      round_base[index] = counters[index];
      target.dac.clear();
    end
    run_both(round_clocks(), irq, start_cycle);
    env.wait_clocks(20);
    find_response_window();
  endtask

  // Smallest limit at which the model receives the response from its first detection
  function int smallest_limit();
    mnr_model_pkg::mnr_model_rx_result expected = model_at(4112);
    int estimate;
    if (!received_first(expected)) return -1;
    estimate = expected.last_delim_frame - expected.detect_frame;
    for (
        int candidate = (estimate > SEARCH_BELOW) ? estimate - SEARCH_BELOW : 1;
        candidate <= estimate + SEARCH_ABOVE;
        candidate++
    )
    if (received_first(model_at(candidate))) return candidate;
    return -1;
  endfunction

  virtual task run();
    logic [31:0] irq[2];
    logic [31:0] start_counts[2][NUM_COUNTERS];
    logic [31:0] counters[2];
    logic [31:0] status;
    longint unsigned start_cycle;
    mnr_model_pkg::mnr_model_rx_result expected;
    int increments[NUM_COUNTERS];
    int limit;
    int seen;

    read_plan();
    connect();
    draw_distance();
    plan_round();
    info($sformatf(
         "delimiter limit in a single-sided round, L %0d, N %0d, distance %.4f samples",
         code_len,
         pre_symbols,
         distance
         ));

    // Find the limit on a first round, whose response stamp must equal the model's
    attempt(4112, irq, start_counts, counters, start_cycle);
    check_round(-1, irq, start_cycle, start_counts, counters, "probe round");
    limit = smallest_limit();
    recover_both("probe round");
    if (limit < 0) begin
      error("the model does not receive the response from its first detection");
      return;
    end
    info($sformatf("model: the response's delimiter falls in the last symbol of limit %0d", limit));

    // At the limit the round completes and the delimiter lies in the last allowed symbol
    attempt(limit, irq, start_counts, counters, start_cycle);
    seen = smallest_limit();
    if (seen != limit)
      error($sformatf(
            "limit %0d: on this round's stream the model's smallest limit is %0d", limit, seen));
    if (!irq[0][IRQ_ROUND_DONE] || !irq[1][IRQ_ROUND_DONE])
      error($sformatf(
            "limit %0d: ROUND_DONE missing (IRQ_STATUS 0x%02h and 0x%02h)", limit, irq[0], irq[1]));
    else check_round(-1, irq, start_cycle, start_counts, counters, $sformatf("limit %0d", limit));
    recover_both($sformatf("limit %0d", limit));

    // One symbol below, the initiator must do what the model does
    limit--;
    attempt(limit, irq, start_counts, counters, start_cycle);
    expected = model_at(limit);
    info($sformatf(
         "limit %0d: model %0d detections, %0d delimiter timeouts, %s, header %s, receive timeout %0d",
         limit,
         expected.detections,
         expected.delim_timeouts,
         string'(expected.confirmed ? "confirmed" : "not confirmed"),
         string'(expected.header_ok ? "good" : "bad"),
         expected.receive_timeout
         ));
    if (received_first(expected))
      error($sformatf("limit %0d: the model still receives from its first detection", limit));
    if (!irq[0][IRQ_ROUND_DONE])
      error($sformatf("limit %0d: initiator raised no ROUND_DONE (IRQ_STATUS 0x%02h)", limit, irq[0]
            ));
    env.read(REG_ROUND_STATUS, status);
    info($sformatf("limit %0d: initiator ROUND_STATUS 0x%03h", limit, status));
    if (status[2] != !(expected.confirmed && expected.header_ok))
      error($sformatf(
            "limit %0d: initiator ROUND_STATUS 0x%03h, the model %s the response",
            limit,
            status,
            string'((expected.confirmed && expected.header_ok) ? "receives" : "fails")
            ));
    increments = '{default: 0};
    increments[CNT_DELIM_TIMEOUT] = expected.delim_timeouts;
    increments[CNT_RX_TIMEOUT] = int'(expected.receive_timeout);
    increments[CNT_HEADER_ERROR] = expected.header_errors;
    increments[CNT_AGC_RESTART] = expected.agc_restarts;
    env.expect_counters(start_counts[0], increments, $sformatf("limit %0d, initiator", limit));
    recover_both($sformatf("limit %0d", limit));
  endtask
endclass
