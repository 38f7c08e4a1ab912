// Label unit testbench

`timescale 1ns / 1ps

module tb_front_label;
  import mnr_pkg::*;

  localparam int PORT_CLOCKS = 9;
  localparam int LOAD_CLOCKS = 5;
  localparam int LATENCY = 2;
  localparam int RING = 64;
  localparam int WATCHDOG_CLOCKS = 1_000_000;
  localparam longint HALF_SAMPLE = 64'sd2147483648;
  localparam longint FULL_SAMPLE = 64'sd4294967296;
  localparam longint TIME_MOD = 64'd1 << TIME_WIDTH;
  localparam int RATE_40PPM = 171_799;
  localparam int RATE_LIMIT = 1_431_655_765;
  localparam int DIRECTED_CLOCKS = 2_000;
  localparam logic [31:0] THRESHOLD_FIRST = 32'd715_827_883;
  localparam logic [31:0] THRESHOLD_SECOND = 32'd1_431_655_765;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mnr_cfg_t cfg;
  logic [TIME_WIDTH-1:0] time_now;
  logic enable, valid;
  logic rate_load, jump;
  logic [31:0] rate;
  logic [TAP_WIDTH-1:0] jump_offset;
  logic [FRAME_WIDTH-1:0] lookup_frame;
  logic boundary_hit;
  logic [TIME_WIDTH-1:0] boundary_time;
  mnr_label_bundle_t bundle;

  mnr_rx_label #(
      .PORT_CLOCKS(PORT_CLOCKS),
      .LOAD_CLOCKS(LOAD_CLOCKS)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .seq_label_time_p0         (time_now),
      .front_label_enable_p0     (enable),
      .front_label_valid_p0      (valid),
      .trk_label_rate_load_p0    (rate_load),
      .trk_label_rate_p0         (rate),
      .trk_label_jump_p0         (jump),
      .trk_label_jump_offset_p0  (jump_offset),
      .dlm_label_frame_p0        (lookup_frame),
      .label_dlm_boundary_hit_p1 (boundary_hit),
      .label_dlm_boundary_time_p1(boundary_time),
      .label_corr_bundle_p2      (bundle)
  );

  always #1.5 clk = ~clk;

  // Stimulus history by clock
  logic enable_at[RING];
  logic valid_at[RING];
  longint time_at[RING];
  logic rate_due[RING];
  longint rate_value_due[RING];
  logic jump_due[RING];
  int jump_offset_due[RING];

  // Model state
  longint tau;
  longint rho;
  int taps;
  int last_tap, last_frame;
  bit model_started;
  bit history_valid[16];
  int history_frame[16];
  longint history_time[16];
  bit lookup_expect_hit;
  longint lookup_expect_time;
  bit lookup_pending;

  // Coverage counts
  int skips, repeats, skips_of_tap0, repeats_of_tap0, jumps, hits, misses, restarts, boundaries;
  int skip_thresholds, repeat_thresholds;
  int errors;
  longint clock_count;

  function automatic int wrap_frame(int frame);
    return frame & 16'hFFFF;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("[tb_front_label] clock %0d: %s", clock_count, message);
    if (errors > 10) begin
      $display("TEST FAILED front_label: %s", message);
      $fatal(1);
    end
  endtask

  // Predict and check one output clock
  task automatic check_output(longint clock);
    mnr_label_bundle_t expected;
    int tap[3], frame[3];
    bit skip, repeat_lane, enabled, first;
    int skip_tap, skip_frame;
    longint sum;
    int slot, input_slot;

    expected = '0;
    input_slot = int'((clock - LATENCY) % RING);
    enabled = clock >= LATENCY && enable_at[input_slot];
    first = enabled && (clock < LATENCY + 1 || !enable_at[int'((clock-LATENCY-1)%RING)]);
    slot = int'(clock % RING);

    if (!enabled) begin
      model_started = 1'b0;
      foreach (history_valid[i]) history_valid[i] = 1'b0;
    end else begin
      if (first) begin
        tau  = 0;
        rho  = longint'($signed(cfg.clock_rate));
        taps = 8 * cfg.code_len;
        for (int i = 0; i < 3; i++) begin
          tap[i]   = i;
          frame[i] = 0;
        end
        skip = 1'b0;
        repeat_lane = 1'b0;
        restarts++;
      end else begin
        if (rate_due[slot]) begin
          rho = rate_value_due[slot];
        end
        sum = tau + 3 * rho;
        skip = sum >= HALF_SAMPLE;
        repeat_lane = sum < -HALF_SAMPLE;
        if (sum == HALF_SAMPLE) skip_thresholds++;
        if (sum == -HALF_SAMPLE) repeat_thresholds++;
        tau = skip ? sum - FULL_SAMPLE : repeat_lane ? sum + FULL_SAMPLE : sum;
        if (tau >= HALF_SAMPLE || tau < -HALF_SAMPLE) fail("model tau out of range");

        tap[0]   = last_tap + (skip ? 2 : repeat_lane ? 0 : 1);
        frame[0] = last_frame;
        if (tap[0] >= taps) begin
          tap[0] -= taps;
          frame[0] = wrap_frame(frame[0] + 1);
        end
        skip_tap   = last_tap + 1;
        skip_frame = last_frame;
        if (skip_tap >= taps) begin
          skip_tap -= taps;
          skip_frame = wrap_frame(skip_frame + 1);
        end

        if (jump_due[slot]) begin
          tap[0] = (tap[0] + jump_offset_due[slot]) % taps;
          jumps++;
        end
        for (int i = 1; i < 3; i++) begin
          tap[i]   = tap[i-1] + 1;
          frame[i] = frame[i-1];
          if (tap[i] == taps) begin
            tap[i]   = 0;
            frame[i] = wrap_frame(frame[i] + 1);
          end
        end

        if (skip) begin
          expected.skip = 1'b1;
          expected.skip_tap = TAP_WIDTH'(skip_tap);
          expected.skip_frame = FRAME_WIDTH'(skip_frame);
          skips++;
          if (skip_tap == 0) skips_of_tap0++;
        end
        if (repeat_lane) begin
          repeats++;
          if (tap[0] == 0) repeats_of_tap0++;
        end
        expected.jump = jump_due[slot];
      end

      for (int i = 0; i < 3; i++) begin
        expected.lane[i].valid = valid_at[input_slot];
        expected.lane[i].repeat_tap = i == 0 && repeat_lane;
        expected.lane[i].frame = FRAME_WIDTH'(frame[i]);
        expected.lane[i].tap = TAP_WIDTH'(tap[i]);
      end
      last_tap = tap[2];
      last_frame = frame[2];
      model_started = 1'b1;

      // Record boundary times from the port time of each sample
      for (int i = 0; i < 3; i++) begin
        if (tap[i] == 0 && !(i == 0 && repeat_lane)) begin
          record_boundary(frame[i], port_time(clock, i));
        end
      end
      if (skip && skip_tap == 0) begin
        record_boundary(skip_frame, port_time(clock, 0) - 64);
      end
    end

    if (bundle !== expected) begin
      fail($sformatf("labels %s, expected %s", describe(bundle), describe(expected)));
    end
  endtask

  function automatic string describe(mnr_label_bundle_t value);
    string text;
    text = "";
    for (int i = 0; i < 3; i++) begin
      text = {
        text,
        $sformatf(
            "%0d:%0d%s%s ",
            value.lane[i].frame,
            value.lane[i].tap,
            value.lane[i].valid ? "" : "i",
            value.lane[i].repeat_tap ? "r" : ""
        )
      };
    end
    if (value.skip) text = {text, $sformatf("skip %0d:%0d ", value.skip_frame, value.skip_tap)};
    if (value.jump) text = {text, "jump"};
    return text;
  endfunction

  function automatic longint port_time(longint clock, int lane);
    return (time_at[int'((clock-PORT_CLOCKS)%RING)] + 64 * lane) % TIME_MOD;
  endfunction

  function automatic void record_boundary(int frame, longint value);
    history_valid[frame%16] = 1'b1;
    history_frame[frame%16] = frame;
    history_time[frame%16]  = (value + TIME_MOD) % TIME_MOD;
    boundaries++;
  endfunction

  // Stimulus settings
  int segment_clocks;
  int segment_left;
  int settle_left;
  int quiet_left;
  int quiet_clocks;
  longint time_start;
  longint next_rate;

  function automatic longint pick_rate(int kind);
    case (kind)
      0: return RATE_40PPM;
      1: return -RATE_40PPM;
      2: return $urandom_range(RATE_40PPM);
      3: return -longint'($urandom_range(RATE_40PPM));
      4: return longint'($urandom_range(200_000_000)) - 100_000_000;
      5: return RATE_LIMIT;
      6: return -RATE_LIMIT;
      default: return longint'($urandom_range(2 * RATE_LIMIT)) - RATE_LIMIT;
    endcase
  endfunction

  task automatic drive_inputs(longint clock);
    int slot;
    slot = int'(clock % RING);
    time_now = TIME_WIDTH'((time_start + 192 * clock) % TIME_MOD);
    rate_load = 1'b0;
    jump = 1'b0;
    rate = $urandom;
    jump_offset = TAP_WIDTH'($urandom);

    // Segment boundaries toggle the enable
    if (segment_left == 0) begin
      quiet_left   = ($urandom_range(3) == 0) ? 1 : $urandom_range(3, 12);
      quiet_clocks = quiet_left;
      segment_left = -1;
    end
    if (quiet_left > 0) begin
      enable = 1'b0;
      quiet_left--;
      if (quiet_left == 0) begin
        segment_left = segment_clocks + $urandom_range(2000);
        if (clock > DIRECTED_CLOCKS && quiet_clocks >= 3 && $urandom_range(1) == 1) begin
          cfg.code_len   = ($urandom_range(1) == 1) ? 7'd127 : 7'($urandom_range(31, 127));
          cfg.clock_rate = 32'(pick_rate($urandom_range(7)));
        end
      end
    end else begin
      enable = 1'b1;
      segment_left--;
    end

    // Settle runs
    if (settle_left > 0) begin
      settle_left--;
    end else if ($urandom_range(999) == 0) begin
      settle_left = $urandom_range(1, 40);
    end
    valid = settle_left == 0;

    // Three loads bring tau exactly to 2^31, and rho = 0 then holds it at -2^31.
    if (clock < DIRECTED_CLOCKS) begin
      if (clock >= 100 && clock <= 102) begin
        rate_load = 1'b1;
        rate = clock == 100 ? THRESHOLD_FIRST : clock == 101 ? THRESHOLD_SECOND : '0;
      end
    end else if (enable && segment_left > 20 && segment_left < segment_clocks - 20) begin
      // Rate loads and jumps away from the segment edges
      if ($urandom_range(4999) == 0) begin
        rate_load = 1'b1;
        next_rate = pick_rate($urandom_range(7));
        rate = 32'(next_rate);
      end else if ($urandom_range(2999) == 0) begin
        jump = 1'b1;
        case ($urandom_range(
            3
        ))
          0: jump_offset = '0;
          1: jump_offset = TAP_WIDTH'(8 * cfg.code_len - 1);
          default: jump_offset = TAP_WIDTH'($urandom_range(8 * cfg.code_len - 1));
        endcase
      end
    end

    enable_at[slot] = enable;
    valid_at[slot] = valid;
    time_at[slot] = time_now;
    rate_due[int'((clock+LOAD_CLOCKS)%RING)] = rate_load;
    rate_value_due[int'((clock+LOAD_CLOCKS)%RING)] = longint'($signed(rate));
    jump_due[int'((clock+LOAD_CLOCKS)%RING)] = jump;
    jump_offset_due[int'((clock+LOAD_CLOCKS)%RING)] = int'(jump_offset);

  endtask

  // Look up a recent frame most of the time
  task automatic issue_lookup();
    if ($urandom_range(3) != 0) begin
      lookup_frame = FRAME_WIDTH'(last_frame - int'($urandom_range(20)));
    end else begin
      lookup_frame = FRAME_WIDTH'($urandom);
    end
    lookup_expect_hit = history_valid[lookup_frame%16] &&
        history_frame[lookup_frame%16] == int'(lookup_frame);
    lookup_expect_time = history_time[lookup_frame%16];
    lookup_pending = 1'b1;
  endtask

  task automatic check_lookup();
    if (!lookup_pending) return;
    if (boundary_hit !== lookup_expect_hit) begin
      fail($sformatf("lookup hit %0b expected %0b", boundary_hit, lookup_expect_hit));
    end else if (lookup_expect_hit) begin
      hits++;
      if (longint'(boundary_time) != lookup_expect_time) begin
        fail($sformatf("boundary time %0d expected %0d", boundary_time, lookup_expect_time));
      end
    end else begin
      misses++;
    end
  endtask

  // Main loop
  initial begin
    int seed;
    int phase_clocks;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("[tb_front_label] seed %0d", seed);

    cfg = '0;
    cfg.code_len = 7'd127;
    cfg.clock_rate = '0;
    enable = 1'b0;
    valid = 1'b0;
    rate_load = 1'b0;
    rate = '0;
    jump = 1'b0;
    jump_offset = '0;
    lookup_frame = '0;
    time_start = TIME_MOD - 64'd192 * 64'd150_000;
    time_now = TIME_WIDTH'(time_start);
    foreach (enable_at[i]) begin
      enable_at[i] = 1'b0;
      valid_at[i] = 1'b0;
      time_at[i] = 0;
      rate_due[i] = 1'b0;
      rate_value_due[i] = 0;
      jump_due[i] = 1'b0;
      jump_offset_due[i] = 0;
    end
    foreach (history_valid[i]) begin
      history_valid[i] = 1'b0;
      history_frame[i] = 0;
      history_time[i]  = 0;
    end
    last_tap = 0;
    last_frame = 0;
    lookup_pending = 1'b0;
    segment_clocks = 30_000;
    segment_left = DIRECTED_CLOCKS;
    quiet_left = 20;
    quiet_clocks = 20;
    settle_left = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Run the phases with growing slip rates
    phase_clocks = 100_000;
    clock_count = 0;
    for (int phase = 0; phase < 3; phase++) begin
      segment_clocks = phase == 0 ? 40_000 : phase == 1 ? 5_000 : 1_500;
      $display("[tb_front_label] phase %0d, segments of about %0d clocks", phase, segment_clocks);
      repeat (phase_clocks) begin
        @(negedge clk);
        check_lookup();
        issue_lookup();
        check_output(clock_count);
        drive_inputs(clock_count);
        clock_count++;
      end
      $display(
          "[tb_front_label] %0d clocks: %0d skips (%0d of tap 0), %0d repeats (%0d of tap 0), %0d jumps, %0d restarts",
          clock_count, skips, skips_of_tap0, repeats, repeats_of_tap0, jumps, restarts);
      $display("[tb_front_label] %0d boundaries, %0d lookup hits, %0d misses", boundaries, hits,
               misses);
    end

    $display("[tb_front_label] %0d clocks with tau + 3 rho at 2^31, %0d at -2^31", skip_thresholds,
             repeat_thresholds);
    if (errors != 0) begin
      $display("TEST FAILED front_label: %0d mismatches", errors);
      $fatal(1);
    end
    if (skips == 0 || repeats == 0 || skips_of_tap0 == 0 || repeats_of_tap0 == 0 || jumps == 0 ||
        restarts < 3 || hits == 0 || misses == 0 || skip_thresholds == 0 ||
        repeat_thresholds == 0) begin
      $display("TEST FAILED front_label: a stimulus case was not reached");
      $fatal(1);
    end
    $display("TEST PASSED front_label");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("TEST FAILED front_label: watchdog after %0d clocks", WATCHDOG_CLOCKS);
    $fatal(1);
  end

endmodule
