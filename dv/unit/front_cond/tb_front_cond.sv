// Conditioning unit testbench

`timescale 1ns / 1ps

module tb_front_cond;
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;

  localparam int LATENCY = 5 + NOTCHES_PER_ANTENNA * NOTCH_LATENCY;
  localparam int STATS_LATENCY = 7;
  localparam int RING = 64;
  localparam int CLOCKS_PER_PHASE = 60_000;
  localparam int PHASES = 4;
  localparam int WATCHDOG_CLOCKS = 1_000_000;
  localparam int POWER_WIDTH = 32;
  localparam int CLIP_COUNT_WIDTH = 17;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mnr_cfg_t cfg;
  logic enable, settle;
  mnr_iq8_t [NUM_LANES-1:0] adc;
  mnr_lanes_t lanes;
  mnr_notch_status_t [NOTCHES_PER_ANTENNA-1:0] notch_status;
  logic window_done, window_settle;
  logic [POWER_WIDTH-1:0] power;
  logic [CLIP_COUNT_WIDTH-1:0] clip_count;

  mnr_rx_cond #(
      .POWER_WIDTH     (POWER_WIDTH),
      .CLIP_COUNT_WIDTH(CLIP_COUNT_WIDTH)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .ctl_cond_enable_p0      (enable),
      .ctl_cond_notch_freeze   (1'b0),
      .rf_cond_settle_p0       (settle),
      .adc_cond_sample_p0      (adc),
      .cond_derot_lanes_p19    (lanes),
      .cond_host_notch_status_q(notch_status),
      .cond_agc_notch_restart_q(),
      .cond_agc_window_done_q  (window_done),
      .cond_agc_window_settle_q(window_settle),
      .cond_agc_power_q        (power),
      .cond_agc_clip_count_q   (clip_count)
  );

  always #1.5 clk = ~clk;

  // Expected outputs by clock
  mnr_lanes_t expected_lanes[RING];
  bit expected_done[RING];
  bit expected_settle[RING];
  longint expected_power[RING];
  longint expected_clips[RING];

  // Model state
  longint dc_i, dc_q;
  int hold;
  int window_clocks;
  longint window_power, window_clips;
  bit window_settle_seen;
  bit model_enabled;

  // Coverage counts
  int clipped_samples, blanked_samples, saturated_updates, windows, restarts, requantized;
  int errors;
  longint clock_count;

  task automatic fail(string message);
    errors++;
    $display("[tb_front_cond] clock %0d: %s", clock_count, message);
    if (errors > 10) begin
      $display("TEST FAILED front_cond: %s", message);
      $fatal(1);
    end
  endtask

  function automatic longint floor_shift(longint value, int shift);
    return value >>> shift;
  endfunction

  function automatic int clamp(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function automatic int magnitude(int value);
    return value < 0 ? -value : value;
  endfunction

  // Model one input clock
  task automatic model_clock(longint clock);
    int out_slot, stats_slot;
    int raw_i[3], raw_q[3], centered_i[3], centered_q[3], sum_i, sum_q, level;
    bit clip[3];
    longint next_i, next_q, clock_power;
    int clock_clips;

    out_slot = int'((clock + LATENCY) % RING);
    stats_slot = int'((clock + STATS_LATENCY) % RING);
    expected_lanes[out_slot] = '0;
    expected_done[stats_slot] = 1'b0;

    if (!enable) begin
      model_enabled = 1'b0;
      return;
    end
    if (!model_enabled) begin
      dc_i = 0;
      dc_q = 0;
      hold = 0;
      window_clocks = 0;
      window_power = 0;
      window_clips = 0;
      window_settle_seen = 1'b0;
      model_enabled = 1'b1;
      restarts++;
    end

    // Clip flags and DC removal
    sum_i = 0;
    sum_q = 0;
    for (int lane = 0; lane < 3; lane++) begin
      raw_i[lane] = int'(adc[lane].i);
      raw_q[lane] = int'(adc[lane].q);
      clip[lane] = raw_i[lane] == -128 || raw_i[lane] == 127 || raw_q[lane] == -128 ||
          raw_q[lane] == 127;
      sum_i += raw_i[lane];
      sum_q += raw_q[lane];
      centered_i[lane] = raw_i[lane] - int'(floor_shift(dc_i + 32768, 16));
      centered_q[lane] = raw_q[lane] - int'(floor_shift(dc_q + 32768, 16));
    end
    if (cfg.dc_enable) begin
      next_i = dc_i + floor_shift(longint'(sum_i) * 65536, cfg.dc_shift) -
          floor_shift(3 * dc_i, cfg.dc_shift);
      next_q = dc_q + floor_shift(longint'(sum_q) * 65536, cfg.dc_shift) -
          floor_shift(3 * dc_q, cfg.dc_shift);
      if (next_i > 8388607 || next_i < -8388608 || next_q > 8388607 || next_q < -8388608) begin
        saturated_updates++;
      end
      dc_i = next_i > 8388607 ? 8388607 : next_i < -8388608 ? -8388608 : next_i;
      dc_q = next_q > 8388607 ? 8388607 : next_q < -8388608 ? -8388608 : next_q;
    end else begin
      dc_i = 0;
      dc_q = 0;
    end

    // Blanking in sample order, then requantization
    level = int'(cfg.blank_level);
    clock_power = 0;
    clock_clips = 0;
    for (int lane = 0; lane < 3; lane++) begin
      if (level != 0 && magnitude(centered_i[lane]) + magnitude(centered_q[lane]) > level) begin
        centered_i[lane] = 0;
        centered_q[lane] = 0;
        hold = int'(cfg.blank_hold);
        blanked_samples++;
      end else if (hold > 0) begin
        centered_i[lane] = 0;
        centered_q[lane] = 0;
        hold--;
        blanked_samples++;
      end
      if (centered_i[lane] != clamp(centered_i[lane], -127, 127)) requantized++;
      centered_i[lane] = clamp(centered_i[lane], -127, 127);
      centered_q[lane] = clamp(centered_q[lane], -127, 127);
      expected_lanes[out_slot].sample[lane].i = SAMPLE_WIDTH'(centered_i[lane]);
      expected_lanes[out_slot].sample[lane].q = SAMPLE_WIDTH'(centered_q[lane]);
      expected_lanes[out_slot].valid[lane] = !settle;
      clock_power += centered_i[lane] * centered_i[lane] + centered_q[lane] * centered_q[lane];
      clock_clips += int'(clip[lane]);
      if (clip[lane]) clipped_samples++;
    end

    // Window statistics
    window_power += clock_power;
    window_clips += clock_clips;
    window_settle_seen |= settle;
    window_clocks++;
    if (window_clocks == (1 << cfg.agc_window)) begin
      expected_done[stats_slot] = 1'b1;
      expected_settle[stats_slot] = window_settle_seen;
      expected_power[stats_slot] = window_power;
      expected_clips[stats_slot] = window_clips;
      window_clocks = 0;
      window_power = 0;
      window_clips = 0;
      window_settle_seen = 1'b0;
      windows++;
    end
  endtask

  task automatic check_outputs(longint clock);
    int slot;
    slot = int'(clock % RING);
    if (lanes !== expected_lanes[slot]) begin
      fail($sformatf("lanes %p, expected %p", lanes, expected_lanes[slot]));
    end
    if (window_done !== expected_done[slot]) begin
      fail($sformatf("window done %0b, expected %0b", window_done, expected_done[slot]));
    end else if (expected_done[slot]) begin
      if (longint'(power) != expected_power[slot] || longint'(clip_count) != expected_clips[slot] ||
          window_settle !== expected_settle[slot]) begin
        fail($sformatf(
             "window power %0d clips %0d settle %0b, expected %0d %0d %0b",
             power,
             clip_count,
             window_settle,
             expected_power[slot],
             expected_clips[slot],
             expected_settle[slot]
             ));
      end
    end
  endtask

  // Stimulus
  int
      dc_offset_i,
      dc_offset_q,
      noise,
      impulse_rate,
      segment_left,
      quiet_left,
      quiet_clocks,
      settle_left;

  function automatic logic signed [7:0] adc_value(int offset);
    int value;
    value = offset + int'($urandom_range(2 * noise)) - noise;
    if (impulse_rate != 0 && $urandom_range(impulse_rate - 1) == 0) begin
      value = $urandom_range(1) == 1 ? 127 : -128;
    end
    return 8'(clamp(value, -128, 127));
  endfunction

  task automatic new_settings(int phase);
    cfg.dc_enable = $urandom_range(3) != 0;
    cfg.dc_shift  = phase == 0 ? 4'($urandom_range(2, 15)) : 4'($urandom_range(15));

    // Phase 1 often runs the unstable shifts that saturate the estimate
    if (phase == 1 && $urandom_range(1) == 1) begin
      cfg.dc_enable = 1'b1;
      cfg.dc_shift  = 4'($urandom_range(1));
    end
    case ($urandom_range(
        3
    ))
      0: cfg.blank_level = '0;
      1: cfg.blank_level = 9'($urandom_range(1, 60));
      default: cfg.blank_level = 9'($urandom_range(100, 511));
    endcase
    case ($urandom_range(
        4
    ))
      0: cfg.blank_hold = '0;
      1: cfg.blank_hold = 8'($urandom_range(1, 3));
      2: cfg.blank_hold = 8'd255;
      default: cfg.blank_hold = 8'($urandom_range(255));
    endcase
    cfg.agc_window = phase == 3 ? 4'($urandom_range(15)) : 4'($urandom_range(6));
    dc_offset_i = int'($urandom_range(120)) - 60;
    dc_offset_q = int'($urandom_range(120)) - 60;
    noise = int'($urandom_range(1, 80));
    impulse_rate = $urandom_range(2) == 0 ? 0 : int'($urandom_range(20, 400));
  endtask

  task automatic drive_inputs(int phase);
    if (segment_left == 0) begin
      quiet_left   = $urandom_range(1, 12);
      quiet_clocks = quiet_left;
      segment_left = -1;
    end
    if (quiet_left > 0) begin
      enable = 1'b0;
      quiet_left--;
      if (quiet_left == 0) begin
        segment_left = phase == 3 ? 40_000 : int'($urandom_range(500, 5000));
      end
      if (quiet_left == 0 && quiet_clocks >= 8 && $urandom_range(3) != 0) begin
        new_settings(phase);
      end
    end else begin
      enable = 1'b1;
      segment_left--;
    end

    if (settle_left > 0) begin
      settle_left--;
    end else if ($urandom_range(1999) == 0) begin
      settle_left = $urandom_range(1, 100);
    end
    settle = settle_left != 0;

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      adc[lane].i = adc_value(dc_offset_i);
      adc[lane].q = adc_value(dc_offset_q);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("[tb_front_cond] seed %0d", seed);

    cfg = '0;
    enable = 1'b0;
    settle = 1'b0;
    adc = '0;
    foreach (expected_lanes[i]) begin
      expected_lanes[i]  = '0;
      expected_done[i]   = 1'b0;
      expected_settle[i] = 1'b0;
      expected_power[i]  = 0;
      expected_clips[i]  = 0;
    end
    model_enabled = 1'b0;
    segment_left = -1;
    quiet_left = 10;
    settle_left = 0;
    new_settings(0);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Settings change only after the pipeline has drained
    clock_count = 0;
    for (int phase = 0; phase < PHASES; phase++) begin
      if (phase == 0) begin
        $display("[tb_front_cond] phase %0d, DC shift of 2 or more", phase);
      end else if (phase == 3) begin
        $display("[tb_front_cond] phase %0d, long windows", phase);
      end else begin
        $display("[tb_front_cond] phase %0d, any DC shift", phase);
      end
      repeat (CLOCKS_PER_PHASE) begin
        @(negedge clk);
        check_outputs(clock_count);
        drive_inputs(phase);
        model_clock(clock_count);
        clock_count++;
      end
      $display(
          "[tb_front_cond] %0d clocks: %0d clipped, %0d blanked, %0d requantized, %0d saturated DC updates, %0d windows, %0d restarts",
          clock_count, clipped_samples, blanked_samples, requantized, saturated_updates, windows,
          restarts);
    end

    if (errors != 0) begin
      $display("TEST FAILED front_cond: %0d mismatches", errors);
      $fatal(1);
    end
    if (clipped_samples == 0 || blanked_samples == 0 || requantized == 0 ||
        saturated_updates == 0 || windows == 0 || restarts < 3) begin
      $display("TEST FAILED front_cond: a stimulus case was not reached");
      $fatal(1);
    end
    $display("TEST PASSED front_cond");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("TEST FAILED front_cond: watchdog after %0d clocks", WATCHDOG_CLOCKS);
    $fatal(1);
  end

endmodule
