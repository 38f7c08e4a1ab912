// Notch unit testbench

`timescale 1ns / 1ps

module tb_notch_cw;
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;

  `include "mnr_notch_model.svh"

  localparam int RING = 64;
  localparam int MAX_TONES = 2;
  localparam int PARTS = MAX_TONES + 1;
  localparam real PI = 3.14159265358979323846;
  localparam real DEPTH_TARGET_DB = 30.0;
  localparam int FIND_LIMIT = 1200;
  localparam real LOSS_LIMIT_DB = 0.2;
  localparam int FIND_LEVEL = 80;
  localparam int LOSE_LEVEL = 32;
  localparam int FIRST_TRACK = 508;
  localparam int GAP_CLOCK = 430;

  // First find of a run that starts at record 0, in the clock in which record d enters notch 1
  localparam int GAP_DECISION_CLOCK = notch_pair_model::FIRST_DECISION * notch_pair_model::STRIDE
      + notch_pair_model::DECISION_RECORDS + NOTCH_LATENCY;
  localparam int GAP_MAX_CLOCKS = NOTCH_LATENCY;
  localparam int GAP_MAX_LEAD = NOTCH_LATENCY + 1;
  localparam int QUIET_CLOCKS = 600;

  typedef struct {
    real i;
    real q;
  } complex_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mnr_notch_cfg_t [1:0] cfg;
  logic enable, freeze;
  logic [NUM_LANES-1:0] first_valid;
  mnr_notch_iq_t [NUM_LANES-1:0] first_samples;
  logic [NUM_LANES-1:0] first_out_valid, second_out_valid;
  mnr_notch_iq_t [NUM_LANES-1:0] first_out, second_out;
  logic [1:0] found, restart_request;
  logic [1:0][NOTCH_FREQUENCY_WIDTH-1:0] frequency;
  logic first_found, second_found;
  logic first_restart, second_restart;
  logic [NOTCH_FREQUENCY_WIDTH-1:0] first_frequency, second_frequency;

  mnr_rx_notch_pair u_pair (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .cond_pair_enable_p0  (enable),
      .cond_pair_freeze     (freeze),
      .cond_pair_valid_p0   (first_valid),
      .cond_pair_sample_p0  (first_samples),
      .pair_cond_valid_p14  (second_out_valid),
      .pair_cond_sample_p14 (second_out),
      .pair_cond_restart_q  (),
      .pair_host_found_q    (found),
      .pair_host_frequency_q(frequency)
  );

  // Probe the output of the first notch and the request of each notch
  assign first_out_valid = u_pair.middle_valid;
  assign first_out = u_pair.middle_sample;
  assign restart_request = u_pair.restart;
  assign first_found = found[0];
  assign second_found = found[1];
  assign first_restart = restart_request[0];
  assign second_restart = restart_request[1];
  assign first_frequency = frequency[0];
  assign second_frequency = frequency[1];

  always #1.5 clk = ~clk;

  // Model and the expected outputs by clock
  notch_pair_model model;
  model_iq_t expected[2][RING][NUM_LANES];
  bit [NUM_LANES-1:0] expected_valid[2][RING];
  longint clock_count;
  int errors;
  bit release_reset;

  // Stimulus of the running scenario
  string scenario;
  int tone_count;
  real tone_amplitude[MAX_TONES], tone_frequency[MAX_TONES], tone_phase[MAX_TONES];
  real tone_drift[MAX_TONES];
  longint tone_on[MAX_TONES], tone_off[MAX_TONES];
  real noise_sigma;
  bit pulses, sparse, multipath, full_scale, random_valid, random_gaps, random_freeze;
  int code[31];
  longint pulse_at;
  longint sample_index, scenario_clock;

  // Floating-point replay of each part through both notches
  complex_t part_input[PARTS][NUM_LANES];
  complex_t part_first[RING][PARTS][NUM_LANES];
  complex_t replay_estimate[2][PARTS];
  longint measure_start, measure_end;
  real part_in_power[PARTS], part_first_power[PARTS], part_out_power[PARTS];
  real signal_cross, signal_in_power;
  longint found_at[2];
  longint output_start, output_end;
  real output_power, output_tone_power;
  longint found_clocks[2];
  longint restart_at[2];
  int restarts[2];
  int finds[2];
  int dropped_finds;
  longint find_clock;

  task automatic fail(string message);
    errors++;
    $display("[tb_notch_cw] %s clock %0d: %s", scenario, clock_count, message);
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

  function automatic longint round_sample(real value);
    longint rounded = longint'($floor(value + 0.5));
    return rounded < -127 ? -127 : rounded > 127 ? 127 : rounded;
  endfunction

  function automatic real decibels(real ratio);
    return 10.0 * $log10(ratio);
  endfunction

  // Make the three samples of one clock and their parts
  function automatic void make_samples(output model_iq_t lanes[NUM_LANES]);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      complex_t total = '{0.0, 0.0};
      complex_t noise;
      real n = real'(sample_index);
      for (int tone = 0; tone < MAX_TONES; tone++) begin
        complex_t value = '{0.0, 0.0};
        if (tone < tone_count && scenario_clock >= tone_on[tone] &&
            scenario_clock < tone_off[tone]) begin
          real angle = tone_phase[tone] + tone_frequency[tone] * n + 0.5 * tone_drift[tone] * n * n;
          value.i = tone_amplitude[tone] * $cos(angle);
          value.q = tone_amplitude[tone] * $sin(angle);
        end
        part_input[tone][lane] = value;
        total.i += value.i;
        total.q += value.q;
      end
      if (full_scale) begin
        lanes[lane].i = longint'($urandom_range(254)) - 127;
        lanes[lane].q = longint'($urandom_range(254)) - 127;
      end else if (sparse) begin
        // A shaped pulse every 128 samples for 1,024 clocks, then one pulse per 768 samples in
        // silence with its peak on lane 0, which a lag of lanes 1 and 0 alone takes for a tone
        int shape[7] = '{-8, 0, 38, 63, 38, 0, -8};
        int polarity = ($urandom_range(1) == 0) ? -1 : 1;
        if ((scenario_clock % 2048) < 1024 ? sample_index % 128 == 0 : sample_index % 768 == 6)
          pulse_at = sample_index;
        if (pulse_at >= 0 && sample_index - pulse_at < 7) begin
          lanes[lane].i = shape[sample_index-pulse_at] * polarity;
          lanes[lane].q = shape[sample_index-pulse_at] * ((sample_index / 128) % 2 == 0 ? 1 : 0);
        end else begin
          lanes[lane].i = 0;
          lanes[lane].q = 0;
        end
      end else if (multipath) begin
        // A noiseless L = 31 preamble through two paths, the earlier one 2 samples ahead at
        // 0.7 and 0.137 turn, which the former lag rule took for a tone
        int shape[7] = '{-8, 0, 38, 63, 38, 0, -8};
        real angle = 2.0 * PI * 0.137;
        real value_i = 0.0, value_q = 0.0;
        for (int path = 0; path < 2; path++) begin
          longint position = sample_index + (path == 0 ? 0 : 2);
          int offset = int'(position % 8);
          int chip = int'((position / 8) % 31);
          if (offset < 7) begin
            if (path == 0) begin
              value_i += real'(code[chip] * shape[offset]);
            end else begin
              value_i += 0.7 * $cos(angle) * real'(code[chip] * shape[offset]);
              value_q += 0.7 * $sin(angle) * real'(code[chip] * shape[offset]);
            end
          end
        end
        lanes[lane].i = round_sample(value_i);
        lanes[lane].q = round_sample(value_q);
      end else if (pulses) begin
        // Shaped pulses every eight samples, as the transmitter sends them
        int shape[7] = '{-8, 0, 38, 63, 38, 0, -8};
        int offset = int'(sample_index % 8);
        int polarity = int'(((sample_index / 8) * 2654435761) % 3) - 1;
        lanes[lane].i = offset < 7 ? polarity * shape[offset] : 0;
        lanes[lane].q = 0;
      end else begin
        noise = gaussian(noise_sigma);
        lanes[lane].i = round_sample(total.i + noise.i);
        lanes[lane].q = round_sample(total.q + noise.q);
      end
      part_input[MAX_TONES][lane].i = real'(lanes[lane].i) - total.i;
      part_input[MAX_TONES][lane].q = real'(lanes[lane].q) - total.q;
      sample_index++;
    end
  endfunction

  // Replay one part through one notch with the model's phasors and states
  function automatic complex_t replay_lane(int notch, complex_t x, int lane);
    real c = real'(notch_pair_model::cos_table[model.last_index[notch][lane]]);
    real s = real'(notch_pair_model::sin_table[model.last_index[notch][lane]]);
    complex_t d;
    d.i = x.i * c + x.q * s;
    d.q = x.q * c - x.i * s;
    return d;
  endfunction

  function automatic void replay(int notch, complex_t x[PARTS][NUM_LANES],
                                 output complex_t y[PARTS][NUM_LANES], input bit running);
    real scale = real'(longint'(1) << model.mu_shift);
    for (int part = 0; part < PARTS; part++) begin
      complex_t sum = '{0.0, 0.0};
      if (!running || !model.last_track[notch]) begin
        replay_estimate[notch][part] = '{0.0, 0.0};
        y[part] = x[part];
        continue;
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        complex_t d = replay_lane(notch, x[part][lane], lane);
        sum.i += d.i;
        sum.q += d.q;
      end
      replay_estimate[notch][part].i += (16.0 * sum.i - 3.0 * replay_estimate[notch][part].i) / scale;
      replay_estimate[notch][part].q += (16.0 * sum.q - 3.0 * replay_estimate[notch][part].q) / scale;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        real c = real'(notch_pair_model::cos_table[model.last_index[notch][lane]]);
        real s = real'(notch_pair_model::sin_table[model.last_index[notch][lane]]);
        real r_i = replay_estimate[notch][part].i / 256.0;
        real r_q = replay_estimate[notch][part].q / 256.0;
        y[part][lane].i = x[part][lane].i - (r_i * c - r_q * s) / 256.0;
        y[part][lane].q = x[part][lane].q - (r_i * s + r_q * c) / 256.0;
      end
    end
  endfunction

  // Compare the outputs and status of this clock
  task automatic check_clock();
    int slot = int'(clock_count % RING);
    for (int notch = 0; notch < 2; notch++) begin
      logic [NUM_LANES-1:0] valid_seen = notch == 0 ? first_out_valid : second_out_valid;
      mnr_notch_iq_t [NUM_LANES-1:0] seen = notch == 0 ? first_out : second_out;
      logic found_seen = notch == 0 ? first_found : second_found;
      logic restart_seen = notch == 0 ? first_restart : second_restart;
      logic [NOTCH_FREQUENCY_WIDTH-1:0] frequency_seen = notch == 0 ? first_frequency :
          second_frequency;
      if (valid_seen !== expected_valid[notch][slot]) begin
        fail($sformatf(
             "notch %0d valid %b, model %b", notch, valid_seen, expected_valid[notch][slot]));
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (seen[lane].i !== NOTCH_DATA_WIDTH'(expected[notch][slot][lane].i) ||
            seen[lane].q !== NOTCH_DATA_WIDTH'(expected[notch][slot][lane].q)) begin
          fail($sformatf(
               "notch %0d lane %0d is %0d,%0d, model %0d,%0d",
               notch,
               lane,
               seen[lane].i,
               seen[lane].q,
               expected[notch][slot][lane].i,
               expected[notch][slot][lane].q
               ));
        end
      end
      if (restart_seen !== model.status_restart[notch]) begin
        fail($sformatf(
             "notch %0d restart %b, model %b", notch, restart_seen, model.status_restart[notch]));
      end
      if (found_seen !== model.status_track[notch] ||
          frequency_seen !== NOTCH_FREQUENCY_WIDTH'(model.status_frequency[notch])) begin
        fail($sformatf(
             "notch %0d status %b %0d, model %b %0d",
             notch,
             found_seen,
             frequency_seen,
             model.status_track[notch],
             model.status_frequency[notch]
             ));
      end
    end
  endtask

  // Run one clock: drive the inputs, run the models and the replay, check the outputs
  task automatic cycle(bit enable_in, bit freeze_in);
    model_iq_t lanes[NUM_LANES];
    bit [NUM_LANES-1:0] lane_valid;
    complex_t first_parts[PARTS][NUM_LANES], second_parts[PARTS][NUM_LANES];
    int slot, out_slot;
    bit second_in;

    @(negedge clk);
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 1'b0;
    end
    clock_count++;
    slot = int'(clock_count % RING);
    out_slot = int'((clock_count + NOTCH_LATENCY) % RING);

    // Inputs of this clock
    if (random_gaps && $urandom_range(999) == 0) enable_in = 1'b0;
    if (random_freeze) freeze_in = $urandom_range(7) == 0;
    make_samples(lanes);
    lane_valid = '1;
    if (random_valid && $urandom_range(3) == 0) lane_valid = NUM_LANES'($urandom_range(7));
    enable = enable_in;
    freeze = freeze_in;
    first_valid = lane_valid;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      first_samples[lane].i = NOTCH_DATA_WIDTH'(lanes[lane].i);
      first_samples[lane].q = NOTCH_DATA_WIDTH'(lanes[lane].q);
    end

    // Both notches and their search, each notch on the record that enters it in this clock
    model.run_clock(enable_in, lane_valid, freeze_in, lanes);
    second_in = model.second_enable;
    for (int notch = 0; notch < 2; notch++) begin
      expected_valid[notch][out_slot] = model.out_valid[notch];
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        expected[notch][out_slot][lane] = model.out[notch][lane];
      end
    end
    check_clock();

    // Replay the parts and measure
    replay(0, part_input, first_parts, enable_in);
    part_first[slot] = first_parts;
    replay(1, part_first[(slot+RING-NOTCH_LATENCY)%RING], second_parts, second_in);
    if (scenario_clock >= measure_start && scenario_clock < measure_end) begin
      for (int part = 0; part < PARTS; part++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          part_in_power[part] += part_input[part][lane].i ** 2 + part_input[part][lane].q ** 2;
          part_first_power[part] += first_parts[part][lane].i ** 2 + first_parts[part][lane].q ** 2;
          part_out_power[part] += second_parts[part][lane].i ** 2 + second_parts[part][lane].q ** 2;
        end
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        complex_t earlier = part_input[MAX_TONES][lane];
        signal_cross += earlier.i * first_parts[MAX_TONES][lane].i +
            earlier.q * first_parts[MAX_TONES][lane].q;
        signal_in_power += earlier.i ** 2 + earlier.q ** 2;
      end
    end
    if (scenario_clock >= output_start && scenario_clock < output_end) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        output_power += real'(second_out[lane].i) ** 2 + real'(second_out[lane].q) ** 2;
        output_tone_power += part_input[0][lane].i ** 2 + part_input[0][lane].q ** 2;
      end
    end
    for (int notch = 0; notch < 2; notch++) begin
      if (model.status_track[notch]) begin
        found_clocks[notch]++;
        if (found_at[notch] < 0) found_at[notch] = scenario_clock;
      end
      if (model.status_restart[notch]) begin
        restarts[notch]++;
        restart_at[notch] = scenario_clock;
      end
    end
    if (model.find_target >= 0) begin
      finds[model.find_target]++;
      find_clock = scenario_clock;
    end
    if (model.find_dropped) dropped_finds++;
    scenario_clock++;
  endtask

  // Set the model to the configuration of the design
  function automatic void configure_model();
    model.mu_shift   = 6;
    model.freq_shift = 8;
    model.find_level = FIND_LEVEL;
    model.lose_level = LOSE_LEVEL;
    model.enable[0]  = 1'b1;
    model.enable[1]  = 1'b1;
  endfunction

  // Start a scenario with both notches restarted
  task automatic start(string name, bit enable_first = 1'b1, bit enable_second = 1'b1);
    scenario = name;
    tone_count = 0;
    noise_sigma = 4.0;
    pulses = 0;
    sparse = 0;
    multipath = 0;
    pulse_at = -1;
    full_scale = 0;
    random_valid = 0;
    random_gaps = 0;
    random_freeze = 0;
    for (int tone = 0; tone < MAX_TONES; tone++) begin
      tone_drift[tone] = 0.0;
      tone_on[tone] = 0;
      tone_off[tone] = 64'h7FFF_FFFF_FFFF;
      tone_phase[tone] = 2.0 * PI * real'($urandom) / 4294967296.0;
    end
    repeat (2 * NOTCH_LATENCY + 2) cycle(1'b0, 1'b0);
    cfg[0].enable   = enable_first;
    cfg[1].enable   = enable_second;
    model.enable[0] = enable_first;
    model.enable[1] = enable_second;
    cycle(1'b0, 1'b0);
    sample_index = 0;
    scenario_clock = 0;
    measure_start = 0;
    measure_end = 0;
    for (int part = 0; part < PARTS; part++) begin
      part_in_power[part] = 0.0;
      part_first_power[part] = 0.0;
      part_out_power[part] = 0.0;
    end
    signal_cross = 0.0;
    signal_in_power = 0.0;
    output_start = 0;
    output_end = 0;
    output_power = 0.0;
    output_tone_power = 0.0;
    found_at = '{-1, -1};
    found_clocks = '{0, 0};
    restart_at = '{-1, -1};
    restarts = '{0, 0};
    finds = '{0, 0};
    dropped_finds = 0;
    find_clock = -1;
    $display("[tb_notch_cw] scenario %s", name);
  endtask

  // Add a tone, level in dB above the noise
  task automatic add_tone(real level_db, real frequency, longint on_clock = 0);
    tone_amplitude[tone_count] = noise_sigma * $sqrt(2.0) * $pow(10.0, level_db / 20.0);
    tone_frequency[tone_count] = frequency;
    tone_on[tone_count] = on_clock;
    tone_count++;
  endtask

  function automatic real depth(int part);
    return decibels(part_in_power[part] / (part_out_power[part] + 1e-30));
  endfunction

  function automatic real signal_loss();
    return -20.0 * $log10(signal_cross / signal_in_power);
  endfunction

  // Tone cases: depth, time to find and frequency
  task automatic tone_case(real level_db, real frequency);
    real reported;
    start($sformatf("tone %.1f rad at %.0f dB", frequency, level_db));
    noise_sigma = 60.0 / ($sqrt(2.0) * $pow(10.0, level_db / 20.0));
    add_tone(level_db, frequency);
    measure_start = 3000;
    measure_end   = 9000;
    repeat (9000) cycle(1'b1, 1'b0);
    reported = 2.0 * PI * real'($signed(first_frequency)) / 65536.0;
    $display(
        "[tb_notch_cw]   found after %0d clocks, depth %.1f dB (first notch %.1f dB), frequency %.4f rad, loss %.3f dB",
        found_at[0], depth(0), decibels(part_in_power[0] / (part_first_power[0] + 1e-30)),
        reported, signal_loss());
    if (found_at[0] < 0 || found_at[0] > FIND_LIMIT) fail("tone not found in time");
    if (depth(0) < DEPTH_TARGET_DB) fail($sformatf("depth %.1f dB below target", depth(0)));
    if (signal_loss() > LOSS_LIMIT_DB) fail($sformatf("signal loss %.3f dB", signal_loss()));
    if (found_clocks[1] != 0) fail("second notch took the tone of the first");
  endtask

  // Break a reception that holds a tone with a gap of gap_clocks low clocks, the last of which
  // reaches the target lead clocks before it would start to tune on the first find, then run a
  // reception without a tone. Notch 1 is the target when notch 0 is bypassed.
  task automatic gap_case(int target, int gap_clocks, int lead, inout int dropped_cases);
    longint tune_clock = GAP_DECISION_CLOCK + 1 - (target == 0 ? 0 : NOTCH_LATENCY);
    longint gap_first = tune_clock - lead - gap_clocks + 1;
    bit expect_find, expect_drop, find_right;
    string name, outcome;
    name = $sformatf(
        "notch %0d, enable low for %0d clocks, %0d clocks before the tuning",
        target,
        gap_clocks,
        lead
    );
    start(name, target == 0, 1'b1);
    noise_sigma = 60.0 / ($sqrt(2.0) * $pow(10.0, 30.0 / 20.0));
    add_tone(30.0, 1.2);
    tone_off[0] = gap_first;

    // Expect a find only when the engine decides before it sees the gap, and its drop when notch
    // 0 is the target and saw the gap by then
    expect_find = gap_first + NOTCH_LATENCY > GAP_DECISION_CLOCK;
    expect_drop = target == 0 && expect_find && gap_first <= GAP_DECISION_CLOCK;

    // Run the reception with the tone and the gap
    while (scenario_clock < gap_first) cycle(1'b1, 1'b0);
    repeat (gap_clocks) cycle(1'b0, 1'b0);

    // Run the reception without a tone, in which neither notch may report a tone from the first
    // record of it that the notch takes
    for (int clock = 0; clock < QUIET_CLOCKS; clock++) begin
      cycle(1'b1, 1'b0);
      for (int notch = 0; notch < 2; notch++) begin
        bit quiet;
        quiet = found[notch] === 1'b0 && frequency[notch] === '0;
        if (clock >= notch * NOTCH_LATENCY && !quiet) begin
          fail($sformatf("notch %0d reports a tone (FREQUENCY %h)", notch, frequency[notch]));
        end
      end
    end

    // Check that the find came at its decision clock, and was dropped when notch 0 had restarted
    find_right = finds[target] == int'(expect_find) &&
        (!expect_find || find_clock == GAP_DECISION_CLOCK);
    if (!find_right) begin
      fail($sformatf("model made %0d finds, the last at clock %0d", finds[target], find_clock));
    end
    if (dropped_finds != int'(expect_drop)) begin
      fail($sformatf("model dropped %0d finds, expected %0d", dropped_finds, expect_drop));
    end
    if (expect_drop) dropped_cases++;
    outcome = !expect_find ? "not made" : expect_drop ? "dropped" : "taken before the restart";
    $display("[tb_notch_cw]   find %s", outcome);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("[tb_notch_cw] seed %0d", seed);
    begin
      bit [4:0] state = '1;
      for (int chip = 0; chip < 31; chip++) begin
        code[chip] = state[4] ? 1 : -1;
        state = {state[3:0], state[4] ^ state[2]};
      end
    end
    model = new();
    configure_model();
    cfg[0] = '{
        enable: 1'b1,
        mu_shift: 4'd6,
        freq_shift: 4'd8,
        find_level: 8'(FIND_LEVEL),
        lose_level: 8'(LOSE_LEVEL)
    };
    cfg[1] = cfg[0];
    enable = 0;
    freeze = 0;
    first_valid = '0;
    first_samples = '0;
    clock_count = 0;
    errors = 0;
    release_reset = 0;
    for (int slot = 0; slot < RING; slot++) begin
      expected_valid[0][slot] = '0;
      expected_valid[1][slot] = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        expected[0][slot][lane] = '{0, 0};
        expected[1][slot][lane] = '{0, 0};
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Full-scale DC right after power-up, the largest bin sum of a block
    start("full-scale DC");
    noise_sigma = 0.0;
    add_tone(0.0, 0.0);
    tone_amplitude[0] = 127.0 * $sqrt(2.0);
    tone_phase[0] = PI / 4.0;
    measure_start = 3000;
    measure_end = 6000;
    repeat (6000) cycle(1'b1, 1'b0);
    $display("[tb_notch_cw]   found after %0d clocks, depth %.1f dB, frequency %0d", found_at[0],
             depth(0), $signed(first_frequency));
    if (found_at[0] < 0 || found_at[0] > FIND_LIMIT) fail("DC not found in time");
    if (depth(0) < DEPTH_TARGET_DB) fail($sformatf("DC depth %.1f dB below target", depth(0)));

    // One tone at several frequencies and levels
    tone_case(25.0, 0.3);
    tone_case(30.0, 1.5);
    tone_case(35.0, -2.5);
    tone_case(25.0, 3.0);

    // Tone alone, depth of the fixed-point output
    start("tone alone");
    noise_sigma = 0.0;
    add_tone(0.0, 0.9);
    tone_amplitude[0] = 60.0;
    output_start = 3000;
    output_end = 6000;
    repeat (6000) cycle(1'b1, 1'b0);
    $display("[tb_notch_cw]   output depth %.1f dB", decibels(output_tone_power / output_power));
    if (decibels(output_tone_power / output_power) < DEPTH_TARGET_DB)
      fail("output depth below target");

    // Drifting tone, 0.5 to 0.52 rad per sample over 20,000 clocks
    start("drifting tone");
    add_tone(25.0, 0.5);
    tone_drift[0] = 0.02 / (3.0 * 20000.0);
    measure_start = 3000;
    measure_end   = 20000;
    repeat (20000) cycle(1'b1, 1'b0);
    $display("[tb_notch_cw]   depth %.1f dB", depth(0));
    if (depth(0) < DEPTH_TARGET_DB) fail("drifting tone not followed");

    // Tone switched on in the middle
    start("tone switched on at clock 6,000");
    add_tone(25.0, -1.1, 6000);
    measure_start = 9000;
    measure_end   = 12000;
    repeat (12000) cycle(1'b1, 1'b0);
    $display("[tb_notch_cw]   found at clock %0d, depth %.1f dB", found_at[0], depth(0));
    if (found_at[0] < 6000 || found_at[0] > 6000 + FIND_LIMIT) begin
      fail("late tone not found in time");
    end
    if (depth(0) < DEPTH_TARGET_DB) fail("late tone depth below target");

    // Two tones, one per notch
    start("two tones");
    noise_sigma = 2.0;
    add_tone(30.0, 0.8);
    add_tone(18.0, -1.7);
    measure_start = 6000;
    measure_end   = 12000;
    repeat (12000) cycle(1'b1, 1'b0);
    $display("[tb_notch_cw]   found at %0d and %0d, depths %.1f dB and %.1f dB", found_at[0],
             found_at[1], depth(0), depth(1));
    if (found_at[0] < 0 || found_at[1] < 0) fail("both tones not found");
    if (depth(0) < DEPTH_TARGET_DB || depth(1) < DEPTH_TARGET_DB)
      fail("two-tone depth below target");

    // Two tones of equal power, one per notch
    start("two equal tones");
    noise_sigma = 2.0;
    add_tone(30.0, 2.0 * PI * 0.11);
    add_tone(30.0, -2.0 * PI * 0.14);
    measure_start = 6000;
    measure_end   = 12000;
    repeat (12000) cycle(1'b1, 1'b0);
    begin
      real first_reported, second_reported;
      first_reported  = 2.0 * PI * real'($signed(first_frequency)) / 65536.0;
      second_reported = 2.0 * PI * real'($signed(second_frequency)) / 65536.0;
      $display(
          "[tb_notch_cw]   found at %0d and %0d, %.4f and %.4f rad, depths %.1f dB and %.1f dB",
          found_at[0], found_at[1], first_reported, second_reported, depth(0), depth(1));
      if (found_at[0] < 0 || found_at[1] < 0) fail("equal tones not both found");
      if (first_reported - second_reported < 0.1 && second_reported - first_reported < 0.1) begin
        fail("both notches on one tone");
      end
      if (depth(0) < DEPTH_TARGET_DB || depth(1) < DEPTH_TARGET_DB)
        fail("equal-tone depth below target");
    end

    // Clean inputs never find a tone
    start("white noise");
    repeat (10000) cycle(1'b1, 1'b0);
    $display("[tb_notch_cw]   found in %0d and %0d clocks", found_clocks[0], found_clocks[1]);
    if (found_clocks[0] != 0 || found_clocks[1] != 0) fail("tone found in white noise");

    start("shaped pulses");
    pulses = 1;
    repeat (10000) cycle(1'b1, 1'b0);
    $display("[tb_notch_cw]   found in %0d and %0d clocks", found_clocks[0], found_clocks[1]);
    if (found_clocks[0] != 0 || found_clocks[1] != 0) fail("tone found in clean pulses");

    start("two-path preamble");
    multipath = 1;
    repeat (10000) cycle(1'b1, 1'b0);
    $display("[tb_notch_cw]   found in %0d and %0d clocks", found_clocks[0], found_clocks[1]);
    if (found_clocks[0] != 0 || found_clocks[1] != 0) fail("tone found in a two-path preamble");

    start("sparse pulses and silence");
    sparse = 1;
    repeat (20000) cycle(1'b1, 1'b0);
    $display("[tb_notch_cw]   found in %0d and %0d clocks", found_clocks[0], found_clocks[1]);
    if (found_clocks[0] != 0 || found_clocks[1] != 0) fail("tone found in sparse pulses");

    // Tone switched on under freeze, 10 dB above the noise, steered and then restarted
    start("tone switched on under freeze");
    add_tone(10.0, 1.1, 3000);
    repeat (12000) cycle(1'b1, 1'b1);
    begin
      real reported;
      reported = 2.0 * PI * real'($signed(first_frequency)) / 65536.0;
      $display("[tb_notch_cw]   found at %0d, restart at %0d, %0d restarts, frequency %.4f rad",
               found_at[0], restart_at[0], restarts[0], reported);
      if (found_at[0] < 3000 || found_at[0] > 3000 + FIND_LIMIT) begin
        fail("frozen tone not found");
      end
      if (restarts[0] != 1 || restart_at[0] != found_at[0] + NOTCH_SETTLE_RECORDS)
        fail("no single restart request at the end of the settling");
      if (restarts[1] != 0) fail("second notch asked for a restart");
    end
    measure_start = scenario_clock;
    measure_end   = scenario_clock + 4000;
    repeat (4000) cycle(1'b1, 1'b1);
    $display("[tb_notch_cw]   depth after the restart %.1f dB", depth(0));
    if (depth(0) < DEPTH_TARGET_DB) fail("frozen tone depth below target");

    // Freeze holds the frequency and the tone
    start("freeze");
    add_tone(25.0, 2.2);
    tone_off[0] = 4000;
    repeat (2000) cycle(1'b1, 1'b0);
    repeat (NOTCH_STEP_RECORDS) cycle(1'b1, 1'b1);
    begin
      logic [NOTCH_FREQUENCY_WIDTH-1:0] held;
      held = first_frequency;
      repeat (4000) begin
        cycle(1'b1, 1'b1);
        if (first_frequency !== held) fail("frequency moved under freeze");
      end
      if (!first_found) fail("tone lost under freeze");
    end
    repeat (1000) cycle(1'b1, 1'b0);
    $display("[tb_notch_cw]   found after release: %b", first_found);
    if (first_found) fail("tone kept after release");

    // Enable gap just before the first find, which the engine made on the old records
    start("enable gap before the find");
    add_tone(30.0, 0.8);
    begin
      int dropped_before;
      dropped_before = model.dropped_finds;
      repeat (GAP_CLOCK) cycle(1'b1, 1'b0);
      cycle(1'b0, 1'b0);
      repeat (3000) cycle(1'b1, 1'b0);
      $display("[tb_notch_cw]   found at %0d, %0d finds dropped", found_at[0],
               model.dropped_finds - dropped_before);
      if (model.dropped_finds - dropped_before != 1)
        fail("no find fell in the clocks after the gap");
    end
    if (found_at[0] <= GAP_CLOCK + FIRST_TRACK || found_at[0] > GAP_CLOCK + FIND_LIMIT) begin
      fail("tone after the gap not found anew");
    end

    // Bypass of the first notch, the second takes the tone
    start("first notch bypassed", 1'b0, 1'b1);
    add_tone(25.0, -0.6);
    measure_start = 3000;
    measure_end   = 6000;
    repeat (6000) cycle(1'b1, 1'b0);
    $display("[tb_notch_cw]   second notch found at %0d, depth %.1f dB", found_at[1], depth(0));
    if (found_clocks[0] != 0 || found_at[1] < 0) fail("bypass did not hand the tone on");

    // Enable gaps of 1 to 7 clocks that end 0 to 8 clocks before a notch would tune, first with
    // notch 0 as the target and then with notch 1 behind a bypassed notch 0
    begin
      int dropped_cases;
      dropped_cases = 0;
      for (int target = 0; target < 2; target++) begin
        for (int gap_clocks = 1; gap_clocks <= GAP_MAX_CLOCKS; gap_clocks++) begin
          for (int lead = 0; lead <= GAP_MAX_LEAD; lead++) begin
            gap_case(target, gap_clocks, lead, dropped_cases);
          end
        end
      end
      $display("[tb_notch_cw] %0d finds dropped after a restart of notch 0", dropped_cases);
    end

    // Full-scale input, random valid bits, enable gaps and freeze
    start("random");
    full_scale = 1;
    random_valid = 1;
    random_gaps = 1;
    random_freeze = 1;
    repeat (20000) cycle(1'b1, 1'b0);
    full_scale = 0;
    add_tone(30.0, 1.9);
    repeat (20000) cycle(1'b1, 1'b0);

    // Reset in mid-traffic, enable in the first clock after it
    start("reset in traffic");
    add_tone(30.0, -0.4);
    repeat (3000) cycle(1'b1, 1'b0);
    @(negedge clk);
    rst_n = 1'b0;
    enable = 1'b0;
    release_reset = 1'b1;
    model = new();
    configure_model();
    for (int slot = 0; slot < RING; slot++) begin
      expected_valid[0][slot] = '0;
      expected_valid[1][slot] = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        expected[0][slot][lane] = '{0, 0};
        expected[1][slot][lane] = '{0, 0};
      end
    end
    found_at = '{-1, -1};
    scenario_clock = 0;
    repeat (3000) cycle(1'b1, 1'b0);
    if (found_at[0] < 0) fail("tone not found after reset");

    $display("[tb_notch_cw] %0d clocks", clock_count);
    if (errors != 0) begin
      $display("TEST FAILED notch_cw: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED notch_cw");
    $finish;
  end

endmodule
