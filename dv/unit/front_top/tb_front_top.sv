// Receive front end testbench

`timescale 1ns / 1ps

module tb_front_top;
  import mnr_pkg::*;

  localparam int FRONT_LATENCY = FRONT_LATENCY_CLOCKS;
  localparam int LOAD_CLOCKS = 5;
  localparam int RING = 64;
  localparam int CLOCKS = 120_000;
  localparam int WATCHDOG_CLOCKS = 1_000_000;
  localparam longint HALF_SAMPLE = 64'sd2147483648;
  localparam longint FULL_SAMPLE = 64'sd4294967296;
  localparam longint PHASE_MOD = 64'd1 << 32;
  localparam longint TIME_MOD = 64'd1 << TIME_WIDTH;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mnr_cfg_t cfg;
  logic [TIME_WIDTH-1:0] time_now;
  logic enable, settle;
  mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] adc;
  logic carrier_load, clock_load, jump;
  logic [31:0] carrier_rate, clock_rate;
  logic [TAP_WIDTH-1:0] jump_offset;
  logic [FRAME_WIDTH-1:0] lookup_frame;
  logic boundary_hit;
  logic [TIME_WIDTH-1:0] boundary_time;
  mnr_lanes_t [NUM_ANTENNAS-1:0] lanes;
  mnr_label_bundle_t label;
  mnr_notch_status_t [NUM_ANTENNAS-1:0][NOTCHES_PER_ANTENNA-1:0] notch_status;
  logic [NUM_ANTENNAS-1:0] window_done, window_settle;
  logic [NUM_ANTENNAS-1:0][31:0] power;
  logic [NUM_ANTENNAS-1:0][16:0] clip_count;

  mnr_rx_front dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .seq_front_time_p0         (time_now),
      .ctl_front_enable_p0       (enable),
      .ctl_front_notch_freeze    (1'b0),
      .rf_front_settle_p0        (settle),
      .adc_front_sample_p0       (adc),
      .trk_front_carrier_load_p0 (carrier_load),
      .trk_front_carrier_rate_p0 (carrier_rate),
      .trk_front_clock_load_p0   (clock_load),
      .trk_front_clock_rate_p0   (clock_rate),
      .trk_front_jump_p0         (jump),
      .trk_front_jump_offset_p0  (jump_offset),
      .dlm_front_frame_p0        (lookup_frame),
      .front_dlm_boundary_hit_p1 (boundary_hit),
      .front_dlm_boundary_time_p1(boundary_time),
      .front_corr_lanes_p23      (lanes),
      .front_corr_label_p23      (label),
      .front_trk_phase_p23       (),
      .front_host_notch_status_q (notch_status),
      .front_agc_window_done_q   (window_done),
      .front_agc_window_settle_q (window_settle),
      .front_agc_power_q         (power),
      .front_agc_clip_count_q    (clip_count),
      .front_agc_notch_restart_q ()
  );

  always #1.5 clk = ~clk;

  // Stimulus history by clock
  logic enable_at[RING];
  logic settle_at[RING];
  longint time_at[RING];
  mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] adc_at[RING];
  logic carrier_due[RING], clock_due[RING], jump_due[RING];
  longint carrier_due_rate[RING], clock_due_rate[RING];
  int jump_due_offset[RING];

  // Model state
  int cos_table[256], sin_table[256];
  longint phase, rate_r, tau, rho;
  int taps, last_tap, last_frame;
  bit history_valid[16];
  int history_frame[16];
  longint history_time[16];
  bit lookup_hit_expected;
  longint lookup_time_expected;
  bit lookup_pending;

  // Coverage counts
  int first_labels, skips, repeats, jumps, carrier_loads, clock_loads, hits, restarts;
  int window_pulses;
  int errors;
  longint clock_count;

  task automatic fail(string message);
    errors++;
    $display("[tb_front_top] clock %0d: %s", clock_count, message);
    if (errors > 10) begin
      $display("TEST FAILED front_top: %s", message);
      $fatal(1);
    end
  endtask

  function automatic int round_half_away(real value);
    return value < 0.0 ? -int'($floor(-value + 0.5)) : int'($floor(value + 0.5));
  endfunction

  function automatic int clamp(int value);
    return value > 127 ? 127 : value < -127 ? -127 : value;
  endfunction

  function automatic int slot_of(longint clock);
    return int'((clock + 4 * RING) % RING);
  endfunction

  // Predict the outputs of one clock from the port samples FRONT_LATENCY clocks earlier
  task automatic check_output(longint clock);
    mnr_lanes_t [NUM_ANTENNAS-1:0] lanes_expected;
    mnr_label_bundle_t label_expected;
    int port_slot, slot, index, c, s, tap[3], frame[3], skip_tap, skip_frame;
    bit enabled, first, skip, repeat_lane;
    longint angle, sum, port_time;

    lanes_expected = '0;
    label_expected = '0;
    slot = slot_of(clock);
    port_slot = slot_of(clock - FRONT_LATENCY);
    enabled = clock >= FRONT_LATENCY && enable_at[port_slot];
    first = enabled && !enable_at[slot_of(clock-FRONT_LATENCY-1)];
    port_time = time_at[port_slot];

    if (!enabled) begin
      foreach (history_valid[i]) history_valid[i] = 1'b0;
    end else begin
      // Carrier NCO
      if (first) begin
        phase  = 0;
        rate_r = longint'(cfg.carrier_rate);
      end else begin
        phase = (phase + 3 * rate_r) % PHASE_MOD;
        if (carrier_due[slot]) begin
          rate_r = carrier_due_rate[slot];
          carrier_loads++;
        end
      end

      // Conditioning is neutral here, so only requantization acts
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        angle = (phase + lane * rate_r) % PHASE_MOD;
        index = int'(((angle + (64'd1 << 23)) >> 24) % 256);
        c = cos_table[index];
        s = sin_table[index];
        for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
          int i_in, q_in;
          i_in = clamp(int'(adc_at[port_slot][antenna][lane].i));
          q_in = clamp(int'(adc_at[port_slot][antenna][lane].q));
          lanes_expected[antenna].sample[lane].i = 8'(clamp((i_in * c + q_in * s + 128) >>> 8));
          lanes_expected[antenna].sample[lane].q = 8'(clamp((q_in * c - i_in * s + 128) >>> 8));
          lanes_expected[antenna].valid[lane] = !settle_at[port_slot];
        end
      end

      // Clock NCO and labels
      skip = 1'b0;
      repeat_lane = 1'b0;
      if (first) begin
        tau  = 0;
        rho  = longint'($signed(cfg.clock_rate));
        taps = 8 * cfg.code_len;
        for (int i = 0; i < 3; i++) begin
          tap[i]   = i;
          frame[i] = 0;
        end
        first_labels++;
        restarts++;
      end else begin
        if (clock_due[slot]) begin
          rho = clock_due_rate[slot];
          clock_loads++;
        end
        sum = tau + 3 * rho;
        skip = sum >= HALF_SAMPLE;
        repeat_lane = sum < -HALF_SAMPLE;
        tau = skip ? sum - FULL_SAMPLE : repeat_lane ? sum + FULL_SAMPLE : sum;
        tap[0] = last_tap + (skip ? 2 : repeat_lane ? 0 : 1);
        frame[0] = last_frame;
        if (tap[0] >= taps) begin
          tap[0] -= taps;
          frame[0] = (frame[0] + 1) & 16'hFFFF;
        end
        skip_tap   = (last_tap + 1) % taps;
        skip_frame = skip_tap == 0 ? (last_frame + 1) & 16'hFFFF : last_frame;
        if (jump_due[slot]) begin
          tap[0] = (tap[0] + jump_due_offset[slot]) % taps;
          jumps++;
        end
        for (int i = 1; i < 3; i++) begin
          tap[i]   = (tap[i-1] + 1) % taps;
          frame[i] = tap[i] == 0 ? (frame[i-1] + 1) & 16'hFFFF : frame[i-1];
        end
        if (skip) begin
          label_expected.skip = 1'b1;
          label_expected.skip_tap = TAP_WIDTH'(skip_tap);
          label_expected.skip_frame = FRAME_WIDTH'(skip_frame);
          skips++;
        end
        if (repeat_lane) repeats++;
        label_expected.jump = jump_due[slot];
      end
      for (int i = 0; i < 3; i++) begin
        label_expected.lane[i].valid = 1'b1;
        label_expected.lane[i].repeat_tap = i == 0 && repeat_lane;
        label_expected.lane[i].frame = FRAME_WIDTH'(frame[i]);
        label_expected.lane[i].tap = TAP_WIDTH'(tap[i]);
        if (tap[i] == 0 && !(i == 0 && repeat_lane)) begin
          record_boundary(frame[i], port_time + 64 * i);
        end
      end
      if (skip && skip_tap == 0) record_boundary(skip_frame, port_time - 64);
      last_tap   = tap[2];
      last_frame = frame[2];
    end

    if (lanes !== lanes_expected) begin
      fail($sformatf("samples %p, expected %p", lanes, lanes_expected));
    end
    if (label !== label_expected) begin
      fail($sformatf("labels %p, expected %p", label, label_expected));
    end
  endtask

  function automatic void record_boundary(int frame, longint value);
    history_valid[frame%16] = 1'b1;
    history_frame[frame%16] = frame;
    history_time[frame%16]  = (value + TIME_MOD) % TIME_MOD;
  endfunction

  task automatic issue_lookup();
    lookup_frame = FRAME_WIDTH'(last_frame - int'($urandom_range(18)));
    lookup_hit_expected = history_valid[lookup_frame%16] &&
        history_frame[lookup_frame%16] == int'(lookup_frame);
    lookup_time_expected = history_time[lookup_frame%16];
    lookup_pending = 1'b1;
  endtask

  task automatic check_lookup();
    if (!lookup_pending) return;
    if (boundary_hit !== lookup_hit_expected) begin
      fail($sformatf("lookup hit %0b, expected %0b", boundary_hit, lookup_hit_expected));
    end else if (lookup_hit_expected) begin
      hits++;
      if (longint'(boundary_time) != lookup_time_expected) begin
        fail($sformatf("boundary time %0d, expected %0d", boundary_time, lookup_time_expected));
      end
    end
  endtask

  // Stimulus
  int segment_left, quiet_left, quiet_clocks, settle_left;
  longint time_start;

  task automatic drive_inputs(longint clock);
    int slot, due;
    slot = slot_of(clock);
    due = slot_of(clock + LOAD_CLOCKS);
    time_now = TIME_WIDTH'((time_start + 192 * clock) % TIME_MOD);
    carrier_load = 1'b0;
    clock_load = 1'b0;
    jump = 1'b0;
    carrier_rate = $urandom;
    clock_rate = $urandom;
    jump_offset = TAP_WIDTH'($urandom);

    if (segment_left == 0) begin
      quiet_left = $urandom_range(3) == 0 ? 1 :
          $urandom_range(FRONT_LATENCY + 3, FRONT_LATENCY + 11);
      quiet_clocks = quiet_left;
      segment_left = -1;
    end
    if (quiet_left > 0) begin
      enable = 1'b0;
      quiet_left--;
      if (quiet_left == 0) begin
        segment_left = $urandom_range(3000, 15_000);
        if (quiet_clocks >= FRONT_LATENCY + 3) begin
          cfg.code_len = $urandom_range(1) == 1 ? 7'd127 : 7'($urandom_range(31, 126));
          cfg.carrier_rate = $urandom;
          cfg.clock_rate = 32'(int'($urandom_range(343_598)) - 171_799);
          cfg.agc_window = 4'($urandom_range(8));
        end
      end
    end else begin
      enable = 1'b1;
      segment_left--;
      if (segment_left > 30) begin
        if ($urandom_range(999) == 0) begin
          carrier_load = 1'b1;
        end
        if ($urandom_range(999) == 0) begin
          clock_load = 1'b1;
          clock_rate = $urandom_range(1) == 1 ? 32'(int'($urandom_range(200_000_000)) - 100_000_000)
              : 32'(int'($urandom_range(343_598)) - 171_799);
        end
        if ($urandom_range(1999) == 0) begin
          jump = 1'b1;
          jump_offset = TAP_WIDTH'($urandom_range(8 * cfg.code_len - 1));
        end
      end
    end

    if (settle_left > 0) begin
      settle_left--;
    end else if ($urandom_range(999) == 0) begin
      settle_left = $urandom_range(1, 60);
    end
    settle = settle_left != 0;

    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        adc[antenna][lane].i = 8'($urandom);
        adc[antenna][lane].q = 8'($urandom);
      end
    end

    enable_at[slot] = enable;
    settle_at[slot] = settle;
    time_at[slot] = longint'(time_now);
    adc_at[slot] = adc;
    carrier_due[due] = carrier_load;
    carrier_due_rate[due] = longint'(carrier_rate);
    clock_due[due] = clock_load;
    clock_due_rate[due] = longint'($signed(clock_rate));
    jump_due[due] = jump;
    jump_due_offset[due] = int'(jump_offset);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("[tb_front_top] seed %0d", seed);
    for (int i = 0; i < 256; i++) begin
      cos_table[i] = round_half_away(255.0 * $cos(2.0 * 3.14159265358979323846 * i / 256.0));
      sin_table[i] = round_half_away(255.0 * $sin(2.0 * 3.14159265358979323846 * i / 256.0));
    end
    foreach (enable_at[i]) begin
      enable_at[i] = 1'b0;
      settle_at[i] = 1'b0;
      time_at[i] = 0;
      adc_at[i] = '0;
      carrier_due[i] = 1'b0;
      clock_due[i] = 1'b0;
      jump_due[i] = 1'b0;
      carrier_due_rate[i] = 0;
      clock_due_rate[i] = 0;
      jump_due_offset[i] = 0;
    end
    foreach (history_valid[i]) history_valid[i] = 1'b0;

    cfg = '0;
    cfg.code_len = 7'd127;
    cfg.carrier_rate = 32'h0123_4567;
    cfg.clock_rate = 32'd171_799;
    cfg.agc_window = 4'd4;
    enable = 1'b0;
    settle = 1'b0;
    adc = '0;
    carrier_load = 1'b0;
    clock_load = 1'b0;
    jump = 1'b0;
    carrier_rate = '0;
    clock_rate = '0;
    jump_offset = '0;
    lookup_frame = '0;
    time_start = TIME_MOD - 64'd192 * 64'd60_000;
    time_now = TIME_WIDTH'(time_start);
    last_tap = 0;
    last_frame = 0;
    lookup_pending = 1'b0;
    segment_left = -1;
    quiet_left = 20;
    quiet_clocks = 20;
    settle_left = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    clock_count = 0;
    for (int block = 0; block < 4; block++) begin
      repeat (CLOCKS / 4) begin
        @(negedge clk);
        check_lookup();
        issue_lookup();
        check_output(clock_count);
        window_pulses += $countones(window_done);
        drive_inputs(clock_count);
        clock_count++;
      end
      $display(
          "[tb_front_top] %0d clocks: %0d restarts, %0d skips, %0d repeats, %0d jumps, %0d carrier loads, %0d clock loads, %0d lookup hits, %0d statistics windows",
          clock_count, restarts, skips, repeats, jumps, carrier_loads, clock_loads, hits,
          window_pulses);
    end

    if (errors != 0) begin
      $display("TEST FAILED front_top: %0d mismatches", errors);
      $fatal(1);
    end
    if (restarts < 3 || skips == 0 || repeats == 0 || jumps == 0 || carrier_loads == 0 ||
        clock_loads == 0 || hits == 0 || window_pulses == 0) begin
      $display("TEST FAILED front_top: a stimulus case was not reached");
      $fatal(1);
    end
    $display("TEST PASSED front_top");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("TEST FAILED front_top: watchdog after %0d clocks", WATCHDOG_CLOCKS);
    $fatal(1);
  end

endmodule
