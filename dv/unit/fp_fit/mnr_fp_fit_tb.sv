// First-path fit testbench

module mnr_fp_fit_tb;
  import mnr_pkg::*;
  import mnr_rx_fp_fit_table_pkg::*;
  import mnr_fp_fit_model_pkg::*;

  localparam int MAX_CLOCKS = 2_000_000;
  localparam real PI = 3.14159265358979323846;
  localparam int NOISE_TRIALS = 40;
  localparam int SINGLE_TRIALS = 64;
  localparam int PAIR_SPACINGS = 13;
  localparam int PAIR_TRIALS_PER_SPACING = 6;
  localparam int CLOSE_TRIALS_PER_SPACING = 15;
  localparam int CLOSE_SPACING = 8;
  localparam int CLOSE_MISS_PERCENT = 10;
  localparam int NOISY_PAIR_TRIALS = 30;
  localparam int PAIR_TOLERANCE = 2;
  localparam int LATENCY_LIMIT = 2400;
  localparam int PULSE_TAPS = 7;
  localparam int PULSE_PEAK = 3;
  localparam int GRID_ORIGIN = WINDOW_LEAD - GRID_LEAD;
  localparam int PULSE[PULSE_TAPS] = '{-8, 0, 38, 63, 38, 0, -8};
  localparam int SWEEP_STEPS = 16;
  localparam int SWEEP_START = 24;
  localparam int SWEEP_SAMPLES = 3;
  localparam real SWEEP_LIMIT = 1.0;
  localparam int EARLY_TRIALS = 40;
  localparam real EARLY_MIN = 2.0;
  localparam real EARLY_MAX = 4.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [4:0] shift;
  logic flush;
  logic start;
  mnr_iq27_t [FIT_WINDOW_TAPS-1:0][NUM_ANTENNAS-1:0] window;
  logic [31:0] noise_floor;
  logic done;
  logic [5:0] point;
  logic signed [3:0] offset;
  logic two_paths;
  logic [31:0] residual;

  mnr_rx_fp_fit u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_fit_shift   (shift),
      .fp_fit_flush    (flush),
      .fp_fit_start    (start),
      .fp_fit_window   (window),
      .fp_fit_floor    (noise_floor),
      .fit_fp_done     (done),
      .fit_fp_point    (point),
      .fit_fp_offset   (offset),
      .fit_fp_two_paths(two_paths),
      .fit_fp_residual (residual)
  );

  always #1 clk = ~clk;

  int errors = 0;
  int cycle = 0;
  int fits = 0;
  int two_path_fits = 0;
  int worst_clocks = 0;
  int pair_misses = 0;
  int pair_checked = 0;
  int close_misses = 0;
  int close_checked = 0;
  real amplitude_i[WINDOW_TAPS][NUM_ANTENNAS];
  real amplitude_q[WINDOW_TAPS][NUM_ANTENNAS];
  fit_t expected;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(2 * MAX_CLOCKS);
    $display("TEST FAILED fp_fit: watchdog after %0d clocks", MAX_CLOCKS);
    $fatal(1);
  end

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $display("[fit] clock %0d: %s", cycle, message);
  endfunction

  // Transmit pulse through an ideal channel, u samples from its peak, peak 1
  function automatic real pulse(real u);
    real sum = 0.0;
    for (int n = 0; n < PULSE_TAPS; n++) begin
      real x = u + real'(PULSE_PEAK - n);
      sum += real'(PULSE[n]) * ((x == 0.0) ? 1.0 : $sin(PI * x) / (PI * x));
    end
    return sum / real'(PULSE[PULSE_PEAK]);
  endfunction

  function automatic real gauss();
    real u1 = (real'($urandom_range(1_000_000)) + 1.0) / 1_000_002.0;
    real u2 = real'($urandom_range(1_000_000)) / 1_000_001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic void clear_window();
    for (int k = 0; k < WINDOW_TAPS; k++) begin
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        amplitude_i[k][a] = 0.0;
        amplitude_q[k][a] = 0.0;
      end
    end
  endfunction

  // Place a path at a window position in samples
  function automatic void plant_at(real position, real amplitude);
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      real phase = 2.0 * PI * real'($urandom_range(9999)) / 10000.0;
      for (int k = 0; k < WINDOW_TAPS; k++) begin
        real value = amplitude * pulse(real'(k) - position);
        amplitude_i[k][a] += value * $cos(phase);
        amplitude_q[k][a] += value * $sin(phase);
      end
    end
  endfunction

  // Place a path at grid point j, so at window position 3 + j/8
  function automatic void plant(int j, real amplitude);
    plant_at(real'(GRID_ORIGIN) + real'(j) / 8.0, amplitude);
  endfunction

  function automatic void add_noise(real sigma);
    for (int k = 0; k < WINDOW_TAPS; k++) begin
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        amplitude_i[k][a] += sigma * gauss();
        amplitude_q[k][a] += sigma * gauss();
      end
    end
  endfunction

  function automatic longint clip27(real value);
    longint limit = (longint'(1) << (EST_WIDTH - 1)) - 1;
    longint rounded = longint'($floor(value + 0.5));
    if (rounded > limit) return limit;
    if (rounded < -limit - 1) return -limit - 1;
    return rounded;
  endfunction

  // Drive the window and predict the fit
  function automatic void load(logic [31:0] floor_value, int fp_shift);
    longint wi[WINDOW_TAPS][NUM_ANTENNAS];
    longint wq[WINDOW_TAPS][NUM_ANTENNAS];
    for (int k = 0; k < WINDOW_TAPS; k++) begin
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        wi[k][a] = clip27(amplitude_i[k][a]);
        wq[k][a] = clip27(amplitude_q[k][a]);
        window[k][a].i = EST_WIDTH'(wi[k][a]);
        window[k][a].q = EST_WIDTH'(wq[k][a]);
      end
    end
    noise_floor = floor_value;
    shift = 5'(fp_shift);
    expected = fit(wi, wq, longint'(floor_value), fp_shift);
  endfunction

  task automatic run_fit(string label);
    int begin_cycle;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    begin_cycle = cycle;
    while (!done) @(posedge clk);
    if (cycle - begin_cycle > worst_clocks) worst_clocks = cycle - begin_cycle;
    fits++;
    if (two_paths) two_path_fits++;
    if (int'(point) != expected.point)
      fail($sformatf(
           "%s: point %0d, expected %0d (single %0d at %0d, pair %0d at %0d/%0d)",
           label,
           point,
           expected.point,
           expected.single_best,
           expected.single_point,
           expected.pair_best,
           expected.pair_first,
           expected.pair_second
           ));
    if (int'(offset) != expected.offset)
      fail($sformatf("%s: offset %0d, expected %0d", label, offset, expected.offset));
    if (two_paths != expected.two_paths)
      fail($sformatf("%s: two paths %0d, expected %0d", label, two_paths, expected.two_paths));
    if (longint'(residual) != expected.residual)
      fail($sformatf("%s: residual %0d, expected %0d", label, residual, expected.residual));
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("[fit] seed %0d", seed);

    flush = 1'b0;
    start = 1'b0;
    clear_window();
    load(0, 0);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Corner windows
    $display("[fit] corner windows");
    run_fit("all zero");
    clear_window();
    amplitude_i[7][1] = -1.0;
    load(0, 0);
    run_fit("one tap of -1");
    clear_window();
    for (int k = 0; k < WINDOW_TAPS; k++) begin
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        amplitude_i[k][a] = (k % 2 == 0) ? 67108863.0 : -67108864.0;
        amplitude_q[k][a] = -67108864.0;
      end
    end
    load(32'hFFFF_FFFF, 31);
    run_fit("full scale");

    // Noise alone over the whole scale range
    $display("[fit] %0d noise windows", NOISE_TRIALS);
    for (int trial = 0; trial < NOISE_TRIALS; trial++) begin
      real sigma;
      sigma = real'(longint'(1) << $urandom_range(24));
      clear_window();
      add_noise(sigma);
      load(32'($urandom), int'($urandom_range(20)));
      run_fit($sformatf("noise %0d", trial));
    end

    // One path on every grid point lands exactly on it
    $display("[fit] one path on each of %0d grid points", SINGLE_TRIALS);
    for (int j = 0; j < SINGLE_TRIALS; j++) begin
      clear_window();
      plant(j, real'(longint'(1) << (8 + $urandom_range(16))));
      load(0, int'($urandom_range(12)));
      run_fit($sformatf("one path at %0d", j));
      if (int'(point) != j) fail($sformatf("one path at %0d: fitted at %0d", j, point));
      if (two_paths) fail($sformatf("one path at %0d: fitted two paths", j));
    end

    // Sweep one path over sub-sample delays of 1/16 sample
    // Every fit must land within one time unit (1/64 sample) of the true
    // position, the noiseless loopback limit.
    $display("[fit] one path swept in steps of 1/%0d sample", SWEEP_STEPS);
    begin
      real worst = 0.0;
      real largest_gain = 0.0;
      for (int step = 0; step < SWEEP_SAMPLES * SWEEP_STEPS; step++) begin
        real position = real'(GRID_ORIGIN) + real'(SWEEP_START) / 8.0 + real'(step) / real'(SWEEP_STEPS);
        real error;
        clear_window();
        plant_at(position, real'(longint'(1) << (10 + $urandom_range(14))));
        load(0, int'($urandom_range(12)));
        run_fit($sformatf("sweep step %0d", step));
        if (real'(expected.pair_best - expected.single_best) / real'(expected.pair_best) > largest_gain)
          largest_gain = real'(expected.pair_best - expected.single_best) / real'(expected.pair_best);
        error = real'(8 * int'(point) + int'(offset)) - 64.0 * (position - real'(GRID_ORIGIN));
        if (error < 0.0 ? -error > worst : error > worst) worst = (error < 0.0) ? -error : error;
        if (error > SWEEP_LIMIT || error < -SWEEP_LIMIT)
          fail($sformatf("sweep step %0d: %.2f units from the true position", step, error));
      end
      $display(
          "[fit] sweep: worst error %.2f units (1/64 sample), second path gain at most %.5f of the fit (limit %.5f)",
          worst, largest_gain, 1.0 / 128.0);
    end

    // Two paths 6 dB apart, the weaker first, 1/2 to 2 samples apart
    // From one sample apart every fit must land within 1/4 sample of the first
    // path. Closer pairs are ill-conditioned on the 16-bit datapath, so there
    // the test holds them to the accuracy figure of 90% within 10 cm.
    $display("[fit] two paths 6 dB apart, %0d spacings", PAIR_SPACINGS);
    for (int d = FIT_SPACING_MIN; d < FIT_SPACING_MIN + PAIR_SPACINGS; d++) begin
      for (
          int trial = 0; trial < ((d < CLOSE_SPACING) ? CLOSE_TRIALS_PER_SPACING : PAIR_TRIALS_PER_SPACING); trial++
      ) begin
        int  first;
        real amplitude;
        first = int'($urandom_range(FIT_PAIR_FIRST_POINTS - 1));
        amplitude = real'(longint'(1) << (12 + $urandom_range(10)));
        if (first + d >= FIT_POINTS) first = FIT_POINTS - 1 - d;
        clear_window();
        plant(first, amplitude / 2.0);
        plant(first + d, amplitude);
        load(0, int'($urandom_range(12)));
        run_fit($sformatf("pair %0d + %0d", first, d));
        if (d < CLOSE_SPACING) close_checked++;
        else pair_checked++;
        if (int'(point) > first + PAIR_TOLERANCE || int'(point) < first - PAIR_TOLERANCE) begin
          if (d < CLOSE_SPACING) close_misses++;
          else pair_misses++;
          $display("[fit] miss: first path at %0d, second %0d later, fitted at %0d, two paths %0d", first, d, point,
                   two_paths);
        end
      end
    end
    $display("[fit] pairs 1 to 2 samples apart: %0d of %0d missed, closer pairs: %0d of %0d missed", pair_misses,
             pair_checked, close_misses, close_checked);
    if (pair_misses != 0)
      fail($sformatf(
           "%0d of %0d pairs at least one sample apart fitted more than %0d/8 sample from the first path",
           pair_misses,
           pair_checked,
           PAIR_TOLERANCE
           ));
    if (100 * close_misses > CLOSE_MISS_PERCENT * close_checked)
      fail($sformatf(
           "%0d of %0d pairs under one sample apart fitted more than %0d/8 sample from the first path",
           close_misses,
           close_checked,
           PAIR_TOLERANCE
           ));

    // A first path 6 dB down, 2 to 4 samples before a strongest path on the edge
    // With the reset FP_PEAK_FRACTION such a pair puts t_e on the strongest
    // path, which lies in the window at WINDOW_LEAD plus up to half a sample.
    $display("[fit] %0d early paths 2 to 4 samples before the edge", EARLY_TRIALS);
    begin
      int misses = 0;
      for (int trial = 0; trial < EARLY_TRIALS; trial++) begin
        real strongest = real'(WINDOW_LEAD) + real'($urandom_range(1000)) / 2000.0;
        real lead = EARLY_MIN + (EARLY_MAX - EARLY_MIN) * real'($urandom_range(1000)) / 1000.0;
        real amplitude = real'(longint'(1) << (12 + $urandom_range(10)));
        real error;
        clear_window();
        plant_at(strongest - lead, amplitude / 2.0);
        plant_at(strongest, amplitude);
        load(0, int'($urandom_range(12)));
        run_fit($sformatf("early path %0d", trial));
        error = real'(8 * int'(point) + int'(offset)) / 64.0 - (strongest - lead - real'(GRID_ORIGIN));
        if (error > real'(PAIR_TOLERANCE) / 8.0 || error < -real'(PAIR_TOLERANCE) / 8.0) begin
          misses++;
          $display("[fit] miss: first path %.3f samples before the strongest, fitted %.3f samples off", lead, error);
        end
      end
      $display("[fit] early paths: %0d of %0d fitted more than %0d/8 sample off", misses, EARLY_TRIALS, PAIR_TOLERANCE);
      if (misses != 0) fail($sformatf("%0d early paths missed", misses));
    end

    // Noisy pairs against the model only
    $display("[fit] %0d noisy pairs", NOISY_PAIR_TRIALS);
    for (int trial = 0; trial < NOISY_PAIR_TRIALS; trial++) begin
      real amplitude;
      real sigma;
      int  first;
      int  d;
      amplitude = real'(longint'(1) << (14 + $urandom_range(8)));
      sigma = amplitude * 0.05;
      first = int'($urandom_range(FIT_PAIR_FIRST_POINTS - 1));
      d = FIT_SPACING_MIN + int'($urandom_range(12));
      if (first + d >= FIT_POINTS) first = FIT_POINTS - 1 - d;
      clear_window();
      plant(first, amplitude / 2.0);
      plant(first + d, amplitude);
      add_noise(sigma);
      load(32'(longint'(4.0 * sigma * sigma) >> 12), 6);
      run_fit($sformatf("noisy pair %0d", trial));
    end

    // Flush in mid-fit, then a clean fit
    $display("[fit] flush in mid-fit");
    clear_window();
    plant(20, 1.0e6);
    load(0, 4);
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat (300 + $urandom_range(1500)) @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    repeat (2) @(posedge clk);
    if (done) fail("done after flush");
    run_fit("after flush");

    // Reset in mid-fit, then a start in the first clock after it
    $display("[fit] reset in mid-fit");
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat (900) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    run_fit("first clock after reset");

    repeat (10) @(posedge clk);
    $display("[fit] %0d fits, %0d with two paths, worst latency %0d clocks", fits, two_path_fits, worst_clocks);
    if (worst_clocks > LATENCY_LIMIT) fail($sformatf("fit took %0d clocks, limit %0d", worst_clocks, LATENCY_LIMIT));
    if (errors != 0) begin
      $display("TEST FAILED fp_fit: %0d mismatches", errors);
      $fatal(1);
    end
    $display("TEST PASSED fp_fit");
    $finish;
  end

endmodule
