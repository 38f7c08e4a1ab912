// Correlator random testbench

module mnr_corr_random_tb;
  import mnr_pkg::*;

  localparam int MAX_CLOCKS = 200_000;
  localparam int HISTORY = 40_000;
  localparam int EVENT_GAP = 50;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mnr_cfg_t cfg;
  logic [2*CODE_LEN_MAX-1:0] code;
  mnr_lanes_t lanes;
  mnr_label_bundle_t label;
  mnr_corr_bundle_t bundle_out;

  mnr_rx_corr dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .reg_corr_code      (code),
      .front_corr_lanes_p0(lanes),
      .front_corr_label_p0(label),
      .corr_eng_bundle_p5 (bundle_out)
  );

  always #5 clk = ~clk;

  // Stimulus history, one entry per clock
  mnr_lanes_t lanes_log[HISTORY];
  mnr_label_bundle_t label_log[HISTORY];
  int cycle = 0;
  int history_start = 0;
  int checked_lanes = 0;
  int checked_valid = 0;
  int lost_clocks = 0;
  int errors = 0;
  bit allow_lost = 1'b0;
  bit first_clock = 1'b1;
  int quiet_until = 0;
  logic [CODE_LEN_WIDTH-1:0] last_length = '0;
  int length;
  int code_value[CODE_LEN_MAX];

  // Labeller state
  bit enabled = 1'b0;
  bit fresh = 1'b1;
  int last_tap = 0;
  int last_frame = 0;
  int since_event = 0;
  int invalid_left = 0;
  bit burst = 1'b0;

  function automatic int group_delay(int code_length);
    return (8 * (code_length - 1) + 2) / 3;
  endfunction

  function automatic void next_label(inout int tap, inout int frame);
    tap = tap + 1;
    if (tap == 8 * length) begin
      tap   = 0;
      frame = (frame + 1) % 65536;
    end
  endfunction

  function automatic mnr_iq8_t random_sample();
    mnr_iq8_t sample;
    sample.i = 8'($urandom);
    sample.q = 8'($urandom);
    return sample;
  endfunction

  // Build one clock of labels and samples
  task automatic make_clock(output mnr_lanes_t lanes_next, output mnr_label_bundle_t label_next);
    int tap;
    int frame;
    int kind;
    lanes_next = '0;
    label_next = '0;
    for (int l = 0; l < NUM_LANES; l++) lanes_next.sample[l] = random_sample();
    since_event++;
    if (!enabled) begin
      for (int l = 0; l < NUM_LANES; l++) lanes_next.valid[l] = 1'b1;
      return;
    end
    kind = 0;
    if (fresh) begin
      kind = 5;
    end else if (burst || since_event > EVENT_GAP) begin
      kind = $urandom_range(0, burst ? 3 : 60);
      if (kind > 4) kind = 0;
    end
    tap   = last_tap;
    frame = last_frame;
    for (int l = 0; l < NUM_LANES; l++) begin
      label_next.lane[l].valid = 1'b1;
      if (l == 0 && kind == 5) begin
        tap   = 0;
        frame = 0;
      end else if (l == 0 && kind == 1) begin
        next_label(tap, frame);
        label_next.skip = 1'b1;
        label_next.skip_tap = TAP_WIDTH'(tap);
        label_next.skip_frame = FRAME_WIDTH'(frame);
        next_label(tap, frame);
      end else if (l == 0 && kind == 2) begin
        label_next.lane[l].repeat_tap = 1'b1;
      end else if (l == 0 && kind == 3) begin
        label_next.jump = 1'b1;
        tap = (tap + 1 + $urandom_range(0, 8 * length - 1)) % (8 * length);
      end else begin
        next_label(tap, frame);
      end
      label_next.lane[l].tap   = TAP_WIDTH'(tap);
      label_next.lane[l].frame = FRAME_WIDTH'(frame);
    end
    if (kind != 0) since_event = 0;
    fresh = 1'b0;
    last_tap = tap;
    last_frame = frame;

    // Mark settle samples invalid
    for (int l = 0; l < NUM_LANES; l++) begin
      if (invalid_left == 0 && $urandom_range(0, 2999) == 0) invalid_left = $urandom_range(1, 20);
      lanes_next.valid[l] = (invalid_left == 0);
      if (invalid_left > 0) invalid_left--;
    end
  endtask

  // Expected output of one input clock
  function automatic mnr_corr_bundle_t expected(int clock);
    mnr_corr_bundle_t result;
    result = '0;
    result.label = label_log[clock];
    if (!result.label.skip) begin
      result.label.skip_tap   = '0;
      result.label.skip_frame = '0;
    end
    for (int j = 0; j < NUM_LANES; j++) begin
      int sum_i;
      int sum_q;
      bit window_good;
      sum_i = 0;
      sum_q = 0;
      window_good = 1'b1;
      for (int m = 0; m <= 8 * (length - 1); m++) begin
        int n;
        mnr_lanes_t source_lanes;
        mnr_label_bundle_t source_label;
        n = 3 * clock + j + m;
        source_lanes = lanes_log[n/3];
        source_label = label_log[n/3];
        if (!source_lanes.valid[n%3] || !source_label.lane[n%3].valid) window_good = 1'b0;
        if (m % 8 == 0) begin
          sum_i += code_value[m/8] * int'(source_lanes.sample[n%3].i);
          sum_q += code_value[m/8] * int'(source_lanes.sample[n%3].q);
        end
      end
      result.y[j].i = CORR_WIDTH'(sum_i);
      result.y[j].q = CORR_WIDTH'(sum_q);
      result.label.lane[j].valid = window_good && label_log[clock].lane[j].valid;
      result.label.lane[j].repeat_tap = label_log[clock].lane[j].repeat_tap
          || !label_log[clock].lane[j].valid;
    end
    return result;
  endfunction

  // Recognize a cleared label bundle
  function automatic bit is_lost(mnr_corr_bundle_t bundle);
    mnr_label_bundle_t cleared;
    cleared = '0;
    for (int l = 0; l < NUM_LANES; l++) cleared.lane[l].repeat_tap = 1'b1;
    return bundle.label == cleared;
  endfunction

  // Compare the output with the model
  task automatic check_output();
    int source;
    mnr_corr_bundle_t want;
    source = cycle - group_delay(length) - 5;
    if (source < 0 || cycle <= quiet_until) return;
    if (source < history_start) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (!bundle_out.label.lane[l].repeat_tap || bundle_out.label.lane[l].valid) begin
          errors++;
          if (errors < 10)
            $display("[corr] clock %0d: lane %0d present before the flush ended", cycle, l);
        end
      end
      return;
    end
    want = expected(source);
    if (bundle_out.label != want.label) begin
      if (allow_lost && is_lost(bundle_out)) begin
        lost_clocks++;
      end else begin
        errors++;
        if (errors < 10) begin
          $display("[corr] clock %0d: label %h, expected %h", cycle, bundle_out.label, want.label);
        end
      end
      return;
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      checked_lanes++;
      if (want.label.lane[l].valid) begin
        checked_valid++;
        if (bundle_out.y[l] != want.y[l]) begin
          errors++;
          if (errors < 10) begin
            $display("[corr] clock %0d lane %0d: y %0d,%0d expected %0d,%0d", cycle, l,
                     bundle_out.y[l].i, bundle_out.y[l].q, want.y[l].i, want.y[l].q);
          end
        end
      end
    end
  endtask

  // Run one code length for a number of clocks
  task automatic run_length(int new_length, int clocks, int overload_clocks);
    logic [2*CODE_LEN_MAX-1:0] new_code;
    for (int k = 0; k < CODE_LEN_MAX; k++) new_code[2*k+:2] = 2'($urandom_range(0, 3));
    @(posedge clk);
    length = new_length;
    for (int k = 0; k < CODE_LEN_MAX; k++) begin
      code_value[k] = (new_code[2*k+:2] == 2'd1) ? 1 : (new_code[2*k+:2] == 2'd3) ? -1 : 0;
    end
    cfg.code_len <= CODE_LEN_WIDTH'(length);
    code <= new_code;
    enabled = 1'b0;
    fresh   = 1'b1;
    $display("[corr] code length %0d, %0d clocks, overload of %0d clocks", length, clocks,
             overload_clocks);
    for (int c = 0; c < clocks; c++) begin
      mnr_lanes_t lanes_next;
      mnr_label_bundle_t label_next;
      if (c == 10) enabled = 1'b1;
      // Turn the receiver off and on, each change being one label event
      if (c > 10 && enabled && since_event > EVENT_GAP && $urandom_range(0, 1999) == 0) begin
        enabled = 1'b0;
        fresh = 1'b1;
        since_event = 0;
      end else if (!enabled && c > 10 && since_event > EVENT_GAP && $urandom_range(
              0, 19
          ) == 0) begin
        enabled = 1'b1;
      end
      burst = (overload_clocks > 0) && (c >= clocks / 2) && (c < clocks / 2 + overload_clocks);
      if (c == clocks / 2 && overload_clocks > 0) begin
        $display("[corr] overloading the label events at clock %0d", cycle);
        allow_lost = 1'b1;
      end
      // Lost steps can still enter one delay after the burst, and need another to come out
      if (c == clocks / 2 + overload_clocks + 2 * group_delay(length) + 20) allow_lost = 1'b0;
      make_clock(lanes_next, label_next);
      lanes <= lanes_next;
      label <= label_next;
      @(posedge clk);
    end
  endtask

  // Log inputs and check outputs
  // A new length, and the first clock after reset, discard that clock's input
  always @(negedge clk) begin
    if (rst_n) begin
      if (first_clock || cfg.code_len != last_length) begin
        history_start = cycle + 1;
        quiet_until   = cycle;
      end
      first_clock = 1'b0;
      last_length = cfg.code_len;
      lanes_log[cycle] = lanes;
      label_log[cycle] = label;
      check_output();
    end
  end

  always @(posedge clk) begin
    if (rst_n) cycle <= cycle + 1;
  end

  // Watchdog
  initial begin
    repeat (MAX_CLOCKS) @(posedge clk);
    $display("TEST FAILED corr_random: watchdog after %0d clocks", MAX_CLOCKS);
    $fatal(1);
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("[corr] seed %0d", seed);
    cfg = '0;
    cfg.code_len = CODE_LEN_WIDTH'(CODE_LEN_MIN);
    code = '0;
    lanes = '0;
    label = '0;
    length = CODE_LEN_MIN;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    run_length(31, 6000, 400);
    run_length(127, 6000, 600);
    run_length(64, 4000, 0);
    run_length(100, 5000, 300);
    run_length(127, 3000, 0);
    repeat (400) @(posedge clk);

    $display("[corr] %0d lanes checked, %0d with a valid window, %0d clocks lost in overloads",
             checked_lanes, checked_valid, lost_clocks);
    if (errors != 0) begin
      $display("TEST FAILED corr_random: %0d mismatches", errors);
      $fatal(1);
    end else if (lost_clocks == 0 || checked_valid < 1000) begin
      $display("TEST FAILED corr_random: overload or valid windows not exercised");
      $fatal(1);
    end
    $display("TEST PASSED corr_random");
    $finish;
  end

endmodule
