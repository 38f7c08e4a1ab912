// AGC tests

class mnr_test_agc_base extends mnr_test_rx_base;
  localparam int UNITY_GAIN = 51;
  localparam int SETUP_CLOCKS = 2000;
  localparam int LOOPBACK_GAIN = 96;
  localparam int MAX_GAIN = 63;
  localparam int RF_MODE_RECEIVE = 1;
  localparam int RF_DELAY_MAX = 8;
  localparam int DECISION_CLOCKS = 4;
  localparam int STATISTICS_LAG = 7;
  localparam int QUIET_CLOCKS = 8;
  localparam logic [31:0] OP_AGC = 32'h40;
  localparam int VALID_BIT = 0;
  localparam int HEADER_OK_BIT = 1;
  localparam int UNVERIFIED_BIT = 5;

  // Channel level in dB above the accepted gain index
  real channel_db = 0.0;
  int radio_gain = UNITY_GAIN;
  bit radio_started;

  // AGC settings of the current case
  int agc_window = 8;
  int agc_clip_run = 4;
  int agc_clip_level = 8;
  int agc_low = 256;
  int agc_high = 1024;
  int rf_settle = 16;

  // Recording of the driven stream
  int record_first;

  // Timestamp of the frame last sent
  logic [TIME_WIDTH-1:0] sent_stamp;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Amplitude of the loopback in 1/64 for a gain index, 1 dB an index
  function int loop_gain(int gain, real extra_db);
    real scale = $pow(10.0, (real'(gain - UNITY_GAIN) + extra_db) / 20.0);
    return int'($floor(real'(LOOPBACK_GAIN) * scale + 0.5));
  endfunction

  // Follow every accepted RF request in the loopback amplitude. The new gain reaches the ADC
  // two clocks after the handshake clock, inside the settle time of any RF_SETTLE above 1.
  task automatic radio();
    int seen = env.rf.requests.size();
    forever begin
      @(negedge env.sys.clk);
      if (env.rf.requests.size() > seen) begin
        seen = env.rf.requests.size();
        radio_gain = int'(env.rf.requests[seen-1].gain);
      end
      env.adc.gain = loop_gain(radio_gain, channel_db);
    end
  endtask

  function void start_radio();
    if (radio_started) return;
    radio_started = 1;
    fork
      radio();
    join_none
  endfunction

  // Program the AGC and the RF settle
  task automatic agc_config(int rf_gain);
    env.write(REG_RF_GAIN, 32'(rf_gain));
    env.write(REG_RF_SETTLE, 32'(rf_settle));
    env.write(REG_AGC_CONFIG, 32'(agc_window) | 32'(agc_clip_run) << 8 | 32'(agc_clip_level) << 16);
    env.write(REG_AGC_LEVELS, 32'(agc_low) | 32'(agc_high) << 16);
  endtask

  function void frame_settings(mnr_model_pkg::mnr_model_frame frame, int rf_gain);
    frame.cfg.rf_gain = 6'(rf_gain);
    frame.cfg.rf_settle = 16'(rf_settle);
    frame.cfg.agc_enable = 1'b1;
    frame.cfg.agc_window = 4'(agc_window);
    frame.cfg.agc_clip_run = 4'(agc_clip_run);
    frame.cfg.agc_clip_level = 8'(agc_clip_level);
    frame.cfg.agc_low = 16'(agc_low);
    frame.cfg.agc_high = 16'(agc_high);
  endfunction

  // Centre the AGC band on the preamble level at unity gain
  function void set_band(longint symbol_start, int factor);
    longint power;
    longint clips;
    window_stats(symbol_start, UNITY_GAIN, 0.0, power, clips);
    agc_low  = int'(power / (3 * (longint'(1) << agc_window)) / longint'(factor));
    agc_high = int'(power / (3 * (longint'(1) << agc_window)) * longint'(factor));
    info($sformatf(
         "unity power %0d a window of %0d clocks, AGC_LOW %0d, AGC_HIGH %0d",
         power,
         1 << agc_window,
         agc_low,
         agc_high
         ));
  endfunction

  // Window statistics of a periodic loopback stream, from one window of it
  function void window_stats(longint first_index, int gain, real extra_db, output longint power,
                             output longint clips);
    int amplitude = loop_gain(gain, extra_db);
    power = 0;
    clips = 0;
    for (
        longint index = first_index;
        index < first_index + NUM_LANES * (longint'(1) << agc_window);
        index++
    ) begin
      real value = real'(env.dac.sample_at(index)) * real'(amplitude) / 64.0;
      longint raw = longint'($floor(value + 0.5));
      if (raw >= 127 || raw <= -128) clips++;
      if (raw > 127) raw = 127;
      if (raw < -127) raw = -127;
      power += raw * raw;
    end
  endfunction

  function int bit_length(longint value);
    int length = 0;
    while (value > 0) begin
      value = value >> 1;
      length++;
    end
    return length;
  endfunction

  // Next gain index by the decision rules of the AGC guide
  function int agc_decide(int gain, longint power, longint clips, bit forced_only = 0);
    int steps[8] = '{1, 3, 6, 9, 12, 15, 18, 21};
    longint samples = NUM_LANES * (longint'(1) << agc_window);
    longint high = 3 * longint'(agc_high) << agc_window;
    longint low = 3 * longint'(agc_low) << agc_window;
    bit clipped = 256 * clips > longint'(agc_clip_level) << agc_window;
    int power_class;
    int clip_class = 0;
    int class_used;
    if (clipped) begin
      if (clips >= samples - samples / 8) clip_class = 7;
      else if (clips >= samples / 2) clip_class = 4;
      else if (clips >= samples / 4) clip_class = 3;
      else if (clips >= samples / 16) clip_class = 2;
      else clip_class = 1;
    end
    if (power > high || clipped) begin
      power_class = bit_length(power) - bit_length(high);
      power_class = (power_class < 0) ? 0 : (power_class > 7) ? 7 : power_class;
      class_used  = (power_class > clip_class) ? power_class : clip_class;
      return (gain - steps[class_used] < 0) ? 0 : gain - steps[class_used];
    end
    if (power < low && !forced_only) begin
      power_class = bit_length(low) - bit_length(power);
      power_class = (power_class < 0) ? 0 : (power_class > 7) ? 7 : power_class;
      return (gain + steps[power_class] > MAX_GAIN) ? MAX_GAIN : gain + steps[power_class];
    end
    return gain;
  endfunction

  // Requests accepted since a given count, as gain indexes and clocks
  function void agc_requests(int first, longint unsigned last_cycle, output int gains[$],
                             output longint unsigned cycles[$]);
    gains.delete();
    cycles.delete();
    for (int index = first; index < env.rf.requests.size(); index++)
    if (env.rf.requests[index].mode == RF_MODE_RECEIVE && env.rf.requests[index].cycle <= last_cycle)
    begin
      gains.push_back(int'(env.rf.requests[index].gain));
      cycles.push_back(env.rf.requests[index].cycle);
    end
  endfunction

  function string gain_list(int gains[$]);
    string text = "";
    foreach (gains[index]) text = {text, $sformatf(" %0d", gains[index])};
    return (text == "") ? " none" : text;
  endfunction

  // Start recording the driven ADC stream
  function void record_start();
    env.adc.recording = 1;
    record_first = env.adc.recorded.size();
  endfunction

  // Predict from the recorded stream. A step report makes the handshake clock itself invalid too,
  // which differs from the design only when a frame boundary falls inside that clock. The first
  // clock after a step's handshake is taken as its first sample at the new gain.
  function mnr_model_pkg::mnr_model_rx_result predict_recorded(
      mnr_model_pkg::mnr_model_frame frame, longint unsigned rx_cycle, longint clocks,
      longint unsigned handshakes[$], longint unsigned step_handshakes[$]);
    mnr_model_pkg::mnr_model_rx model = new(frame);
    longint unsigned first_cycle = rx_cycle + longint'(FRONT_ENABLE_LAG_CLOCKS);
    logic [TIME_WIDTH-1:0] first_time = env.time_at(first_cycle);
    int start = -1;

    model.detect_latency_clocks = detect_latency();
    for (int index = record_first; index < env.adc.recorded.size(); index++)
    if (env.adc.recorded[index].time_base == first_time) begin
      start = index;
      break;
    end
    if (start < 0) begin
      error("the recorded stream does not reach the receive start");
      return model.result;
    end
    for (longint clock = 0; clock < clocks && !model.finished(); clock++) begin
      longint unsigned cycle = first_cycle + longint'(clock);
      bit valid = 1'b1;
      bit gain_step = 1'b0;
      if (start + clock >= env.adc.recorded.size()) break;
      foreach (handshakes[index])
      if (cycle > handshakes[index] && cycle <= handshakes[index] + longint'(frame.cfg.rf_settle))
        valid = 1'b0;
      foreach (step_handshakes[index]) begin
        if (cycle == step_handshakes[index]) valid = 1'b0;
        if (cycle == step_handshakes[index] + 1) gain_step = 1'b1;
      end
      model.push_clock(env.adc.recorded[start+clock], valid, gain_step);
    end
    return model.result;
  endfunction

  // Loop a frame back with the receiver enabled inside its preamble. A frame sent before is
  // played again from the DAC history, which saves its transmit time.
  task automatic loop_frame(mnr_model_pkg::mnr_model_frame frame, int lead_symbols, bit fresh,
                            output logic [TIME_WIDTH-1:0] tx_stamp, output longint delay,
                            output longint unsigned rx_cycle, output longint clocks);
    longint arrival;
    if (fresh) begin
      send(frame, sent_stamp);
      delay = env.board.tx_model.frame_samples(frame) + 9000 + $urandom_range(0, 191);
    end else
      delay = NUM_LANES * (longint'(env.sys.cycle) + SETUP_CLOCKS) - longint'(launch_index) +
          $urandom_range(
          0, 191
      );
    tx_stamp = sent_stamp;
    env.adc.set_loopback(delay, loop_gain(radio_gain, channel_db));
    env.adc.set_offset(0.0, 8179, 0);
    arrival = (longint'(launch_index) + delay) / longint'(NUM_LANES);
    rx_cycle = longint'(arrival + symbol_clocks(frame, longint'(lead_symbols)));
    clocks = arrival + env.board.tx_model.frame_samples(frame) / NUM_LANES - longint'(rx_cycle) +
        2000;
  endtask

  // Check the frame outcome against the loop delay and the model
  task automatic check_frame(string what, mnr_model_pkg::mnr_model_rx_result expected,
                             logic [TIME_WIDTH-1:0] tx_stamp, longint delay,
                             bit expect_unverified = 0);
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    logic [TIME_WIDTH-1:0] stamp;
    longint difference;

    env.read(REG_RX_STATUS, status);
    env.read(REG_RX_TS_LO, low);
    env.read(REG_RX_TS_HI, high);
    stamp = {high[7:0], low};
    difference = longint'(mnr_pkg::time_diff(stamp, tx_stamp));
    info($sformatf(
         "%s: RX_STATUS 0x%02h, receive minus transmit %0d units, delay %0d units, model %0d",
         what,
         status,
         difference,
         64 * delay,
         longint'(mnr_pkg::time_diff(
             expected.timestamp, tx_stamp
         ))
         ));
    if (!status[VALID_BIT] || !status[HEADER_OK_BIT])
      error($sformatf("%s: RX_STATUS 0x%02h without VALID and HEADER_OK", what, status));
    if (status[UNVERIFIED_BIT] != expect_unverified)
      error($sformatf(
            "%s: RX_STATUS.UNVERIFIED %0d, expected %0d",
            what,
            status[UNVERIFIED_BIT],
            expect_unverified
            ));
    if (difference < 64 * delay - 1 || difference > 64 * delay + 1)
      error($sformatf(
            "%s: receive minus transmit %0d units, expected %0d +/- 1", what, difference, 64 * delay
            ));
    if (stamp != expected.timestamp)
      error($sformatf("%s: RX_TS 0x%010h, model 0x%010h", what, stamp, expected.timestamp));
    env.expect_reg(REG_RX_FRAMES, 32'(expected.frames), $sformatf("%s: RX_FRAMES", what));
  endtask
endclass

class mnr_test_agc_steps extends mnr_test_agc_base;
  localparam int CODE_LENGTH = 96;
  localparam int PREAMBLE_SYMBOLS = 64;
  localparam int LEAD_SYMBOLS = 2;
  localparam int BAND_FACTOR = 2;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    int start_gains[$];
    string names[$];
    longint error_units;
    longint symbol_start;
    mnr_model_pkg::mnr_model_frame frame;

    void'($value$plusargs("settle=%d", rf_settle));
    env.calibrate_time(error_units);
    start_radio();

    // Send the frame once to set the band around its preamble level
    frame = make_frame(CODE_LENGTH, PREAMBLE_SYMBOLS, 4);
    send(frame, sent_stamp);
    symbol_start = longint'(launch_index) + 8 * frame.symbol_samples();
    set_band(symbol_start, BAND_FACTOR);
    info($sformatf("L %0d, RF_SETTLE %0d", CODE_LENGTH, rf_settle));

    // Start 12 dB high and clipping, 21 dB low, and at both edges of the band
    start_gains = '{MAX_GAIN, UNITY_GAIN - 21};
    names = '{"12 dB high", "21 dB low"};
    start_gains.push_back(band_edge(symbol_start, 1));
    names.push_back("top of the band");
    start_gains.push_back(band_edge(symbol_start, 0));
    names.push_back("bottom of the band");
    foreach (start_gains[index]) run_case(frame, names[index], start_gains[index]);
  endtask

  // Highest or lowest gain whose level the rules leave alone
  function int band_edge(longint symbol_start, bit top);
    longint power;
    longint clips;
    int steady[$];
    for (int gain = 0; gain <= MAX_GAIN; gain++) begin
      window_stats(symbol_start, gain, 0.0, power, clips);
      if (agc_decide(gain, power, clips) == gain) steady.push_back(gain);
    end
    if (steady.size() == 0) begin
      error("no gain lies inside the band");
      return UNITY_GAIN;
    end
    return top ? steady[$] : steady[0];
  endfunction

  task automatic run_case(mnr_model_pkg::mnr_model_frame frame, string what, int rf_gain);
    mnr_model_pkg::mnr_model_rx_result expected;
    logic [TIME_WIDTH-1:0] tx_stamp;
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    longint unsigned handshakes[$];
    longint unsigned step_cycles[$];
    longint unsigned rx_cycle;
    longint unsigned effect;
    longint unsigned done_cycle;
    longint delay;
    longint clocks;
    longint power;
    longint clips;
    longint symbol_start;
    int predicted[$];
    int seen_gains[$];
    int first_request;
    int gain;
    logic [31:0] irq;

    // Predict the gain steps from the stimulus
    radio_gain = rf_gain;
    channel_db = 0.0;
    agc_config(rf_gain);
    frame_settings(frame, rf_gain);
    loop_frame(frame, LEAD_SYMBOLS, 0, tx_stamp, delay, rx_cycle, clocks);
    symbol_start = longint'(launch_index) + 8 * frame.symbol_samples();
    gain = rf_gain;
    for (int step = 0; step < 16; step++) begin
      int next;
      window_stats(symbol_start, gain, 0.0, power, clips);
      next = agc_decide(gain, power, clips);
      info($sformatf(
           "%s: gain %0d gives power %0d and %0d clipped samples a window", what, gain, power, clips
           ));
      if (next == gain) break;
      predicted.push_back(next);
      gain = next;
    end
    info($sformatf("%s: RF_GAIN %0d, expected steps:%s", what, rf_gain, gain_list(predicted)));

    // Receive from two symbols into the preamble
    rx_config(1024, 4112, 0);
    env.set_op_ctrl(OP_AGC);
    frame.cfg.dc_enable  = 1'b0;
    frame.cfg.rx_delayed = 1'b1;
    env.read_counters(start_counts);
    first_request = env.rf.requests.size();
    record_start();
    start_rx_at(rx_cycle, effect);
    wait_rx(clocks + 40000, irq);
    done_cycle = env.sys.cycle;
    env.adc.recording = 0;
    if (!irq[IRQ_RX_DONE]) begin
      error($sformatf("%s: RX_DONE not raised (IRQ_STATUS 0x%02h)", what, irq));
      recover(what);
      return;
    end

    // Compare the steps, skipping the request of the receive start
    agc_requests(first_request, done_cycle, seen_gains, step_cycles);
    if (seen_gains.size() > 0) begin
      void'(seen_gains.pop_front());
      handshakes.push_back(step_cycles.pop_front());
    end
    info($sformatf("%s: steps seen:%s", what, gain_list(seen_gains)));
    if (seen_gains != predicted)
      error($sformatf("%s: steps%s, expected%s", what, gain_list(seen_gains), gain_list(predicted)
            ));
    check_settle(what, step_cycles);

    // Compare the frame with the model on the stream that was driven
    foreach (step_cycles[index]) handshakes.push_back(step_cycles[index]);
    expected = predict_recorded(frame, rx_cycle, clocks, handshakes, step_cycles);
    check_frame(what, expected, tx_stamp, delay);
    increments = '{default: 0};
    env.expect_counters(start_counts, increments, what);
    clear_irq();
    env.adc.mode = ADC_SILENT;
  endtask

  // Every step waits out the settle and one whole clean window, and no more than two windows
  function void check_settle(string what, longint unsigned cycles[$]);
    longint window = longint'(1) << agc_window;
    longint shortest = longint'(rf_settle) + window;
    longint longest = longint'(rf_settle) + 2 * window + QUIET_CLOCKS + STATISTICS_LAG +
        DECISION_CLOCKS + RF_DELAY_MAX + 2;
    for (int index = 1; index < cycles.size(); index++) begin
      longint gap = longint'(cycles[index] - cycles[index-1]);
      info($sformatf(
           "%s: %0d clocks between accepted steps %0d and %0d", what, gap, index - 1, index));
      if (gap < shortest || gap > longest)
        error($sformatf(
              "%s: %0d clocks between steps, expected %0d to %0d", what, gap, shortest, longest));
    end
  endfunction
endclass

class mnr_test_agc_restart extends mnr_test_agc_base;
  localparam int CODE_LENGTH = 96;
  localparam int PREAMBLE_SYMBOLS = 64;
  localparam int LEAD_SYMBOLS = 2;
  localparam int JUMP_SYMBOL = 40;
  localparam int BAND_FACTOR = 2;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    mnr_model_pkg::mnr_model_frame frame;
    longint error_units;
    env.calibrate_time(error_units);
    start_radio();

    // Send the frame once to set the band around its preamble level
    frame = make_frame(CODE_LENGTH, PREAMBLE_SYMBOLS, 4);
    send(frame, sent_stamp);
    set_band(longint'(launch_index) + 8 * frame.symbol_samples(), BAND_FACTOR);

    // One forced step, then a jump that forces a run of steps, in back-to-back receptions
    agc_clip_run = 2;
    run_case(frame, "12 dB jump", 12.0);
    agc_window   = 6;
    agc_clip_run = 1;
    run_case(frame, "24 dB jump", 24.0);
  endtask

  // Raise the channel in a chosen clock
  task automatic jump(longint unsigned cycle, real level_db);
    while (env.sys.cycle < cycle) @(posedge env.sys.clk);
    channel_db = level_db;
    info($sformatf("channel %0.0f dB higher from clock %0d", level_db, cycle));
  endtask

  task automatic run_case(mnr_model_pkg::mnr_model_frame frame, string what, real jump_db);
    mnr_model_pkg::mnr_model_rx_result expected;
    logic [TIME_WIDTH-1:0] tx_stamp;
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    longint unsigned handshakes[$];
    longint unsigned step_cycles[$];
    longint unsigned rx_cycle;
    longint unsigned effect;
    longint unsigned done_cycle;
    longint unsigned jump_cycle;
    longint delay;
    longint clocks;
    int seen_gains[$];
    int first_request;
    logic [31:0] irq;

    radio_gain = UNITY_GAIN;
    channel_db = 0.0;
    agc_config(UNITY_GAIN);
    frame_settings(frame, UNITY_GAIN);
    loop_frame(frame, LEAD_SYMBOLS, 0, tx_stamp, delay, rx_cycle, clocks);
    jump_cycle = rx_cycle + longint'(symbol_clocks(frame, JUMP_SYMBOL - LEAD_SYMBOLS));

    // Receive, raising the channel mid-accumulation
    rx_config(1024, 4112, 0);
    env.set_op_ctrl(OP_AGC);
    frame.cfg.dc_enable  = 1'b0;
    frame.cfg.rx_delayed = 1'b1;
    env.read_counters(start_counts);
    first_request = env.rf.requests.size();
    record_start();
    start_rx_at(rx_cycle, effect);
    fork
      jump(jump_cycle, jump_db);
    join_none

    // Wait for RX_DONE alone, because AGC_RESTART raises ERROR on the way
    env.wait_irq(32'h1 << IRQ_RX_DONE, clocks + 40000, irq);
    done_cycle = env.sys.cycle;
    env.adc.recording = 0;
    if (!irq[IRQ_RX_DONE]) begin
      error($sformatf("%s: RX_DONE not raised (IRQ_STATUS 0x%02h)", what, irq));
      recover(what);
      return;
    end

    // Every step after the jump is forced and goes down
    agc_requests(first_request, done_cycle, seen_gains, step_cycles);
    if (seen_gains.size() > 0) begin
      void'(seen_gains.pop_front());
      handshakes.push_back(step_cycles.pop_front());
    end
    info($sformatf("%s: steps seen:%s", what, gain_list(seen_gains)));
    if (seen_gains.size() == 0) error($sformatf("%s: no forced step", what));
    foreach (seen_gains[index]) begin
      int previous = (index == 0) ? UNITY_GAIN : seen_gains[index-1];
      if (step_cycles[index] < jump_cycle)
        error($sformatf(
              "%s: step to %0d in clock %0d, before the jump",
              what,
              seen_gains[index],
              step_cycles[index]
              ));
      if (seen_gains[index] >= previous)
        error($sformatf("%s: forced step from %0d to %0d", what, previous, seen_gains[index]));
    end

    // Compare the frame and AGC_RESTART with the model
    foreach (step_cycles[index]) handshakes.push_back(step_cycles[index]);
    expected = predict_recorded(frame, rx_cycle, clocks, handshakes, step_cycles);
    info($sformatf(
         "%s: model detect frame %0d, %0d frames, %0d forced steps in the accumulation",
         what,
         expected.detect_frame,
         expected.frames,
         expected.agc_restarts
         ));
    check_frame(what, expected, tx_stamp, delay);
    if (expected.agc_restarts == 0)
      error($sformatf("%s: the model restarts nothing, so the jump missed the accumulation", what));
    increments = '{default: 0};
    increments[CNT_AGC_RESTART] = expected.agc_restarts;
    env.expect_counters(start_counts, increments, what);
    clear_irq();
    env.adc.mode = ADC_SILENT;
  endtask
endclass

class mnr_test_agc_rf_stall extends mnr_test_agc_base;
  localparam int BUS_TIMEOUT_CLOCKS = 2000;
  localparam int BOUND_MARGIN = 400;
  localparam int WINDOW_SYMBOLS = 16;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    longint error_units;
    env.calibrate_time(error_units);
    start_radio();
    env.write(REG_BUS_TIMEOUT, BUS_TIMEOUT_CLOCKS);
    stall_case("ready low from the receive start", 0);
    stall_case("ready low from the first AGC request", 1);
    settle_case();
  endtask

  // Hold ready low and check that the bus timeout ends the receive
  task automatic stall_case(string what, bit after_enable);
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 64, 0);
    logic [TIME_WIDTH-1:0] tx_stamp;
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    longint unsigned rx_cycle;
    longint unsigned effect;
    longint unsigned stall_cycle;
    longint unsigned limit_cycle;
    longint unsigned idle_cycle;
    longint delay;
    longint clocks;
    int first_request;
    bit idle;

    // Start 12 dB high, so the AGC asks for a step at once
    radio_gain = MAX_GAIN;
    channel_db = 0.0;
    agc_window = 6;
    agc_config(MAX_GAIN);
    loop_frame(frame, 2, 1, tx_stamp, delay, rx_cycle, clocks);
    rx_config(1024, 4112, 0);
    env.set_op_ctrl(OP_AGC);
    env.read_counters(start_counts);
    first_request = env.rf.requests.size();
    if (!after_enable) env.rf.stalled = 1;
    start_rx_at(rx_cycle, effect);
    if (after_enable) begin
      while (env.rf.requests.size() == first_request) @(posedge env.sys.clk);
      env.rf.stalled = 1;
    end
    stall_cycle = env.sys.cycle;
    info($sformatf("%s: port stalled from clock %0d", what, stall_cycle));

    // The receive must end within the bus timeout of the stalled request
    limit_cycle = ((rx_cycle > stall_cycle) ? rx_cycle : stall_cycle) + BUS_TIMEOUT_CLOCKS +
        BOUND_MARGIN + longint'(rf_settle) + 2 * (longint'(1) << agc_window);
    env.wait_idle(longint'(limit_cycle - env.sys.cycle), idle, idle_cycle);
    if (!idle) begin
      error($sformatf("%s: still busy %0d clocks after the stall", what, env.sys.cycle - stall_cycle
            ));
      recover(what);
    end else
      info($sformatf("%s: receive ended %0d clocks after the stall", what, idle_cycle - stall_cycle
           ));
    if (env.rf.requests.size() != first_request + int'(after_enable))
      error($sformatf(
            "%s: %0d requests accepted during the stall",
            what,
            env.rf.requests.size() - first_request - int'(after_enable)
            ));
    increments = '{default: 0};
    increments[CNT_DMA_TIMEOUT] = 1;
    env.expect_counters(start_counts, increments, what);

    // Release the port and let the held request drain
    env.rf.stalled = 0;
    env.wait_clocks(200);
    clear_irq();
    env.adc.mode = ADC_SILENT;
  endtask

  // A settle longer than the window keeps every sample invalid, and the window still closes
  task automatic settle_case();
    mnr_model_pkg::mnr_model_frame frame = make_frame(31, 64, 0);
    logic [TIME_WIDTH-1:0] tx_stamp;
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    longint unsigned rx_cycle;
    longint unsigned effect;
    longint unsigned idle_cycle;
    longint deadline;
    longint delay;
    longint clocks;
    bit idle;

    radio_gain = UNITY_GAIN;
    rf_settle  = 16'hFFFF;
    agc_window = 8;
    agc_config(UNITY_GAIN);
    loop_frame(frame, 2, 1, tx_stamp, delay, rx_cycle, clocks);
    rx_config(WINDOW_SYMBOLS, 4112, 0);
    env.set_op_ctrl(OP_AGC);
    env.read_counters(start_counts);
    start_rx_at(rx_cycle, effect);
    deadline = longint'(rx_cycle) + symbol_clocks(frame, WINDOW_SYMBOLS + 4 * (8 + 2)) + 200;
    info(
        $sformatf(
        "RF_SETTLE %0d, window of %0d symbols, bound clock %0d", rf_settle, WINDOW_SYMBOLS, deadline
        ));
    env.wait_idle(deadline - longint'(env.sys.cycle), idle, idle_cycle);
    if (!idle) begin
      error($sformatf("settle past the window: still busy at clock %0d", env.sys.cycle));
      recover("settle past the window");
    end else info($sformatf("settle past the window: receive ended in clock %0d", idle_cycle));
    increments = '{default: 0};
    increments[CNT_RX_TIMEOUT] = 1;
    env.expect_counters(start_counts, increments, "settle past the window");
    clear_irq();
    env.adc.mode = ADC_SILENT;
    rf_settle = 16;
  endtask
endclass
