// First-path search testbench

module mnr_fp_search_tb;
  import mnr_pkg::*;
  import mnr_rx_engine_pkg::*;
  import mnr_rx_header_pkg::*;
  import mnr_fp_fit_model_pkg::*;

  localparam int MAX_CLOCKS = 1_500_000;
  localparam int RANDOM_TRIALS = 36;
  localparam int ANGLE_TOLERANCE = 3;
  localparam int LATENCY_LIMIT = 6656;
  localparam real PI = 3.14159265358979323846;
  localparam longint POWER_MAX = 64'hFFFF_FFFF;
  localparam longint TIME_MASK = (64'd1 << TIME_WIDTH) - 1;

  // Pulse shape around its peak, taps -3 to +3
  localparam int SHAPE[7] = '{-8, 0, 38, 63, 38, 0, -8};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mnr_cfg_t cfg;
  logic start;
  logic abort;
  logic [TIME_WIDTH-1:0] rmarker;
  logic signed [15:0] correction;
  logic read_start;
  logic [NUM_ANTENNAS-1:0] read_valid;
  logic [NUM_ANTENNAS-1:0][TAP_WIDTH-1:0] read_tap;
  logic [NUM_ANTENNAS-1:0][ENGINE_WORD_WIDTH-1:0] read_word;
  logic read_ready;
  logic weight_load;
  rake_weights_t [NUM_ANTENNAS-1:0] weight;
  logic busy;
  mnr_fp_result_t result;
  logic [TAP_WIDTH-1:0] taps;
  int gap_percent;
  logic stub_rst_n;

  mnr_rx_fp u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .ctl_fp_start       (start),
      .ctl_fp_abort       (abort),
      .ctl_fp_rmarker     (rmarker),
      .track_fp_correction(correction),
      .fp_eng_read_start  (read_start),
      .eng_fp_read_valid  (read_valid),
      .eng_fp_read_tap    (read_tap),
      .eng_fp_read_word   (read_word),
      .fp_eng_read_ready  (read_ready),
      .fp_hdr_weight_load (weight_load),
      .fp_hdr_weight      (weight),
      .fp_ctl_busy        (busy),
      .fp_ctl_result      (result)
  );

  mnr_fp_engine_stub u_engine (
      .clk        (clk),
      .rst_n      (stub_rst_n),
      .taps       (taps),
      .gap_percent(gap_percent),
      .read_start (read_start),
      .read_valid (read_valid),
      .read_tap   (read_tap),
      .read_word  (read_word),
      .read_ready (read_ready)
  );

  always #1 clk = ~clk;

  // Expected values
  longint power[TAPS_MAX];
  longint expected_peak;
  int expected_peak_tap;
  longint expected_floor;
  int expected_edge;
  int expected_tap;
  int expected_fraction;
  longint expected_fp_power;
  longint expected_residual;
  int expected_angle;
  logic [TIME_WIDTH-1:0] expected_timestamp;
  mnr_iq8_t expected_weight[NUM_ANTENNAS][RAKE_TAPS];

  int errors = 0;
  int cycle = 0;
  int weight_loads = 0;
  int loads_since_start = 0;
  int weight_errors = 0;
  int trials_checked = 0;
  int saturated_trials = 0;
  int wrapped_windows = 0;
  int two_path_trials = 0;

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $display("[fp] clock %0d: %s", cycle, message);
  endfunction

  function automatic longint floor_shift(longint value, int shift);
    return value >>> shift;
  endfunction

  function automatic int wrap_tap(int t);
    int n = int'(taps);
    return ((t % n) + n) % n;
  endfunction

  function automatic longint max_magnitude(longint largest, longint value);
    longint magnitude = (value < 0) ? -value : value;
    return (magnitude > largest) ? magnitude : largest;
  endfunction

  // Shift a magnitude and keep the sign, truncating toward zero
  function automatic int truncate_weight(longint value, int shift);
    longint magnitude = (value < 0) ? -value : value;
    longint kept = (shift >= 63) ? 0 : (magnitude >>> shift);
    return int'((value < 0) ? -kept : kept);
  endfunction

  // Model from the specification and the unit's documented rules
  function automatic void predict();
    int n = int'(taps);
    int shift = int'(cfg.fp_shift);
    int count = 1 << cfg.fp_noise_log2;
    int window = (int'(cfg.fp_window) > n) ? n : int'(cfg.fp_window);
    longint sum = 0;
    longint window_i[WINDOW_TAPS][NUM_ANTENNAS];
    longint window_q[WINDOW_TAPS][NUM_ANTENNAS];
    fit_t model;
    real re, im, turns;
    longint ai, aq, bi, bq;
    int t;
    int distance;
    longint largest;
    int lead;
    int weight_shift;

    expected_peak = -1;
    for (int tap = 0; tap < n; tap++) begin
      longint value = 0;
      bit over = 0;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        longint hi = floor_shift(longint'(u_engine.estimate[a][tap].i), shift);
        longint hq = floor_shift(longint'(u_engine.estimate[a][tap].q), shift);
        value += hi * hi + hq * hq;
      end
      power[tap] = (value > POWER_MAX) ? POWER_MAX : value;
      if (power[tap] > expected_peak) begin
        expected_peak = power[tap];
        expected_peak_tap = tap;
      end
    end

    for (int k = 0; k < count; k++) begin
      sum += power[wrap_tap(expected_peak_tap+int'(cfg.fp_noise_offset)+k)];
    end
    expected_floor = sum >>> cfg.fp_noise_log2;

    expected_tap   = expected_peak_tap;
    for (int k = window - 1; k >= 0; k--) begin
      t = wrap_tap(expected_peak_tap - k);
      if (16 * power[t] > longint'(cfg.fp_noise_factor) * expected_floor &&
          256 * power[t] > longint'(cfg.fp_peak_fraction) * expected_peak) begin
        expected_tap = t;
        break;
      end
    end
    if (expected_peak_tap < window - 1) wrapped_windows++;

    // Fit around the leading edge
    expected_edge = expected_tap;
    for (int k = 0; k < WINDOW_TAPS; k++) begin
      t = wrap_tap(expected_edge - WINDOW_LEAD + k);
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        window_i[k][a] = longint'(u_engine.estimate[a][t].i);
        window_q[k][a] = longint'(u_engine.estimate[a][t].q);
      end
    end
    model = fit(window_i, window_q, expected_floor, shift);
    if (model.two_paths) two_path_trials++;
    expected_tap = wrap_tap(expected_edge - GRID_LEAD + (8 * model.point + model.offset + 32) / 64);
    expected_fraction = (8 * model.point + model.offset + 32) % 64 - 32;
    expected_fp_power = power[expected_tap];
    expected_residual = model.residual;

    ai = longint'(u_engine.estimate[0][expected_tap].i);
    aq = longint'(u_engine.estimate[0][expected_tap].q);
    bi = longint'(u_engine.estimate[1][expected_tap].i);
    bq = longint'(u_engine.estimate[1][expected_tap].q);
    re = real'(ai) * real'(bi) + real'(aq) * real'(bq);
    im = real'(aq) * real'(bi) - real'(ai) * real'(bq);
    if (re == 0.0 && im == 0.0) begin
      expected_angle = 0;
    end else begin
      turns = $atan2(im, re) / (2.0 * PI);
      expected_angle = int'($floor(turns * 65536.0 + 0.5));
    end
    expected_angle = (expected_angle - int'(cfg.angle_offset)) & 16'hFFFF;

    // Count the first path from P_REF, within half a frame of it
    distance = wrap_tap(expected_tap - int'(cfg.p_ref));
    if (distance >= int'(taps) / 2) distance -= int'(taps);
    expected_timestamp = TIME_WIDTH'((longint'(rmarker) + 64 * (longint'(cfg.p_ref) + longint'(distance))
        + longint'(expected_fraction) + longint'(correction) - longint'(cfg.rx_ant_delay)) & TIME_MASK);

    // Scale the weights from the largest component of the window
    largest = 0;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int k = 0; k < RAKE_TAPS; k++) begin
        t = wrap_tap(int'(cfg.p_ref) - RAKE_LEAD + k);
        largest = max_magnitude(largest, longint'(u_engine.estimate[a][t].i));
        largest = max_magnitude(largest, longint'(u_engine.estimate[a][t].q));
      end
    end
    lead = 0;
    while ((largest >> (lead + 1)) != 0) lead++;
    weight_shift = ((lead > 6) ? lead - 6 : 0) + int'(cfg.rake_shift);
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int k = 0; k < RAKE_TAPS; k++) begin
        t = wrap_tap(int'(cfg.p_ref) - RAKE_LEAD + k);
        expected_weight[a][k].i =
            SAMPLE_WIDTH'(truncate_weight(longint'(u_engine.estimate[a][t].i), weight_shift));
        expected_weight[a][k].q =
            SAMPLE_WIDTH'(truncate_weight(longint'(u_engine.estimate[a][t].q), weight_shift));
      end
    end
  endfunction

  // Fill the estimates with noise and planted paths
  function automatic longint clip27(longint value);
    longint limit = (longint'(1) << (EST_WIDTH - 1)) - 1;
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic void plant(int peak_tap, real amplitude, real phase[NUM_ANTENNAS]);
    for (int d = -3; d <= 3; d++) begin
      int t = wrap_tap(peak_tap + d);
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        real scale = amplitude * real'(SHAPE[d+3]) / 63.0;
        longint di = longint'(scale * $cos(phase[a]));
        longint dq = longint'(scale * $sin(phase[a]));
        u_engine.estimate[a][t].i = EST_WIDTH'(clip27(longint'(u_engine.estimate[a][t].i) + di));
        u_engine.estimate[a][t].q = EST_WIDTH'(clip27(longint'(u_engine.estimate[a][t].q) + dq));
      end
    end
  endfunction

  function automatic void fill(int noise_bits, int peak_tap, real amplitude, int paths);
    real phase[NUM_ANTENNAS];
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int t = 0; t < TAPS_MAX; t++) begin
        longint span = longint'(1) << noise_bits;
        if (noise_bits == 0) begin
          u_engine.estimate[a][t] = '0;
        end else begin
          u_engine.estimate[a][t].i = EST_WIDTH'(longint'($urandom_range(2 * span)) - span);
          u_engine.estimate[a][t].q = EST_WIDTH'(longint'($urandom_range(2 * span)) - span);
        end
      end
    end
    if (amplitude == 0.0) return;
    for (int a = 0; a < NUM_ANTENNAS; a++) phase[a] = 2.0 * PI * real'($urandom_range(999)) / 1000.0;
    plant(peak_tap, amplitude, phase);
    if (paths > 1) begin
      for (int a = 0; a < NUM_ANTENNAS; a++) phase[a] = 2.0 * PI * real'($urandom_range(999)) / 1000.0;
      plant(wrap_tap(peak_tap - 1 - int'($urandom_range(12))), amplitude * (0.2 + 0.7 * real'($urandom_range(100
            )) / 100.0), phase);
    end
  endfunction

  // Random configuration of one trial
  task automatic configure(int length, int shift);
    cfg = '0;
    cfg.code_len = CODE_LEN_WIDTH'(length);
    cfg.fp_shift = 5'(shift);
    cfg.rake_shift = ($urandom_range(3) == 0) ? 5'($urandom_range(8)) : 5'd0;
    cfg.fp_noise_log2 = 3'($urandom_range(7));
    cfg.fp_window = TAP_WIDTH'($urandom_range(1023));
    if ($urandom_range(3) != 0) cfg.fp_window = TAP_WIDTH'($urandom_range(120));
    cfg.fp_noise_offset = TAP_WIDTH'($urandom_range(1023));
    cfg.fp_noise_factor = 8'($urandom_range(255));
    cfg.fp_peak_fraction = 8'($urandom_range(255));
    cfg.angle_offset = 16'($urandom);
    cfg.rx_ant_delay = 16'($urandom);
    cfg.p_ref = TAP_WIDTH'($urandom_range(8 * length - 1));
    if ($urandom_range(5) == 0) cfg.p_ref = TAP_WIDTH'($urandom_range(1));
    taps = TAP_WIDTH'(8 * length);
    rmarker = {8'($urandom), 32'($urandom)};
    correction = 16'($urandom_range(128)) - 16'sd64;
  endtask

  task automatic run_search(string label, output int clocks, input bit started = 0);
    int begin_cycle;
    if (!started) begin
      predict();
      @(posedge clk);
      start <= 1'b1;
    end
    @(posedge clk);
    start <= 1'b0;
    begin_cycle = cycle;
    loads_since_start = 0;
    while (!result.done) @(posedge clk);
    clocks = cycle - begin_cycle;
    trials_checked++;
    if (loads_since_start != 1) fail($sformatf("%s: %0d weight loads", label, loads_since_start));
    if (expected_peak == POWER_MAX) saturated_trials++;
    if (result.peak_tap != TAP_WIDTH'(expected_peak_tap))
      fail($sformatf("%s: peak tap %0d, expected %0d", label, result.peak_tap, expected_peak_tap));
    if (longint'(result.peak_power) != expected_peak)
      fail($sformatf("%s: peak %0d, expected %0d", label, result.peak_power, expected_peak));
    if (longint'(result.noise_power) != expected_floor)
      fail($sformatf("%s: floor %0d, expected %0d", label, result.noise_power, expected_floor));
    if (result.tap != TAP_WIDTH'(expected_tap))
      fail($sformatf(
           "%s: first path %0d, expected %0d (peak %0d, window %0d)",
           label,
           result.tap,
           expected_tap,
           expected_peak_tap,
           cfg.fp_window
           ));
    if (int'($signed(result.fraction)) != expected_fraction)
      fail($sformatf("%s: fraction %0d, expected %0d", label, result.fraction, expected_fraction));
    if (longint'(result.fp_power) != expected_fp_power)
      fail($sformatf("%s: first-path power %0d, expected %0d", label, result.fp_power, expected_fp_power));
    if (longint'(result.fit_residual) != expected_residual)
      fail($sformatf("%s: residual %0d, expected %0d", label, result.fit_residual, expected_residual));
    if (result.timestamp != expected_timestamp)
      fail($sformatf("%s: timestamp %h, expected %h", label, result.timestamp, expected_timestamp));
    begin
      int difference = (int'(result.angle) - expected_angle) & 16'hFFFF;
      if (difference > 32768) difference = 65536 - difference;
      if (difference > ANGLE_TOLERANCE)
        fail($sformatf("%s: angle %0d, expected %0d", label, result.angle, expected_angle));
    end
    $display("[fp] %s: L = %0d, peak %0d at %0d, floor %0d, edge %0d, first path %0d %0d/64, %0d clocks", label,
             cfg.code_len, result.peak_power, result.peak_tap, result.noise_power, expected_edge, result.tap,
             expected_fraction, clocks);
  endtask

  // Compare the weights with the reference model's from the same estimate
  mnr_model_pkg::mnr_model_first_path weight_model;
  int model_weight_errors = 0;

  function automatic void check_model_weights();
    mnr_model_pkg::mnr_model_engine engines[NUM_ANTENNAS];
    if (weight_model == null) weight_model = new();
    foreach (engines[a]) begin
      engines[a] = new(int'(cfg.code_len));
      for (int t = 0; t < int'(taps); t++) begin
        mnr_model_pkg::mnr_model_complex_t value;
        value.i = longint'(u_engine.estimate[a][t].i);
        value.q = longint'(u_engine.estimate[a][t].q);
        engines[a].put_estimate(t, value);
      end
    end
    weight_model.capture_weights(engines, cfg);
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int k = 0; k < RAKE_TAPS; k++) begin
        if (longint'(weight[a][k].i) != weight_model.weight[a][k].i ||
            longint'(weight[a][k].q) != weight_model.weight[a][k].q) begin
          model_weight_errors++;
          fail($sformatf("weight antenna %0d tap %0d: %0d %0d, model %0d %0d", a, k,
                         int'($signed(weight[a][k].i)), int'($signed(weight[a][k].q)),
                         weight_model.weight[a][k].i, weight_model.weight[a][k].q));
        end
      end
    end
  endfunction

  // Check the RAKE weights at their load pulse
  always @(posedge clk) begin
    if (rst_n && weight_load) begin
      weight_loads++;
      loads_since_start++;
      check_model_weights();
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        for (int k = 0; k < RAKE_TAPS; k++) begin
          if (weight[a][k] !== expected_weight[a][k]) begin
            weight_errors++;
            fail($sformatf(
                 "weight antenna %0d tap %0d: %0d %0d, expected %0d %0d",
                 a,
                 k,
                 weight[a][k].i,
                 weight[a][k].q,
                 expected_weight[a][k].i,
                 expected_weight[a][k].q
                 ));
          end
        end
      end
    end
  end

  // A done or a read start while idle would be a protocol slip
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && read_start && !busy) fail("read start while idle");
  end

  initial begin
    #(2 * MAX_CLOCKS);
    $display("TEST FAILED fp_search: watchdog after %0d clocks", MAX_CLOCKS);
    $fatal(1);
  end

  initial begin
    int seed = 1;
    int clocks;
    int worst_clocks = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("[fp] seed %0d", seed);

    start = 1'b0;
    abort = 1'b0;
    gap_percent = 0;
    stub_rst_n = 1'b0;
    configure(127, 8);
    fill(0, 0, 0.0, 1);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    stub_rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // All-zero estimate
    run_search("zero estimate", clocks);

    // Latency without gaps at the longest code
    for (int k = 0; k < 3; k++) begin
      configure(127, 6);
      fill(6, int'($urandom_range(1015)), 4.0e5, 1 + k % 2);
      run_search($sformatf("latency %0d", k), clocks);
      if (clocks > worst_clocks) worst_clocks = clocks;
    end
    if (worst_clocks >= LATENCY_LIMIT)
      fail($sformatf("search took %0d clocks, limit %0d", worst_clocks, LATENCY_LIMIT));

    // Peaks at both ends, so the neighbours wrap
    configure(31, 4);
    fill(4, 0, 3.0e4, 1);
    u_engine.estimate[0][247].i = EST_WIDTH'(20000);
    cfg.fp_window = 1;
    run_search("peak at tap 0, heavy left neighbour", clocks);
    configure(31, 4);
    fill(4, 247, 3.0e4, 1);
    u_engine.estimate[1][0].q = EST_WIDTH'(20000);
    cfg.fp_window = 0;
    run_search("peak at the last tap, heavy right neighbour, empty window", clocks);
    configure(31, 4);
    fill(4, 20, 3.0e4, 2);
    cfg.fp_window = 1023;
    cfg.fp_noise_offset = 1023;
    cfg.fp_noise_factor = 1;
    cfg.fp_peak_fraction = 4;
    run_search("window over the whole estimate, long noise offset", clocks);

    // Saturated power with ties, earliest wins
    configure(64, 8);
    fill(12, 300, 6.0e7, 1);
    run_search("saturated", clocks);

    // A single component of 2^16 saturates, and ties with a later saturated tap
    configure(31, 0);
    fill(0, 0, 0.0, 1);
    u_engine.estimate[1][20].q = -EST_WIDTH'(65536);
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      u_engine.estimate[a][50].i = EST_WIDTH'(65535);
      u_engine.estimate[a][50].q = EST_WIDTH'(65535);
    end
    u_engine.estimate[0][51].i = EST_WIDTH'(65535);
    run_search("saturation by one component", clocks);

    // Random trials with gaps in the read streams
    for (int trial = 0; trial < RANDOM_TRIALS; trial++) begin
      int length;
      int scale;
      int shift;
      length = (trial % 3 == 0) ? 31 : (trial % 3 == 1) ? 127 : 31 + int'($urandom_range(96));
      scale  = 10 + int'($urandom_range(15));
      shift  = scale - 14 + int'($urandom_range(6));
      if (shift < 0) shift = 0;
      gap_percent = int'($urandom_range(60));
      configure(length, shift);
      fill(scale - 6 - int'($urandom_range(4)), int'($urandom_range(8 * length - 1)), real'(longint'(1) << scale),
           1 + int'($urandom_range(1)));
      run_search($sformatf("trial %0d", trial), clocks);
    end

    // Abort in every pass, then a clean search
    for (int k = 0; k < 3; k++) begin
      configure(31 + 32 * k, 6);
      gap_percent = 20;
      fill(8, 100, 2.0e5, 2);
      predict();
      @(posedge clk);
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      for (int pass = 0; pass <= k; pass++) begin
        @(posedge clk);
        while (!read_start) @(posedge clk);
      end
      repeat (40 + int'($urandom_range(100))) @(posedge clk);
      $display("[fp] abort in pass %0d", k + 1);
      abort <= 1'b1;
      stub_rst_n <= 1'b0;
      @(posedge clk);
      abort <= 1'b0;
      stub_rst_n <= 1'b1;
      @(posedge clk);
      if (busy) fail("busy after abort");
      run_search($sformatf("after abort %0d", k), clocks);
    end

    // Reset in mid-search, then a search in the first clock after it
    configure(127, 6);
    fill(8, 500, 2.0e5, 1);
    predict();
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat (700) @(posedge clk);
    $display("[fp] reset in mid-search");
    rst_n <= 1'b0;
    stub_rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    stub_rst_n <= 1'b1;
    start <= 1'b1;
    run_search("first clock after reset", clocks, 1);

    repeat (20) @(posedge clk);
    $display("[fp] %0d searches, %0d saturated, %0d wrapped windows, %0d two-path fits", trials_checked,
             saturated_trials, wrapped_windows, two_path_trials);
    $display("[fp] %0d weight loads, equal to the model at each, worst latency without gaps %0d clocks",
             weight_loads, worst_clocks);
    if (u_engine.overlapping_starts != 0) fail("read start during a stream");
    if (two_path_trials == 0) fail("no trial took the two-path fit");
    if (errors != 0) begin
      $display("TEST FAILED fp_search: %0d mismatches", errors);
      $fatal(1);
    end
    $display("TEST PASSED fp_search");
    $finish;
  end

endmodule
