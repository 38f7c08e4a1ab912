// Model noiseless loopback test

module mnr_model_loopback_tb;

  import mnr_pkg::*;
  import mnr_model_pkg::*;

  localparam int WATCHDOG_CLOCKS = 1000;
  localparam string CODE_31 = "+++++---++-+++-+-+----+--+-++--";
  localparam string CODE_127 = {
    "+++++++------+-----++----+-+---++++--+---+-++--+++-+-+--+++++-+",
    "----+++---+--+--++-++-+-++-++++-++---++-+--+-+++-+++--++--+-+-+-"
  };
  localparam int TX_ANT_DELAY = 100;
  localparam int RX_ANT_DELAY = 37;
  localparam int MAX_CLOCKS = 200000;

  // Options of one receive
  typedef struct {
    int p_ref;
    int delay;
    logic [TIME_WIDTH-1:0] tx_now;
    logic [TIME_WIDTH-1:0] rx_start;
    int invalid_first;
    int invalid_last;
    bit step_marked;
    int flip_bit;
    int delim_limit;
    int max_clocks;
  } options_t;

  logic clk = 0;
  int clocks = 0;
  int checks = 0;
  int failures = 0;
  string first_failure = "";

  always #1 clk = ~clk;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG_CLOCKS) begin
      $display("TEST FAILED model_loopback: watchdog after %0d clocks", clocks);
      $fatal(1);
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (first_failure == "") first_failure = what;
      $display("[model_loopback] FAIL %s", what);
    end
  endfunction

  function automatic options_t defaults(int p_ref, int delay);
    options_t options;
    options.p_ref = p_ref;
    options.delay = delay;
    options.tx_now = 40'd0;
    options.rx_start = 40'd192;
    options.invalid_first = -1;
    options.invalid_last = -1;
    options.step_marked = 0;
    options.flip_bit = -1;
    options.delim_limit = 4112;
    options.max_clocks = MAX_CLOCKS;
    return options;
  endfunction

  function automatic mnr_model_frame make_frame(string code_text, int pre_symbols, int acq_block,
                                                int acq_shift, int p_ref);
    mnr_model_frame frame = new();
    int code_len = code_text.len();
    frame.cfg.code_len = 7'(code_len);
    frame.cfg.pre_symbols = 13'(pre_symbols);
    frame.cfg.dc_enable = 0;
    frame.cfg.cfar_enable = 1;
    frame.cfg.acq_alpha = 16'd256;
    frame.cfg.acq_threshold = 25'd1000;
    frame.cfg.acq_block = 6'(acq_block);
    frame.cfg.acq_shift = 3'(acq_shift);
    frame.cfg.p_ref = 10'(p_ref);
    frame.cfg.tx_ant_delay = 16'(TX_ANT_DELAY);
    frame.cfg.rx_ant_delay = 16'(RX_ANT_DELAY);
    frame.cfg.delim_shift = (code_len > 64) ? 5'd6 : 5'd4;
    frame.cfg.fp_noise_offset = 10'(4 * code_len);
    frame.cfg.tx_header = 16'hC000 | 16'(3) | 16'(code_len % 16) << 10;
    frame.payload = '{8'h5A, 8'hC3, 8'h01};
    for (int k = 0; k < code_len; k++) frame.code.push_back((code_text[k] == "+") ? 1 : -1);
    return frame;
  endfunction

  // Transmit a frame, delay it and receive it
  function automatic mnr_model_rx_result receive(mnr_model_frame frame, options_t options,
                                                 output logic [TIME_WIDTH-1:0] tx_stamp);
    mnr_model_tx tx = new();
    mnr_model_rx rx;
    mnr_model_dac_clock_t dac[$];
    logic [TIME_WIDTH-1:0] launch;
    longint flip_first = -1;
    longint flip_last = -1;

    frame.cfg.rx_delim_limit = 13'(options.delim_limit);
    tx.predict_tx_samples(frame, options.tx_now, dac);
    launch   = tx.launch_time(frame, options.tx_now);
    tx_stamp = tx.tx_timestamp(frame, launch);
    if (options.flip_bit >= 0) begin
      flip_first = tx.header_start(frame) +
          options.flip_bit * HEADER_PERIODS_PER_BIT * DATA_PERIOD_SAMPLES;
      flip_last = flip_first + HEADER_PERIODS_PER_BIT * DATA_PERIOD_SAMPLES - 1;
    end

    rx = new(frame);
    for (int k = 0; k < options.max_clocks && !rx.finished(); k++) begin
      mnr_model_adc_clock_t adc;
      adc.time_base = mnr_model_math::time_add(options.rx_start, longint'(UNITS_PER_CLOCK) * k);
      for (int l = 0; l < NUM_LANES; l++) begin
        longint offset = mnr_model_math::time_diff(
            adc.time_base, launch
        ) / UNITS_PER_SAMPLE + l - options.delay;
        mnr_iq8_t sample = '0;
        if (offset >= 0 && offset < tx.shaped.size()) sample.i = tx.shaped[offset];
        if (offset >= flip_first && offset <= flip_last) sample.i = -sample.i;
        for (int a = 0; a < NUM_ANTENNAS; a++) adc.sample[a][l] = sample;
      end
      rx.push_clock(adc, !(k >= options.invalid_first && k <= options.invalid_last),
                    options.step_marked && k == options.invalid_first);
    end
    return rx.result;
  endfunction

  // Clean frame against the transmit timestamp and the air format
  task automatic run_case(string name, string code_text, int pre_symbols, int acq_block,
                          int acq_shift, options_t options);
    mnr_model_frame frame = make_frame(code_text, pre_symbols, acq_block, acq_shift, options.p_ref);
    mnr_model_rx_result result;
    logic [TIME_WIDTH-1:0] tx_stamp;
    longint expected_gap;
    longint gap;
    int code_len = code_text.len();
    int taps = SAMPLES_PER_ELEMENT * code_len;
    int insert_group = (SAMPLES_PER_ELEMENT * (code_len - 1) + 2) / 3;
    int close_clock;
    int load_clock;
    mnr_model_complex_t h;

    result = receive(frame, options, tx_stamp);
    $display(
        "[model_loopback] %s: detect frame %0d tap %0d, jump frame %0d, F %0d, last delimiter frame %0d",
        name, result.detect_frame, result.acq_peak_tap, result.jump_frame, result.frames,
        result.last_delim_frame);
    // The first block arms, and frame 2 of the next block confirms and loads
    if (acq_block > 1)
      check(result.detected && result.detect_frame == acq_block + 2, {
            name, ": detection confirmed two frames after the first block"});
    else
      check(result.detected && result.detect_frame <= options.delay / taps + 3, {
            name, ": detection confirmed within three frames of the signal"});
    check(result.acq_angle == 0 && result.carrier_rate == 0 && result.clock_rate == 0, {
          name, ": zero rates"});
    for (int g = 0; g <= result.detect_frame; g++)
      check(result.acq_phases.exists(g
            ) && result.acq_phases[g] == ((g == 0) ? 0 : (g - 1) % acq_block + 1), $sformatf(
            "%s: block phase of frame %0d", name, g));

    // Loads land by the latencies of the unit guides
    close_clock = (taps * (result.detect_frame + 1) - 1) / NUM_LANES;
    load_clock  = close_clock + insert_group + 15 + MODEL_DETECT_LATENCY;
    check(result.load_clock == load_clock, $sformatf(
          "%s: load clock %0d, expected %0d", name, result.load_clock, load_clock));
    check(result.jump_frame == NUM_LANES * load_clock / taps, {name, ": jump frame"});
    check(result.estimate_first == result.jump_frame + 2, {name, ": estimator starts two frames on"
          });
    check(result.confirmed, {name, ": delimiter confirmed"});
    if (!result.confirmed) return;
    check(result.frames == result.last_delim_frame - result.estimate_first + 1, {
          name, ": F counts every frame from the start to the last delimiter symbol"});
    check(result.rejects == 0 && result.agc_restarts == 0 && result.delim_timeouts == 0, {
          name, ": no rejection, restart or timeout"});

    // Timestamps differ by the delay less both antenna delays
    expected_gap = 64 * options.delay - TX_ANT_DELAY - RX_ANT_DELAY;
    gap = mnr_model_math::time_diff(result.timestamp, tx_stamp);
    $display(
        "[model_loopback] %s: first path tap %0d fraction %0d, receive minus transmit %0d, expected %0d",
        name, result.fp_tap, result.fp_fraction, gap, expected_gap);
    check(gap == expected_gap, {name, ": timestamp difference"});
    check(result.fp_tap == options.p_ref && result.fp_fraction == 0, {name, ": first path on P_REF"
          });

    // The delimiter symbols cancel in H
    h = result.estimate[0][options.p_ref];
    check(h.i == (result.frames - DELIM_SYMBOLS) * 63 * code_len && h.q == 0, $sformatf(
          "%s: H at P_REF %0d, expected %0d",
          name,
          h.i,
          (result.frames - DELIM_SYMBOLS) * 63 * code_len
          ));
    check(result.estimate[1][options.p_ref] == h, {name, ": antennas agree"});
    check(result.angle == 0 && result.exact_angle == 0, {name, ": zero phase difference"});

    // Header fields as sent, reserved bits zero
    check(result.header_done && result.crc_ok && result.header_ok && !result.header_late, {
          name, ": header received"});
    check(result.header_fields == {2'b00, frame.cfg.tx_header[13:0]}, $sformatf(
          "%s: header 0x%04h, sent 0x%04h", name, result.header_fields, frame.cfg.tx_header));
    check(result.header_frame == result.last_delim_frame + 5, {name, ": header frame"});
  endtask

  // Invalid samples make dead frames and store-only frames after them
  task automatic test_dead_frames();
    mnr_model_frame frame = make_frame(CODE_31, 40, 4, 3, 64);
    options_t options = defaults(64, 1000);
    mnr_model_rx_result result;
    logic [TIME_WIDTH-1:0] tx_stamp;
    int taps = 248;
    int first_dead;
    int last_dead;
    int phase = 0;
    int expected_detect = -1;

    // Mark clocks 280 to 300 invalid
    options.invalid_first = 280;
    options.invalid_last = 300;
    first_dead = (NUM_LANES * options.invalid_first - SAMPLES_PER_ELEMENT * 30) / taps;
    last_dead = (NUM_LANES * options.invalid_last + 2) / taps;
    result = receive(frame, options, tx_stamp);
    for (int g = 0; g <= result.detect_frame; g++) begin
      bit dead = (g >= first_dead && g <= last_dead);
      if (g > 0)
        phase = (g - 1 >= first_dead && g - 1 <= last_dead) ? 0 : (phase == 4) ? 1 : phase + 1;
      check(result.acq_phases.exists(g) && result.acq_phases[g] == phase, $sformatf(
            "dead frames: phase of frame %0d is %0d, expected %0d", g, result.acq_phases[g], phase
            ));
      check(result.dead_frames.exists(g) && result.dead_frames[g] == dead, $sformatf(
            "dead frames: dead flag of frame %0d", g));
      if (expected_detect < 0 && phase == 4 && !dead) expected_detect = g;
    end
    $display("[model_loopback] dead frames %0d to %0d, detection in frame %0d", first_dead,
             last_dead, result.detect_frame);
    check(result.detect_frame == expected_detect + 2 && expected_detect > 4,
          "dead frames: detection frame");
    check(result.confirmed && mnr_model_math::time_diff(result.timestamp, tx_stamp
          ) == 64 * options.delay - TX_ANT_DELAY - RX_ANT_DELAY, "dead frames: timestamp");
  endtask

  // Invalid samples during estimation restart it
  task automatic test_restart();
    mnr_model_frame frame = make_frame(CODE_31, 48, 4, 3, 64);
    options_t options = defaults(64, 1000);
    mnr_model_rx_result clean;
    mnr_model_rx_result result;
    logic [TIME_WIDTH-1:0] tx_stamp;
    clean = receive(frame, options, tx_stamp);
    options.invalid_first = 1700;
    options.invalid_last = 1702;
    result = receive(frame, options, tx_stamp);
    $display("[model_loopback] settle restart: F %0d against %0d, restarts %0d", result.frames,
             clean.frames, result.agc_restarts);
    check(result.agc_restarts == 0 && result.frames < clean.frames && result.confirmed,
          "settle restart: fewer frames and no count");
    check(result.last_delim_frame == clean.last_delim_frame && result.timestamp == clean.timestamp,
          "settle restart: same delimiter and timestamp");

    // The same invalid clocks as the settle of a forced step count once
    options.step_marked = 1;
    result = receive(frame, options, tx_stamp);
    $display("[model_loopback] forced step: F %0d, restarts %0d", result.frames,
             result.agc_restarts);
    check(result.agc_restarts == 1 && result.frames < clean.frames && result.confirmed,
          "forced step: one count and fewer frames");
  endtask

  // A candidate on the last allowed frame is received, one frame less times out
  task automatic test_delimiter_limit();
    mnr_model_frame frame = make_frame(CODE_31, 24, 4, 3, 64);
    options_t options = defaults(64, 1000);
    mnr_model_rx_result result;
    logic [TIME_WIDTH-1:0] tx_stamp;
    int limit;
    int detect_frame;
    result = receive(frame, options, tx_stamp);
    detect_frame = result.detect_frame;
    limit = result.last_delim_frame - detect_frame;
    options.delim_limit = limit;
    result = receive(frame, options, tx_stamp);
    check(result.confirmed && result.delim_timeouts == 0, $sformatf(
          "limit %0d: delimiter on the last allowed frame", limit));
    options.delim_limit = limit - 1;
    options.max_clocks = 20000;
    result = receive(frame, options, tx_stamp);
    check(
        !(result.confirmed && result.last_delim_frame == limit + detect_frame) &&
          result.delim_timeouts >= 1,
        $sformatf("limit %0d: delimiter timeout", limit - 1));

    // With the window closed the timeout ends the receive
    frame.cfg.rx_window = 16'(detect_frame + 4);
    result = receive(frame, options, tx_stamp);
    check(
        !result.confirmed && result.delim_timeout && result.delim_timeouts == 1 &&
          !result.receive_timeout,
        $sformatf("limit %0d: delimiter timeout after the window", limit - 1));
    $display("[model_loopback] delimiter limit %0d received, %0d timed out", limit, limit - 1);
  endtask

  // One inverted header bit fails the CRC
  task automatic test_header_error(int bit_index);
    mnr_model_frame frame = make_frame(CODE_31, 32, 4, 3, 64);
    options_t options = defaults(64, 1000);
    mnr_model_rx_result result;
    logic [TIME_WIDTH-1:0] tx_stamp;
    logic [HEADER_FIELD_BITS-1:0] sent = {2'b00, frame.cfg.tx_header[13:0]};
    options.flip_bit = bit_index;

    // Inside the window the error returns to acquisition and clears the frame's results
    result = receive(frame, options, tx_stamp);
    check(result.header_errors == 1 && result.header_returns == 1 && !result.confirmed &&
            !result.header_done && !result.ts_valid, $sformatf(
          "header bit %0d inverted: return to acquisition", bit_index));

    // Close the window before the header, so that the error ends the receive
    frame.cfg.rx_window = 16'(result.detect_frame + 4);
    result = receive(frame, options, tx_stamp);
    check(result.header_done && !result.crc_ok && !result.header_ok && result.header_errors == 1 &&
            result.header_returns == 0, $sformatf("header bit %0d inverted: CRC error", bit_index));
    check((result.header_fields == sent) == (bit_index >= HEADER_FIELD_BITS), $sformatf(
          "header bit %0d inverted: fields", bit_index));
    check(
        result.header_soft[bit_index] < 0 == !(bit_index < HEADER_FIELD_BITS ? sent[bit_index] :
          mnr_model_crc::header(
        sent) [31-bit_index]), $sformatf("header bit %0d inverted: soft value sign", bit_index));
  endtask

  // Entry point for the top-level testbench
  task automatic test_entry_point();
    mnr_model_frame frame = make_frame(CODE_31, 32, 8, 3, 64);
    mnr_model_loopback loopback = new();
    mnr_model_tx tx = new();
    mnr_model_rx_result result;
    mnr_rx_result_t registers;
    logic [AXI_DATA_WIDTH-1:0] words[$];
    logic [TIME_WIDTH-1:0] command = 40'hFF_FFFF_0000;
    logic [TIME_WIDTH-1:0] tx_stamp;
    logic [TIME_WIDTH-1:0] rx_first;
    longint delay = 52345;
    longint gap;
    longint peak;
    longint plus_frame = 0;
    longint minus_frame = 0;

    // First ADC clock of immediate and delayed receives
    check(mnr_model_loopback::rx_first_time(40'd1000, frame.cfg) == 40'd1384,
          "immediate receive start");
    frame.cfg.rx_delayed = 1;
    frame.cfg.rx_time = 40'd1000 + 192 * 10 - 5;
    check(mnr_model_loopback::rx_first_time(40'd1000, frame.cfg) == 40'd1000 + 192 * 11,
          "delayed receive start");
    frame.cfg.rx_time = 40'd900;
    check(mnr_model_loopback::rx_first_time(40'd1000, frame.cfg) == 40'd1000 + 192 * 4,
          "delayed receive start in the past");

    // Loop a frame back with a gain of 1.5 across the time base wrap
    frame.cfg.rx_delayed = 0;
    tx_stamp = tx.tx_timestamp(frame, tx.launch_time(frame, command));
    rx_first = mnr_model_loopback::rx_first_time(mnr_model_math::time_add(command, 192 * 17000),
                                                 frame.cfg);
    result = loopback.predict(frame, command, delay, 96, rx_first, 40000);
    registers = result.registers();
    gap = mnr_model_math::time_diff(registers.timestamp, tx_stamp);
    $display("[model_loopback] entry point: F %0d, receive minus transmit %0d, expected %0d",
             registers.frames, gap, loopback.expected_gap(frame, delay));
    check(gap == loopback.expected_gap(frame, delay), "entry point: timestamp register");
    check(int'(registers.frames) == result.last_delim_frame - result.estimate_first + 1,
          "entry point: RX_FRAMES");
    check(registers.header == {2'b00, frame.cfg.tx_header[13:0]} && registers.header_ok,
          "entry point: RX_HEADER");
    result.dump_words(words);
    check(words.size() == 16 * 31 + 256, "entry point: dump length");

    // Rounding half up makes -1 symbols one step weaker, so the delimiter leaves a residue
    foreach (frame.code[k]) begin
      plus_frame += frame.code[k] * (($floor(1.5 * 63.0 * frame.code[k] + 0.5)));
      minus_frame += frame.code[k] * (($floor(-1.5 * 63.0 * frame.code[k] + 0.5)));
    end
    peak = (result.frames - 4) * plus_frame + 4 * minus_frame;
    $display("[model_loopback] entry point: word at P_REF %0d %0d, next tap %0d %0d, expected %0d",
             $signed(words[64][31:0]), $signed(words[64][63:32]), $signed(words[65][31:0]),
             $signed(words[65][63:32]), peak);
    check(
        words[64] == {32'(result.estimate[0][64].q), 32'(result.estimate[0][64].i)} &&
          words[248 + 64] == words[64] && words[64] == 64'(peak),
        "entry point: dump words at P_REF");
    check(words[16*31] == '0 && words[16*31+255] == '0, "entry point: zero sequence words");
  endtask

  // Register reset values with a short preamble
  task automatic test_reset_values(string code_text);
    mnr_model_frame frame = new();
    mnr_model_loopback loopback = new();
    mnr_model_tx tx = new();
    mnr_model_rx_result result;
    longint gap;
    frame.cfg.code_len = 7'(code_text.len());
    frame.cfg.pre_symbols = 13'd16;
    for (int k = 0; k < code_text.len(); k++) frame.code.push_back((code_text[k] == "+") ? 1 : -1);
    result = loopback.predict(frame, 0, 1000, 64, 384, MAX_CLOCKS);
    gap = mnr_model_math::time_diff(result.timestamp,
                                    tx.tx_timestamp(frame, tx.launch_time(frame, 0)));
    $display("[model_loopback] reset values, L %0d, N 16: F %0d, receive minus transmit %0d",
             code_text.len(), result.frames, gap);
    check(result.confirmed && gap == loopback.expected_gap(frame, 1000) && result.header_ok,
          $sformatf("reset values, L %0d: frame received with the exact timestamp", code_text.len()
          ));
  endtask

  initial begin
    options_t options;
    $display("[model_loopback] start");
    run_case("L31 delay 1000", CODE_31, 32, 8, 3, defaults(64, 1000));
    @(posedge clk);
    run_case("L31 delay 1001", CODE_31, 32, 8, 3, defaults(64, 1001));
    @(posedge clk);
    run_case("L31 delay 1002 P_REF 200", CODE_31, 32, 8, 3, defaults(200, 1002));
    @(posedge clk);
    options = defaults(10, 777);
    options.tx_now = 40'hFF_FFFF_F000;
    options.rx_start = 40'hFF_FFFF_F0C0;
    run_case("L31 across the wrap", CODE_31, 24, 4, 3, options);
    @(posedge clk);
    options = defaults(64, 2000);
    options.rx_start = 40'd960;
    run_case("L127 delay 2000", CODE_127, 40, 4, 5, options);
    @(posedge clk);
    run_case("L31 S 1", CODE_31, 32, 1, 3, defaults(100, 1500));
    @(posedge clk);
    test_dead_frames();
    @(posedge clk);
    test_restart();
    @(posedge clk);
    test_delimiter_limit();
    @(posedge clk);
    test_header_error(5);
    test_header_error(27);
    @(posedge clk);
    test_entry_point();
    @(posedge clk);
    test_reset_values(CODE_31);
    test_reset_values(CODE_127);
    @(posedge clk);
    $display("[model_loopback] %0d checks, %0d failed", checks, failures);
    if (failures == 0) begin
      $display("TEST PASSED model_loopback");
      $finish;
    end else begin
      $display("TEST FAILED model_loopback: %s", first_failure);
      $fatal(1);
    end
  end

endmodule
