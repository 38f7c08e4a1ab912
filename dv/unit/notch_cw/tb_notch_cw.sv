// Notch unit testbench

`timescale 1ns / 1ps

module tb_notch_cw;
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;

  `include "mnr_notch_model.svh"

  localparam int WATCHDOG_CLOCKS = 400_000;
  localparam int BLOCK_CLOCKS = 100;
  localparam int MAX_TONES = 2;
  localparam int RING = 16;
  localparam real PI = 3.14159265358979;
  localparam real DEPTH_TARGET_DB = 30.0;
  localparam int CONVERGENCE_LIMIT = 4000;
  localparam real LOSS_LIMIT_DB = 0.3;
  localparam real FOUND_FRACTION_LIMIT = 0.01;
  localparam real DIRECT_ERROR_LIMIT = 0.5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mnr_notch_cfg_t cfg_first, cfg_second;
  logic enable;
  logic [NUM_LANES-1:0] valid;
  mnr_notch_iq_t [NUM_LANES-1:0] samples;
  logic [NUM_LANES-1:0] first_valid, second_valid;
  mnr_notch_iq_t [NUM_LANES-1:0] first_samples, second_samples;
  logic first_found, second_found;
  logic [NOTCH_FREQUENCY_WIDTH-1:0] first_frequency, second_frequency;
  logic [NOTCH_LATENCY:0] enable_delay;

  mnr_rx_notch u_first (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg_first),
      .cond_notch_enable_p0  (enable),
      .cond_notch_valid_p0   (valid),
      .cond_notch_sample_p0  (samples),
      .notch_cond_valid_p10  (first_valid),
      .notch_cond_sample_p10 (first_samples),
      .notch_host_found_q    (first_found),
      .notch_host_frequency_q(first_frequency)
  );

  mnr_rx_notch u_second (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg_second),
      .cond_notch_enable_p0  (enable_delay[NOTCH_LATENCY]),
      .cond_notch_valid_p0   (first_valid),
      .cond_notch_sample_p0  (first_samples),
      .notch_cond_valid_p10  (second_valid),
      .notch_cond_sample_p10 (second_samples),
      .notch_host_found_q    (second_found),
      .notch_host_frequency_q(second_frequency)
  );

  always #1.5 clk = ~clk;

  // Models of both instances and their expected outputs by clock
  notch_model first_model, second_model;
  model_iq_t first_expected[RING][NUM_LANES];
  bit [NUM_LANES-1:0] first_expected_valid[RING];
  model_iq_t second_expected[RING][NUM_LANES];
  bit [NUM_LANES-1:0] second_expected_valid[RING];
  bit first_expected_found[RING], second_expected_found[RING];
  bit enable_ring[RING];
  longint clock_count, total_clocks, scenario_base;
  bit in_reset;
  int errors;

  // Scenario stimulus
  int tone_count;
  real tone_amplitude[MAX_TONES], tone_frequency[MAX_TONES], tone_phase[MAX_TONES];
  real tone_drift[MAX_TONES];
  longint tone_onset[MAX_TONES];
  real signal_sigma;
  bit random_full_scale, random_valid, random_gaps;
  longint sample_index;

  // Replay of each tone and of the rest through both notches, in floating point
  typedef struct {
    real i;
    real q;
  } complex_t;
  localparam int PARTS = MAX_TONES + 1;
  complex_t part_input[PARTS][NUM_LANES];
  complex_t first_part_out[RING][PARTS][NUM_LANES];
  complex_t replay_last_input[2][PARTS], replay_last_output[2][PARTS];

  // Measurements
  real block_in[MAX_TONES], block_out[MAX_TONES];
  real window_in[MAX_TONES], window_out[MAX_TONES];
  longint converged_at[MAX_TONES];
  bit measure_second;
  longint window_start;
  real direct_error, direct_count;
  real cross_real, cross_imag, power_in, power_out;
  longint found_clocks, found_samples;

  task automatic fail(string message);
    errors++;
    $display("[tb_notch_cw] clock %0d: %s", clock_count, message);
    if (errors > 10) begin
      $display("TEST FAILED notch_cw: %s", message);
      $fatal(1);
    end
  endtask

  function automatic complex_t gaussian(real sigma);
    real u1, u2, radius;
    complex_t value;
    u1 = (real'($urandom) + 1.0) / 4294967296.0;
    u2 = real'($urandom) / 4294967296.0;
    radius = sigma * $sqrt(-2.0 * $ln(u1));
    value.i = radius * $cos(2.0 * PI * u2);
    value.q = radius * $sin(2.0 * PI * u2);
    return value;
  endfunction

  function automatic int round_sample(real value);
    int rounded = int'($floor(value + 0.5));
    return rounded < -256 ? -256 : rounded > 255 ? 255 : rounded;
  endfunction

  function automatic real decibels(real ratio);
    return 10.0 * $log10(ratio);
  endfunction

  // Direct first-order recursion y = x - c x[n-1] + p y[n-1] with the model's coefficients
  function automatic complex_t replay(int notch, int part, complex_t x, model_coef_t coef);
    complex_t c, p, y, last_x, last_y;
    c.i = real'(coef.zero.i) / 16384.0;
    c.q = real'(coef.zero.q) / 16384.0;
    p.i = real'(coef.pole.i) / 16384.0;
    p.q = real'(coef.pole.q) / 16384.0;
    last_x = replay_last_input[notch][part];
    last_y = replay_last_output[notch][part];
    y.i = x.i - (c.i * last_x.i - c.q * last_x.q) + (p.i * last_y.i - p.q * last_y.q);
    y.q = x.q - (c.i * last_x.q + c.q * last_x.i) + (p.i * last_y.q + p.q * last_y.i);
    replay_last_input[notch][part] = x;
    replay_last_output[notch][part] = y;
    return y;
  endfunction

  // Compare both instances with their models
  task automatic check_outputs();
    int slot = int'(clock_count % RING);
    if (first_valid !== first_expected_valid[slot] || second_valid !== second_expected_valid[slot]) begin
      fail($sformatf("valid %b %b, expected %b %b", first_valid, second_valid,
                     first_expected_valid[slot], second_expected_valid[slot]));
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (first_samples[lane].i !== first_expected[slot][lane].i[NOTCH_DATA_WIDTH-1:0] ||
          first_samples[lane].q !== first_expected[slot][lane].q[NOTCH_DATA_WIDTH-1:0]) begin
        fail($sformatf("first notch lane %0d is %0d,%0d, model %0d,%0d", lane,
                       first_samples[lane].i, first_samples[lane].q,
                       first_expected[slot][lane].i, first_expected[slot][lane].q));
      end
      if (second_samples[lane].i !== second_expected[slot][lane].i[NOTCH_DATA_WIDTH-1:0] ||
          second_samples[lane].q !== second_expected[slot][lane].q[NOTCH_DATA_WIDTH-1:0]) begin
        fail($sformatf("second notch lane %0d is %0d,%0d, model %0d,%0d", lane,
                       second_samples[lane].i, second_samples[lane].q,
                       second_expected[slot][lane].i, second_expected[slot][lane].q));
      end
    end
    if (first_frequency !== NOTCH_FREQUENCY_WIDTH'(first_model.frequency(clock_count)) ||
        second_frequency !== NOTCH_FREQUENCY_WIDTH'(second_model.frequency(clock_count))) begin
      fail($sformatf("frequency %0d %0d, model %0d %0d", first_frequency, second_frequency,
                     first_model.frequency(clock_count), second_model.frequency(clock_count)));
    end
    if (first_found !== first_expected_found[slot] || second_found !== second_expected_found[slot]) begin
      fail($sformatf("found %b %b, model %b %b", first_found, second_found,
                     first_expected_found[slot], second_expected_found[slot]));
    end
  endtask

  // Make the samples of the next clock
  task automatic make_samples(longint clock, output model_iq_t lanes[NUM_LANES],
                              output bit [NUM_LANES-1:0] lane_valid);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      complex_t total, noise;
      real n = real'(sample_index);
      total = '{0.0, 0.0};
      for (int tone = 0; tone < tone_count; tone++) begin
        real angle = tone_phase[tone] + tone_frequency[tone] * n + 0.5 * tone_drift[tone] * n * n;
        complex_t value = '{0.0, 0.0};
        if (clock >= tone_onset[tone]) begin
          value.i = tone_amplitude[tone] * $cos(angle);
          value.q = tone_amplitude[tone] * $sin(angle);
        end
        part_input[tone][lane] = value;
        total.i += value.i;
        total.q += value.q;
      end
      if (random_full_scale) begin
        lanes[lane].i = longint'($urandom_range(511)) - 256;
        lanes[lane].q = longint'($urandom_range(511)) - 256;
      end else begin
        noise = gaussian(signal_sigma);
        lanes[lane].i = round_sample(total.i + noise.i);
        lanes[lane].q = round_sample(total.q + noise.q);
      end
      part_input[MAX_TONES][lane].i = real'(lanes[lane].i) - total.i;
      part_input[MAX_TONES][lane].q = real'(lanes[lane].q) - total.q;
      sample_index++;
    end
    lane_valid = random_valid ? NUM_LANES'($urandom_range(7)) : '1;
    if (random_valid && $urandom_range(3) != 0) lane_valid = '1;
  endtask

  function automatic longint scenario_clock();
    return clock_count - scenario_base;
  endfunction

  // One clock: check the outputs, then start the next clock
  task automatic cycle(bit enable_in);
    @(posedge clk);
    if (!in_reset && clock_count >= 0) check_outputs();
    advance(enable_in);
  endtask

  // Drive the inputs of the next clock, run the models and the replay
  task automatic advance(bit enable_in);
    model_iq_t lanes[NUM_LANES], first_in[NUM_LANES];
    bit [NUM_LANES-1:0] lane_valid;
    int next_slot;
    bit second_enable;
    clock_count++;
    total_clocks++;
    if (cfg_pending) begin
      cfg_first <= pending_first;
      cfg_second <= pending_second;
      first_model.cfg = pending_first;
      second_model.cfg = pending_second;
      cfg_pending = 1'b0;
    end
    if (total_clocks > WATCHDOG_CLOCKS) begin
      $display("TEST FAILED notch_cw: watchdog after %0d clocks", WATCHDOG_CLOCKS);
      $fatal(1);
    end
    next_slot = int'(clock_count % RING);

    if (enable_in) begin
      make_samples(scenario_clock(), lanes, lane_valid);
    end else begin
      foreach (lanes[lane]) lanes[lane] = '{0, 0};
      lane_valid = '0;
    end
    if (random_gaps && $urandom_range(499) == 0) enable_in = 1'b0;
    enable <= enable_in;
    valid <= lane_valid;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      samples[lane].i <= NOTCH_DATA_WIDTH'(lanes[lane].i);
      samples[lane].q <= NOTCH_DATA_WIDTH'(lanes[lane].q);
    end
    enable_delay <= {enable_delay[NOTCH_LATENCY-1:0], enable_in};

    // First notch
    first_model.step(enable_in, lane_valid, lanes);
    enable_ring[next_slot] = enable_in;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      first_expected[(next_slot+NOTCH_LATENCY)%RING][lane] = first_model.out_sample[lane];
    end
    first_expected_valid[(next_slot+NOTCH_LATENCY)%RING] = first_model.out_valid;
    first_expected_found[(next_slot+1)%RING] = first_model.found_out;

    // Second notch sees the first one's output of ten clocks earlier
    second_enable = enable_ring[(next_slot+RING-NOTCH_LATENCY)%RING] && clock_count >= NOTCH_LATENCY;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      first_in[lane] = first_expected[next_slot][lane];
    end
    second_model.step(second_enable, first_expected_valid[next_slot], first_in);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      second_expected[(next_slot+NOTCH_LATENCY)%RING][lane] = second_model.out_sample[lane];
    end
    second_expected_valid[(next_slot+NOTCH_LATENCY)%RING] = second_model.out_valid;
    second_expected_found[(next_slot+1)%RING] = second_model.found_out;

    replay_clock(enable_in, second_enable, next_slot);
  endtask

  // Replay the parts and collect the measurements
  task automatic replay_clock(bit first_enable, bit second_enable, int slot);
    model_coef_t first_coef = first_model.coef_used[(clock_count)%notch_model::HISTORY];
    model_coef_t second_coef = second_model.coef_used[(clock_count)%notch_model::HISTORY];
    for (int part = 0; part < PARTS; part++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        complex_t out_first, out_second, delayed;
        if (first_enable) begin
          out_first = replay(0, part, part_input[part][lane], first_coef);
        end else begin
          out_first = '{0.0, 0.0};
          replay_last_input[0][part] = '{0.0, 0.0};
          replay_last_output[0][part] = '{0.0, 0.0};
        end
        first_part_out[(slot+NOTCH_LATENCY)%RING][part][lane] = out_first;
        delayed = first_part_out[slot][part][lane];
        if (second_enable) begin
          out_second = replay(1, part, delayed, second_coef);
        end else begin
          out_second = '{0.0, 0.0};
          replay_last_input[1][part] = '{0.0, 0.0};
          replay_last_output[1][part] = '{0.0, 0.0};
        end

        // Tone power in and left over, through one or both notches
        if (part < tone_count && first_enable) begin
          real left_i = measure_second ? out_second.i : out_first.i;
          real left_q = measure_second ? out_second.q : out_first.q;
          real in_power = part_input[part][lane].i ** 2 + part_input[part][lane].q ** 2;
          real left_power = left_i ** 2 + left_q ** 2;
          block_in[part] += in_power;
          block_out[part] += left_power;
          if (scenario_clock() >= window_start) begin
            window_in[part] += in_power;
            window_out[part] += left_power;
          end
        end
      end
    end
  endtask

  // Direct recursion against the look-ahead output, and the signal correlation
  task automatic compare_direct();
    int slot = int'(clock_count % RING);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      complex_t sum = '{0.0, 0.0};
      for (int part = 0; part < PARTS; part++) begin
        sum.i += first_part_out[slot][part][lane].i;
        sum.q += first_part_out[slot][part][lane].q;
      end
      if (scenario_clock() >= window_start && enable_ring[(slot+RING-NOTCH_LATENCY)%RING]) begin
        direct_error += (sum.i - real'(first_expected[slot][lane].i)) ** 2 +
            (sum.q - real'(first_expected[slot][lane].q)) ** 2;
        direct_count += 1.0;
      end
    end
  endtask

  // The new configuration applies from the next clock, in the models as in the design
  bit cfg_pending;
  mnr_notch_cfg_t pending_first, pending_second;

  task automatic set_cfg(mnr_notch_cfg_t first, mnr_notch_cfg_t second);
    pending_first = first;
    pending_second = second;
    cfg_pending = 1'b1;
  endtask

  task automatic start_scenario(mnr_notch_cfg_t first, mnr_notch_cfg_t second);
    for (int index = 0; index < 40; index++) cycle(1'b0);
    set_cfg(first, second);
    for (int index = 0; index < 40; index++) cycle(1'b0);
    for (int tone = 0; tone < MAX_TONES; tone++) begin
      block_in[tone] = 0.0;
      block_out[tone] = 0.0;
      window_in[tone] = 0.0;
      window_out[tone] = 0.0;
      converged_at[tone] = -1;
    end
    direct_error = 0.0;
    direct_count = 0.0;
    found_clocks = 0;
    found_samples = 0;
    sample_index = 0;
    scenario_base = clock_count + 1;
  endtask

  // Run enabled clocks, tracking the block depth of every tone
  task automatic run_enabled(longint clocks, longint measure_from);
    window_start = measure_from;
    for (longint index = 0; index < clocks; index++) begin
      cycle(1'b1);
      compare_direct();
      if (scenario_clock() >= measure_from) begin
        found_samples++;
        if (first_found) found_clocks++;
      end
      if ((scenario_clock() + 1) % BLOCK_CLOCKS == 0) begin
        for (int tone = 0; tone < tone_count; tone++) begin
          if (block_in[tone] > 0.0) begin
            if (decibels(block_in[tone] / (block_out[tone] + 1e-30)) >= DEPTH_TARGET_DB) begin
              if (converged_at[tone] < 0) converged_at[tone] = scenario_clock() + 1 - BLOCK_CLOCKS;
            end else begin
              converged_at[tone] = -1;
            end
          end
          block_in[tone] = 0.0;
          block_out[tone] = 0.0;
        end
      end
    end
  endtask

  function automatic mnr_notch_cfg_t default_cfg(real start_frequency);
    mnr_notch_cfg_t value;
    value.bypass = 1'b0;
    value.adapt = 1'b1;
    value.pole_shift = 4'd6;
    value.search_pole_shift = 4'd3;
    value.track_gain = 4'd9;
    value.search_gain = 4'd5;
    value.search_log2 = 4'd7;
    value.power_shift = 4'd4;
    value.detect_shift = 3'd3;
    value.start_frequency = NOTCH_FREQUENCY_WIDTH'(longint'($floor(
        start_frequency / (2.0 * PI) * 65536.0 + 0.5)));
    return value;
  endfunction

  function automatic mnr_notch_cfg_t bypassed(mnr_notch_cfg_t value);
    value.bypass = 1'b1;
    return value;
  endfunction

  task automatic set_tone(int tone, real frequency, real amplitude, real drift, longint onset);
    tone_frequency[tone] = frequency;
    tone_amplitude[tone] = amplitude;
    tone_phase[tone] = 2.0 * PI * real'($urandom) / 4294967296.0;
    tone_drift[tone] = drift;
    tone_onset[tone] = onset;
  endtask

  function automatic real tone_depth(int tone);
    return decibels(window_in[tone] / (window_out[tone] + 1e-30));
  endfunction

  // Scenarios
  real frequencies[4] = '{0.3, 1.5, -2.5, 3.0};
  real levels[3] = '{25.0, 30.0, 35.0};
  real worst_depth;
  longint worst_convergence;
  string failures;

  task automatic note_failure(string message);
    $display("[tb_notch_cw] FAIL %s", message);
    if (failures == "") failures = message;
  endtask

  task automatic scenario_cw();
    real amplitude = 120.0;
    worst_depth = 1000.0;
    worst_convergence = 0;
    $display("[tb_notch_cw] single tone sweep, depth over clocks 5000 to 8000");
    foreach (frequencies[f]) begin
      foreach (levels[l]) begin
        tone_count = 1;
        set_tone(0, frequencies[f], amplitude, 0.0, 0);
        signal_sigma = amplitude / $sqrt(2.0 * $pow(10.0, levels[l] / 10.0));
        start_scenario(default_cfg(0.0), bypassed(default_cfg(0.0)));
        run_enabled(8000, 5000);
        $display("[tb_notch_cw]   tone %5.2f rad/sample at %2.0f dB: depth %5.1f dB, converged after %0d clocks, direct recursion error %.3f LSB^2",
                 frequencies[f], levels[l], tone_depth(0), converged_at[0],
                 direct_error / direct_count);
        if (tone_depth(0) < worst_depth) worst_depth = tone_depth(0);
        if (converged_at[0] < 0 || converged_at[0] > worst_convergence) begin
          worst_convergence = converged_at[0] < 0 ? 1 << 30 : converged_at[0];
        end
        if (tone_depth(0) < DEPTH_TARGET_DB) note_failure("single tone depth below 30 dB");
        if (converged_at[0] < 0 || converged_at[0] > CONVERGENCE_LIMIT) begin
          note_failure("single tone convergence too slow");
        end
        if (direct_error / direct_count > DIRECT_ERROR_LIMIT) begin
          note_failure("look-ahead output strays from the direct recursion");
        end
      end
    end
    $display("[tb_notch_cw]   worst depth %.1f dB, slowest convergence %0d clocks", worst_depth,
             worst_convergence);
  endtask

  task automatic scenario_drift();
    real drift = 0.02 / 60000.0;
    tone_count = 1;
    set_tone(0, 0.5, 120.0, drift, 0);
    signal_sigma = 120.0 / $sqrt(2.0 * $pow(10.0, 3.0));
    start_scenario(default_cfg(0.0), bypassed(default_cfg(0.0)));
    run_enabled(20000, 5000);
    $display("[tb_notch_cw] drifting tone, 0.5 to 0.52 rad/sample over 20000 clocks: depth %.1f dB, frequency word %0d",
             tone_depth(0), first_frequency);
    if (tone_depth(0) < DEPTH_TARGET_DB) note_failure("drifting tone depth below 30 dB");
  endtask

  task automatic scenario_onset();
    tone_count = 1;
    set_tone(0, -1.1, 120.0, 0.0, 6000);
    signal_sigma = 120.0 / $sqrt(2.0 * $pow(10.0, 3.0));
    start_scenario(default_cfg(0.0), bypassed(default_cfg(0.0)));
    run_enabled(12000, 9000);
    $display("[tb_notch_cw] tone switched on at clock 6000: converged %0d clocks after onset, depth %.1f dB",
             converged_at[0] - 6000, tone_depth(0));
    if (tone_depth(0) < DEPTH_TARGET_DB) note_failure("late tone depth below 30 dB");
    if (converged_at[0] < 6000 || converged_at[0] - 6000 > CONVERGENCE_LIMIT) begin
      note_failure("late tone convergence too slow");
    end
  endtask

  task automatic scenario_two_tones();
    tone_count = 2;
    set_tone(0, 0.8, 100.0, 0.0, 0);
    set_tone(1, -1.7, 100.0 * $pow(10.0, -3.0 / 20.0), 0.0, 0);
    signal_sigma = 100.0 / $sqrt(2.0 * $pow(10.0, 3.0));
    start_scenario(default_cfg(0.0), default_cfg(0.5));
    measure_second = 1'b1;
    run_enabled(15000, 10000);
    measure_second = 1'b0;
    $display("[tb_notch_cw] two tones through both notches: depth %.1f dB at 0.8 rad/sample, %.1f dB at -1.7 rad/sample, found %b %b",
             tone_depth(0), tone_depth(1), first_found, second_found);
    if (tone_depth(0) < DEPTH_TARGET_DB || tone_depth(1) < DEPTH_TARGET_DB) begin
      note_failure("two-tone depth below 30 dB");
    end
  endtask

  task automatic scenario_no_tone();
    real loss;
    tone_count = 0;
    signal_sigma = 30.0 / $sqrt(2.0);
    start_scenario(default_cfg(0.0), bypassed(default_cfg(0.0)));
    cross_real = 0.0;
    cross_imag = 0.0;
    power_in = 0.0;
    power_out = 0.0;
    window_start = 2000;
    for (int index = 0; index < 10000; index++) begin
      int slot;
      cycle(1'b1);
      slot = int'(clock_count % RING);
      if (scenario_clock() >= 2000) begin
        found_samples++;
        if (first_found) found_clocks++;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          complex_t in_value, out_value;
          in_value.i = part_input[MAX_TONES][lane].i;
          in_value.q = part_input[MAX_TONES][lane].q;
          out_value.i = real'(first_expected[slot][lane].i);
          out_value.q = real'(first_expected[slot][lane].q);
          part_delay_push(in_value, lane);
          in_value = part_delay_pop(lane);
          cross_real += out_value.i * in_value.i + out_value.q * in_value.q;
          cross_imag += out_value.q * in_value.i - out_value.i * in_value.q;
          power_in += in_value.i ** 2 + in_value.q ** 2;
          power_out += out_value.i ** 2 + out_value.q ** 2;
        end
      end
    end
    loss = -decibels((cross_real ** 2 + cross_imag ** 2) / (power_in * power_out));
    $display("[tb_notch_cw] no tone: correlation loss %.3f dB, found in %.4f of clocks",
             loss, real'(found_clocks) / real'(found_samples));
    if (loss > LOSS_LIMIT_DB) note_failure("signal loss without a tone too high");
    if (real'(found_clocks) / real'(found_samples) > FOUND_FRACTION_LIMIT) begin
      note_failure("detector reports a tone that is not there");
    end
  endtask

  // Input delay of the latency, to line the input up with the output
  complex_t input_line[NUM_LANES][$];

  task automatic part_delay_push(complex_t value, int lane);
    input_line[lane].push_back(value);
  endtask

  function automatic complex_t part_delay_pop(int lane);
    if (input_line[lane].size() > NOTCH_LATENCY) return input_line[lane].pop_front();
    return '{0.0, 0.0};
  endfunction

  task automatic scenario_bypass();
    tone_count = 1;
    set_tone(0, 2.2, 120.0, 0.0, 0);
    signal_sigma = 120.0 / $sqrt(2.0 * $pow(10.0, 3.0));
    start_scenario(bypassed(default_cfg(0.0)), bypassed(default_cfg(0.0)));
    run_enabled(3000, 2000);
    $display("[tb_notch_cw] bypass: output equals the input ten clocks earlier, found %b, frequency word %0d",
             first_found, first_frequency);
    if (!first_found) note_failure("detector silent in bypass");
  endtask

  // Leave reset on the next edge and start clock 0 there
  task automatic release_reset(bit enable_first);
    @(posedge clk);
    rst_n <= 1'b1;
    in_reset = 1'b0;
    first_model.reset();
    second_model.reset();
    for (int slot = 0; slot < RING; slot++) begin
      enable_ring[slot] = 1'b0;
      first_expected_valid[slot] = '0;
      second_expected_valid[slot] = '0;
      first_expected_found[slot] = 1'b0;
      second_expected_found[slot] = 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        first_expected[slot][lane] = '{0, 0};
        second_expected[slot][lane] = '{0, 0};
      end
    end
    clock_count = -1;
    scenario_base = 0;
    advance(enable_first);
  endtask

  task automatic scenario_frozen();
    $display("[tb_notch_cw] fixed frequency, full-scale random input, random valid bits and enable gaps");
    tone_count = 0;
    random_full_scale = 1'b1;
    random_valid = 1'b1;
    random_gaps = 1'b1;
    for (int run = 0; run < 6; run++) begin
      mnr_notch_cfg_t value = default_cfg(2.0 * PI * real'($urandom_range(65535)) / 65536.0);
      value.adapt = 1'b0;
      value.pole_shift = 4'(NOTCH_POLE_SHIFT_MIN + run);
      start_scenario(value, bypassed(value));
      run_enabled(2000, 0);
      $display("[tb_notch_cw]   pole shift %0d, frequency word %0d: compared bit for bit",
               value.pole_shift, value.start_frequency);
    end

    // Reset in mid-traffic, enable again in the first clock after it
    start_scenario(default_cfg(1.0), default_cfg(-1.0));
    run_enabled(500, 0);
    rst_n <= 1'b0;
    in_reset = 1'b1;
    enable <= 1'b0;
    enable_delay <= '0;
    repeat (3) @(posedge clk);
    release_reset(1'b1);
    run_enabled(3000, 0);
    $display("[tb_notch_cw]   reset in mid-traffic and enable in the first clock after it: compared bit for bit");
    random_full_scale = 1'b0;
    random_valid = 1'b0;
    random_gaps = 1'b0;
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    first_model = new();
    second_model = new();
    failures = "";
    enable = 1'b0;
    valid = '0;
    samples = '0;
    enable_delay = '0;
    cfg_first = default_cfg(0.0);
    cfg_second = bypassed(default_cfg(0.0));
    first_model.cfg = cfg_first;
    second_model.cfg = cfg_second;
    in_reset = 1'b1;
    repeat (3) @(posedge clk);
    release_reset(1'b0);
    $display("[tb_notch_cw] seed %0d", seed);

    scenario_frozen();
    scenario_bypass();
    scenario_cw();
    scenario_drift();
    scenario_onset();
    scenario_two_tones();
    scenario_no_tone();

    if (errors != 0) begin
      $display("TEST FAILED notch_cw: %0d mismatches against the model", errors);
      $fatal(1);
    end
    if (failures != "") begin
      $display("TEST FAILED notch_cw: %s", failures);
      $fatal(1);
    end
    $display("[tb_notch_cw] %0d clocks, every output bit for bit against the model", total_clocks);
    $display("TEST PASSED notch_cw");
    $finish;
  end

endmodule
