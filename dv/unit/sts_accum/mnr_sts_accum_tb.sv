// Sequence estimate and check test

module mnr_sts_accum_tb;
  import mnr_pkg::*;
  import mnr_rx_sts_pkg::*;

  localparam string TestName = "sts_accum";
  localparam longint WatchdogCycles = 40_000_000;
  localparam int CheckQuietClocks = 700;
  localparam int PulseCountWidth = STS_PULSE_COUNT_WIDTH;

  `include "mnr_sts_accum_model.svh"

  // One frame's stimulus
  typedef struct {
    string name;
    int code_length;
    int pulses;
    int p_ref;
    int s_pre;
    int last_frame;
    int frames;
    int fp_tap;
    int fp_early_tap;
    int fp_delay;
    int path_delay[$];
    int path_amplitude[$];
    int noise;
    bit wrong_key;
    bit full_scale;
    int skip_rate;
    int repeat_rate;
    int invalid_rate;
    int forced_skip_pulse;
    int abort_clock;
    bit abort_on_request;
    int check_abort_clocks;
    int read_abort_tap;
    int reset_clock;
    int fp_shift;
    int power_fraction;
    int fp_window;
    int noise_log2;
    int expect_early;
  } scenario_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  int error_count = 0;
  string first_error = "";

  always #2 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Report helpers
  function automatic void note(string text);
    $display("[%s] %s", TestName, text);
  endfunction

  function automatic void error(string text);
    if (error_count == 0) first_error = text;
    error_count++;
    $display("[%s] ERROR: %s", TestName, text);
  endfunction

  // Design
  mnr_cfg_t cfg;
  logic [2*CODE_LEN_MAX-1:0] code;
  logic start = 1'b0;
  logic [FRAME_WIDTH-1:0] last_frame = '0;
  logic stop = 1'b0;
  logic acc_abort = 1'b0;
  mnr_label_bundle_t label;
  mnr_lanes_t [NUM_ANTENNAS-1:0] lanes;
  logic sts_ready;
  logic sts_valid = 1'b0;
  logic sts_bit = 1'b0;
  logic [PulseCountWidth-1:0] sts_pulse = '0;
  sts_slots_t slots;
  logic place_done;
  logic header_start;
  logic [FRAME_WIDTH-1:0] header_last_frame;
  logic signed [TAP_WIDTH+1:0] header_offset;
  logic place_busy;

  mnr_sts_ref_t [NUM_ANTENNAS-1:0] trk_ref;
  logic [NUM_ANTENNAS-1:0] acc_done;
  logic read_start;
  logic read_ready;
  logic [NUM_ANTENNAS-1:0] read_valid;
  logic [NUM_ANTENNAS-1:0][STS_TAP_WIDTH-1:0] read_tap;
  mnr_iq23_t [NUM_ANTENNAS-1:0] read_word;
  logic tb_read_start = 1'b0;
  logic tb_read_ready = 1'b0;

  logic fp_known = 1'b0;
  logic [TAP_WIDTH-1:0] fp_tap = '0;
  logic [TAP_WIDTH-1:0] fp_early_tap = '0;
  logic [STS_POWER_WIDTH-1:0] fp_power = '0;
  logic [SYMBOL_COUNT_WIDTH-1:0] frames = '0;
  logic check_read_start;
  logic check_read_ready;
  logic check_busy;
  logic check_done;
  logic check_late;
  logic check_early;
  logic check_weak;
  logic [TAP_WIDTH-1:0] check_tap;
  logic [STS_POWER_WIDTH-1:0] check_power;

  mnr_rx_sts_place u_place (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .ctl_place_start     (start),
      .ctl_place_last_frame(last_frame),
      .ctl_place_abort     (stop),
      .front_place_label_p0(label),
      .place_sts_ready     (sts_ready),
      .sts_place_valid     (sts_valid),
      .sts_place_bit       (sts_bit),
      .sts_place_pulse     (sts_pulse),
      .place_acc_slots_p3  (slots),
      .place_acc_done_p3   (place_done),
      .place_hdr_start     (header_start),
      .place_hdr_last_frame(header_last_frame),
      .place_hdr_offset    (header_offset),
      .place_ctl_busy      (place_busy)
  );

  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : g_antenna
    mnr_rx_sts u_sts (
        .clk               (clk),
        .rst_n             (rst_n),
        .ctl_acc_start     (start && (cfg.sts_pulses != '0)),
        .ctl_acc_abort     (acc_abort),
        .front_acc_lanes_p0(lanes[antenna]),
        .place_acc_slots_p3(slots),
        .place_acc_done_p3 (place_done),
        .acc_trk_ref_p5    (trk_ref[antenna]),
        .acc_chk_done_p6   (acc_done[antenna]),
        .ctl_acc_read_start(read_start),
        .acc_read_valid    (read_valid[antenna]),
        .acc_read_tap      (read_tap[antenna]),
        .acc_read_word     (read_word[antenna]),
        .rd_acc_ready      (read_ready)
    );
  end

  mnr_rx_sts_check u_check (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .regs_chk_code     (code),
      .ctl_chk_start     (start),
      .ctl_chk_abort     (stop),
      .ctl_chk_frames    (frames),
      .fp_chk_known      (fp_known),
      .fp_chk_tap        (fp_tap),
      .fp_chk_early_tap  (fp_early_tap),
      .fp_chk_power      (fp_power),
      .acc_chk_done      (acc_done[0]),
      .chk_acc_read_start(check_read_start),
      .acc_chk_read_valid(read_valid),
      .acc_chk_read_tap  (read_tap),
      .acc_chk_read_word (read_word),
      .chk_acc_read_ready(check_read_ready),
      .chk_ctl_busy      (check_busy),
      .chk_ctl_done      (check_done),
      .chk_ctl_late      (check_late),
      .chk_ctl_early     (check_early),
      .chk_ctl_weak      (check_weak),
      .chk_ctl_tap       (check_tap),
      .chk_ctl_power     (check_power)
  );

  // Share the read ports as the receive path does
  assign read_start = check_read_start || tb_read_start;
  assign read_ready = check_busy ? check_read_ready : tb_read_ready;

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED %s: watchdog at cycle %0d", TestName, cycle);
      $finish;
    end
  end

  // Collect the reference records and the header start
  longint seen_values[$];
  int seen_records = 0;
  int header_starts = 0;
  logic [FRAME_WIDTH-1:0] seen_header_frame;
  int seen_header_offset;

  always @(posedge clk) begin
    if (rst_n && trk_ref[0].valid) begin
      if (trk_ref[1].valid !== 1'b1) error("reference records of the antennas out of step");
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        for (int d = 0; d < STS_REF_TAPS; d++) begin
          seen_values.push_back(longint'(trk_ref[a].y[d].i));
          seen_values.push_back(longint'(trk_ref[a].y[d].q));
        end
      end
      seen_records++;
    end
    if (rst_n && header_start) begin
      header_starts++;
      seen_header_frame  = header_last_frame;
      seen_header_offset = int'(header_offset);
    end
  end

  // Keystream source, always ahead, with random gaps in valid
  int key_bits[];
  int key_taken = 0;
  bit just_reset = 0;

  always @(posedge clk) begin
    if (sts_valid && sts_ready) key_taken <= key_taken + 1;
  end

  always @(negedge clk) begin
    if (key_taken < key_bits.size() && ($urandom_range(0, 3) != 0)) begin
      sts_valid = 1'b1;
      sts_bit   = key_bits[key_taken][0];
      sts_pulse = PulseCountWidth'(key_taken);
    end else begin
      sts_valid = 1'b0;
    end
  end

  // Configure a frame
  function automatic void configure(scenario_t s);
    cfg = '0;
    cfg.code_len = CODE_LEN_WIDTH'(s.code_length);
    cfg.sts_pulses = SYMBOL_COUNT_WIDTH'(s.pulses);
    cfg.p_ref = TAP_WIDTH'(s.p_ref);
    cfg.sts_offset = TAP_WIDTH'(s.s_pre);
    cfg.fp_shift = 5'(s.fp_shift);
    cfg.fp_noise_log2 = 3'(s.noise_log2);
    cfg.fp_window = TAP_WIDTH'(s.fp_window);
    cfg.fp_noise_offset = 10'd256;
    cfg.fp_noise_factor = 8'd64;
    cfg.fp_peak_fraction = 8'd128;
    cfg.tamper_late_taps = 8'd4;
    cfg.tamper_early_taps = 8'd4;
    cfg.tamper_power_fraction = 8'(s.power_fraction);
    cfg.tamper_early_fraction = 8'd16;
  endfunction

  // Derive the preamble power that a path of the given amplitude would give
  function automatic longint preamble_power(int amplitude, int copies, int shift);
    longint h = (longint'(amplitude) * copies) >>> shift;
    return NUM_ANTENNAS * h * h;
  endfunction

  // Abort the estimate stream while it offers a word that is not taken
  task automatic abort_stalled_read(string name);
    int held_tap;
    tb_read_ready = 1'b0;
    while (!(&read_valid)) @(negedge clk);
    held_tap  = int'(read_tap[0]);
    acc_abort = 1'b1;
    @(negedge clk);
    acc_abort = 1'b0;
    repeat (8) begin
      if (read_valid != '0)
        error($sformatf("%s: stream still offers a word after the abort", name));
      @(negedge clk);
    end
    note($sformatf("%s: stream stopped by an abort while tap %0d was held", name, held_tap));
  endtask

  // Run one frame against the reference
  task automatic run_frame(scenario_t s);
    mnr_sts_accum_model model;
    int code_weight = 0;
    int tap;
    int frame_number;
    int previous_tap;
    int previous_frame;
    int invalid_left[NUM_ANTENNAS];
    int fp_clock;
    longint clock_index = 0;
    bit forced_done = 0;
    int expected_frame;
    int expected_origin;
    int errors_before = error_count;
    bit aborted = 0;

    note($sformatf(
         "%s: L %0d, P %0d, P_REF %0d, S_PRE %0d", s.name, s.code_length, s.pulses, s.p_ref, s.s_pre
         ));
    configure(s);

    // Random code with its weight
    for (int k = 0; k < CODE_LEN_MAX; k++) begin
      logic [1:0] element = 2'($urandom_range(0, 3));
      code[2*k+:2] = element;
      if (k < s.code_length && element[0]) code_weight++;
    end

    // Keystream and reference
    key_bits = new[s.pulses];
    foreach (key_bits[p]) key_bits[p] = $urandom_range(0, 1);
    model = new(s.code_length, s.pulses, s.p_ref, s.s_pre, s.last_frame, key_bits);
    seen_values.delete();
    seen_records = 0;
    header_starts = 0;

    // Start on the RMARKER frame, as the delimiter confirmation does
    frame_number = s.last_frame + 1;
    tap = $urandom_range(0, 8 * s.code_length / 2);
    previous_tap = tap - 1;
    previous_frame = frame_number;
    if (previous_tap < 0) begin
      previous_tap += 8 * s.code_length;
      previous_frame--;
    end
    foreach (invalid_left[a]) invalid_left[a] = 0;
    frames = SYMBOL_COUNT_WIDTH'(s.frames);
    fp_tap = TAP_WIDTH'(s.fp_tap);
    fp_early_tap = TAP_WIDTH'((s.fp_early_tap < 0) ? s.fp_tap : s.fp_early_tap);
    fp_power = STS_POWER_WIDTH'(
        preamble_power(s.path_amplitude[0], (s.frames - DELIM_SYMBOLS) * code_weight, s.fp_shift));
    fp_clock = s.fp_delay;

    if (!just_reset) @(negedge clk);
    just_reset = 0;
    key_taken = 0;
    last_frame = FRAME_WIDTH'(s.last_frame);
    start = 1'b1;

    // Drive labels and samples clock by clock
    while (1) begin
      mnr_label_bundle_t bundle;
      mnr_lanes_t [NUM_ANTENNAS-1:0] samples;
      bit skip_now;
      bit repeat_now;
      longint k_first;

      bundle = '0;
      samples = '0;
      skip_now = ($urandom_range(0, 999) < s.skip_rate);
      repeat_now = !skip_now && ($urandom_range(0, 999) < s.repeat_rate);

      // Force one skip inside the first pulse period
      k_first = model.position(frame_number, tap);
      if (!forced_done && s.forced_skip_pulse >= 0 && k_first >= 128 * s.forced_skip_pulse + 40) begin
        skip_now = 1;
        repeat_now = 0;
        forced_done = 1;
      end

      for (int l = 0; l < NUM_LANES; l++) begin
        mnr_iq8_t x[NUM_ANTENNAS];
        bit sample_valid[NUM_ANTENNAS];
        longint k;
        if (l == 0 && repeat_now) begin
          bundle.lane[l].repeat_tap = 1'b1;
          bundle.lane[l].frame = FRAME_WIDTH'(previous_frame);
          bundle.lane[l].tap = TAP_WIDTH'(previous_tap);
        end else begin
          if (l == 0 && skip_now) begin
            bundle.skip = 1'b1;
            bundle.skip_frame = FRAME_WIDTH'(frame_number);
            bundle.skip_tap = TAP_WIDTH'(tap);
            model.push_skip(frame_number, tap);
            tap++;
            if (tap == 8 * s.code_length) begin
              tap = 0;
              frame_number++;
            end
          end
          bundle.lane[l].frame = FRAME_WIDTH'(frame_number);
          bundle.lane[l].tap = TAP_WIDTH'(tap);
          previous_tap = tap;
          previous_frame = frame_number;
          tap++;
          if (tap == 8 * s.code_length) begin
            tap = 0;
            frame_number++;
          end
        end
        bundle.lane[l].valid = ($urandom_range(0, 999) >= s.invalid_rate / 4);

        // Form the sample from the paths, the polarity of its pulse and noise
        k = model.position(int'(bundle.lane[l].frame), int'(bundle.lane[l].tap));
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          int value_i = 0;
          int value_q = 0;
          if (k >= 0 && k < 128 * longint'(s.pulses)) begin
            int p = int'(k / 128);
            int u = int'(k % 128);
            int sign = (key_bits[p] != 0) ? -1 : 1;
            if (s.full_scale) begin
              value_i = 127 * sign;
              value_q = -127 * sign;
            end
            foreach (s.path_delay[n]) begin
              if (u == s.s_pre + s.path_delay[n]) begin
                int path_sign = s.wrong_key ? (($urandom_range(0, 1) != 0) ? 1 : -1) : sign;
                value_i += path_sign * s.path_amplitude[n];
                value_q += path_sign * (s.path_amplitude[n] / 2) * (a + 1);
              end
            end
          end
          if (s.noise > 0) begin
            value_i += $urandom_range(0, 2 * s.noise) - s.noise;
            value_q += $urandom_range(0, 2 * s.noise) - s.noise;
          end
          if (value_i > 127) value_i = 127;
          if (value_i < -127) value_i = -127;
          if (value_q > 127) value_q = 127;
          if (value_q < -127) value_q = -127;
          x[a].i = 8'(value_i);
          x[a].q = 8'(value_q);
          if (invalid_left[a] == 0 && $urandom_range(0, 9999) < s.invalid_rate) invalid_left[a] = 5;
          sample_valid[a] = (invalid_left[a] == 0);
          if (invalid_left[a] > 0) invalid_left[a]--;
          samples[a].sample[l] = x[a];
          samples[a].valid[l]  = sample_valid[a];
        end
        model.push_lane(bundle.lane[l], x, sample_valid);
      end

      label = bundle;
      lanes = samples;
      @(negedge clk);
      start = 1'b0;
      clock_index++;

      // Preamble result, early or late
      if (clock_index == longint'(fp_clock)) fp_known = 1'b1;

      // Abort in a clock that requests a keystream bit
      // The request must fall with the abort, because the receiver owns the
      // keystream only while its enable is high.
      if (s.abort_on_request && clock_index >= longint'(s.abort_clock) && sts_ready) begin
        stop = 1'b1;
        #1;
        if (sts_ready) error($sformatf("%s: keystream request held in the abort clock", s.name));
        note($sformatf("%s: aborted while requesting bit %0d", s.name, key_taken));
        @(negedge clk);
        stop = 1'b0;
        aborted = 1;
        break;
      end

      // Abort or reset in mid-frame
      if (!s.abort_on_request && clock_index == longint'(s.abort_clock)) begin
        stop = 1'b1;
        @(negedge clk);
        stop = 1'b0;
        aborted = 1;
        break;
      end
      if (clock_index == longint'(s.reset_clock)) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        just_reset = 1;
        aborted = 1;
        break;
      end

      if (model.complete && header_starts > 0 && clock_index > longint'(fp_clock) && !place_busy)
        break;
      if (clock_index > 2_000_000) begin
        error($sformatf("%s: the sequence never completed", s.name));
        break;
      end
    end

    // Silence the inputs after the frame
    label = '0;
    lanes = '0;
    if (aborted) begin
      fp_known = 1'b0;
      note($sformatf("%s: stopped after %0d clocks", s.name, clock_index));
      return;
    end

    // Wait for the check, or abort it some clocks after its first pass starts
    begin
      int wait_clocks = 0;
      int launched_clocks = -1;
      while (!check_done && wait_clocks < 2000) begin
        @(negedge clk);
        wait_clocks++;
        if (launched_clocks >= 0) launched_clocks++;
        else if (check_read_start) launched_clocks = 0;
        if (launched_clocks >= 0 && launched_clocks == s.check_abort_clocks) begin
          stop = 1'b1;
          acc_abort = 1'b1;
          @(negedge clk);
          stop = 1'b0;
          acc_abort = 1'b0;
          break;
        end
      end
      if (s.check_abort_clocks >= 0) begin
        repeat (CheckQuietClocks) begin
          @(negedge clk);
          if (check_done) error($sformatf("%s: check result after the abort", s.name));
        end
        if (launched_clocks != s.check_abort_clocks)
          error($sformatf("%s: the check was not aborted in its search", s.name));
        if (check_busy) error($sformatf("%s: check busy after the abort", s.name));
        fp_known = 1'b0;
        note($sformatf(
             "%s: check aborted %0d clocks after its launch, idle and quiet for %0d clocks",
             s.name,
             launched_clocks,
             CheckQuietClocks
             ));
        return;
      end
      if (!check_done) begin
        error($sformatf("%s: no check result", s.name));
        fp_known = 1'b0;
        return;
      end
      note($sformatf("%s: check done %0d clocks after the last window sample", s.name, wait_clocks
           ));
    end

    // Compare the check with the reference
    model.check(cfg, code_weight, s.frames, s.fp_tap, int'(fp_early_tap), longint'(fp_power));
    note($sformatf(
         "%s: peak u %0d, first path u %0d, t_s %0d, d %0d, q_p %0d, late %0b early %0b weak %0b",
         s.name,
         model.peak_tap,
         model.first_tap,
         model.frame_tap,
         model.distance,
         model.target_power,
         model.late,
         model.early,
         model.low_power
         ));
    if (check_tap != TAP_WIDTH'(model.frame_tap))
      error($sformatf("%s: t_s %0d, expected %0d", s.name, check_tap, model.frame_tap));
    if (check_power != STS_POWER_WIDTH'(model.target_power))
      error($sformatf("%s: q_p %0d, expected %0d", s.name, check_power, model.target_power));
    if (check_late != model.late || check_early != model.early || check_weak != model.low_power)
      error($sformatf(
            "%s: late %0b early %0b weak %0b, expected %0b %0b %0b",
            s.name,
            check_late,
            check_early,
            check_weak,
            model.late,
            model.early,
            model.low_power
            ));

    // Hold the early rule to the levels of the specification as well
    if (s.expect_early >= 0 && check_early != 1'(s.expect_early))
      error($sformatf(
            "%s: early %0b, the specification asks for %0d", s.name, check_early, s.expect_early));

    // Header origin
    model.header_origin(s.last_frame, expected_frame, expected_origin);
    if (header_starts != 1) error($sformatf("%s: %0d header starts", s.name, header_starts));
    else if (int'(16'(seen_header_frame + GUARD_SYMBOLS)) != expected_frame ||
             s.p_ref - 2 + seen_header_offset != expected_origin)
      error($sformatf(
            "%s: header after frame %0d origin %0d, expected %0d and %0d",
            s.name,
            int'(16'(seen_header_frame + GUARD_SYMBOLS)),
            s.p_ref - 2 + seen_header_offset,
            expected_frame,
            expected_origin
            ));

    // Reference records
    if (seen_values.size() != model.record_values.size()) begin
      error($sformatf(
            "%s: %0d reference records, expected %0d",
            s.name,
            seen_records,
            model.record_values.size() / (4 * STS_REF_TAPS)
            ));
    end else begin
      foreach (seen_values[n]) begin
        if (seen_values[n] != model.record_values[n]) begin
          error($sformatf(
                "%s: reference record value %0d is %0d, expected %0d",
                s.name,
                n,
                seen_values[n],
                model.record_values[n]
                ));
          break;
        end
      end
    end

    // Read both estimates with a stalling reader
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      int taken = 0;
      int mismatches = 0;
      @(negedge clk);
      tb_read_start = 1'b1;
      @(negedge clk);
      tb_read_start = 1'b0;
      while (taken < STS_TAPS) begin
        if (a == 0 && taken == s.read_abort_tap) begin
          abort_stalled_read(s.name);
          fp_known = 1'b0;
          return;
        end
        tb_read_ready = ($urandom_range(0, 2) != 0);
        @(posedge clk);
        if (tb_read_ready && (&read_valid)) begin
          mnr_iq23_t word = read_word[a];
          int u = int'(read_tap[a]);
          if (u != taken) error($sformatf("%s: stream tap %0d, expected %0d", s.name, u, taken));
          if (longint'(word.i) != model.estimate[a][u].i || longint'(word.q) != model.estimate[a][u].q)
          begin
            if (mismatches < 4)
              error($sformatf(
                    "%s: antenna %0d tap %0d holds %0d,%0d, expected %0d,%0d",
                    s.name,
                    a,
                    u,
                    word.i,
                    word.q,
                    model.estimate[a][u].i,
                    model.estimate[a][u].q
                    ));
            mismatches++;
          end
          taken++;
        end
        @(negedge clk);
      end
      tb_read_ready = 1'b0;
      if (mismatches > 0)
        error($sformatf("%s: %0d taps of antenna %0d differ", s.name, mismatches, a));
    end

    fp_known = 1'b0;
    note($sformatf(
         "%s: %0d blocks, %s", s.name, seen_records, (error_count == errors_before) ? "good" : "bad"
         ));
  endtask

  // Build a scenario with the reset values and one path on P_REF
  function automatic scenario_t plain(string name, int code_length, int pulses);
    scenario_t s;
    s.name = name;
    s.code_length = code_length;
    s.pulses = pulses;
    s.p_ref = 64;
    s.s_pre = 96;
    s.last_frame = $urandom_range(0, 65535);
    s.frames = 60;
    s.fp_tap = 64;
    s.fp_early_tap = -1;
    s.fp_delay = 200;
    s.path_delay = {0};
    s.path_amplitude = {40};
    s.noise = 20;
    s.wrong_key = 0;
    s.full_scale = 0;
    s.skip_rate = 0;
    s.repeat_rate = 0;
    s.invalid_rate = 0;
    s.forced_skip_pulse = -1;
    s.abort_clock = -1;
    s.abort_on_request = 0;
    s.check_abort_clocks = -1;
    s.read_abort_tap = -1;
    s.reset_clock = -1;
    s.fp_shift = 8;
    s.power_fraction = 64;
    s.fp_window = 64;
    s.noise_log2 = 5;
    s.expect_early = -1;
    return s;
  endfunction

  // Run clean noisy frames and count the flags
  // The noise bound puts the true path 15.7 dB above the noise mean of q at
  // P = 128 and 256 and 18.7 dB at P = 512, the levels of -15 dB per sample.
  task automatic run_noisy(int pulses, int noise, int count);
    scenario_t s;
    int early_count = 0;
    int tamper_count = 0;
    int allowed = count / 100;
    for (int n = 0; n < count; n++) begin
      s = plain($sformatf("noisy P %0d frame %0d", pulses, n), 31, pulses);
      s.path_amplitude = {8};
      s.noise = noise;
      s.expect_early = -1;
      run_frame(s);
      if (check_early) early_count++;
      if (check_early || check_late || check_weak) tamper_count++;
    end
    note($sformatf(
         "noisy P %0d: EARLY in %0d of %0d frames, TAMPER in %0d, at most %0d allowed",
         pulses,
         early_count,
         count,
         tamper_count,
         allowed
         ));
    if (tamper_count > allowed)
      error($sformatf(
            "noisy P %0d: %0d of %0d clean frames flagged, at most %0d allowed",
            pulses,
            tamper_count,
            count,
            allowed
            ));
  endtask

  // Run clean two-path frames with the preamble first path on the stronger path
  task automatic run_multipath();
    scenario_t s;
    int early_count = 0;
    int total = 0;
    int drops[4] = '{3, 6, 9, 12};
    int amplitudes[4] = '{28, 20, 14, 10};
    int leads[5] = '{5, 6, 20, 40, 63};
    foreach (drops[i]) begin
      foreach (leads[j]) begin
        s = plain($sformatf("first path %0d dB down %0d taps ahead", drops[i], leads[j]), 31, 256);
        s.path_delay = {0, -leads[j]};
        s.path_amplitude = {40, amplitudes[i]};
        s.fp_early_tap = s.fp_tap - leads[j];
        s.expect_early = 0;
        run_frame(s);
        if (check_early) early_count++;
        total++;
      end
    end
    note($sformatf("multipath: EARLY in %0d of %0d clean frames", early_count, total));
  endtask

  // Test sequence
  initial begin
    int seed = 1;
    int noisy_frames = 200;
    scenario_t s;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("noisy_frames=%d", noisy_frames));
    void'($urandom(seed));
    note($sformatf("seed %0d", seed));
    cfg   = '0;
    code  = '0;
    label = '0;
    lanes = '0;

    // Reset before the first edge so that random state never counts
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    s = plain("clean", 127, 128);
    run_frame(s);

    s = plain("slips", 31, 256);
    s.skip_rate = 30;
    s.repeat_rate = 30;
    s.forced_skip_pulse = 0;
    s.invalid_rate = 20;
    s.fp_delay = 30_000;
    run_frame(s);

    s = plain("early copy", 64, 384);
    s.path_delay = {0, -20};
    s.path_amplitude = {30, 50};
    s.fp_tap = 64;
    run_frame(s);

    s = plain("early copy 3.4 dB down", 127, 256);
    s.path_delay = {0, -20};
    s.path_amplitude = {40, 27};
    s.expect_early = 1;
    run_frame(s);

    s = plain("early copy 14 dB down", 127, 256);
    s.path_delay = {0, -20};
    s.path_amplitude = {40, 8};
    s.expect_early = 0;
    run_frame(s);

    s = plain("late", 127, 128);
    s.fp_tap = 54;
    run_frame(s);

    s = plain("wrong key", 127, 256);
    s.wrong_key = 1;
    run_frame(s);

    s = plain("window edges", 31, 128);
    s.p_ref = 0;
    s.s_pre = 0;
    s.fp_tap = 0;
    s.path_delay = {1};
    s.last_frame = 65533;
    s.fp_shift = 0;
    run_frame(s);

    s = plain("far window", 31, 256);
    s.p_ref = 1;
    s.s_pre = 16 * 31;
    s.fp_tap = 1;
    s.path_delay = {-430};
    s.skip_rate = 20;
    s.fp_shift = 3;
    run_frame(s);

    s = plain("late reference taps", 80, 128);
    s.s_pre = 127;
    s.p_ref = 200;
    s.fp_tap = 199;
    s.path_delay = {0};
    s.noise_log2 = 7;
    s.fp_window = 0;
    run_frame(s);

    s = plain("abort", 127, 512);
    s.abort_clock = 9_000;
    run_frame(s);

    s = plain("after abort", 127, 128);
    s.skip_rate = 10;
    s.forced_skip_pulse = 0;
    run_frame(s);

    s = plain("abort on a keystream request", 32, 256);
    s.abort_clock = 700;
    s.abort_on_request = 1;
    run_frame(s);

    s = plain("after the request abort", 31, 128);
    run_frame(s);

    s = plain("abort in the check", 35, 128);
    s.check_abort_clocks = 200;
    run_frame(s);

    s = plain("abort in a stalled read", 35, 128);
    s.read_abort_tap = 50;
    run_frame(s);

    s = plain("after the check and read aborts", 35, 128);
    run_frame(s);

    s = plain("reset", 31, 256);
    s.reset_clock = 3_000;
    run_frame(s);

    s = plain("first clock after reset", 64, 128);
    s.invalid_rate = 100;
    run_frame(s);

    s = plain("long, short code", 31, 4096);
    s.path_delay = {-3, -1, 0, 1, 3};
    s.path_amplitude = {-8, 38, 63, 38, -8};
    s.noise = 2;
    run_frame(s);

    s = plain("full scale", 127, 4096);
    s.full_scale = 1;
    s.noise = 0;
    s.path_delay = {};
    s.path_amplitude = {0};
    run_frame(s);

    run_multipath();
    run_noisy(128, 23, noisy_frames);
    run_noisy(256, 33, noisy_frames);
    run_noisy(512, 32, noisy_frames);

    if (error_count != 0) begin
      $display("TEST FAILED %s: %0d errors, first %s", TestName, error_count, first_error);
    end else begin
      $display("TEST PASSED %s", TestName);
    end
    $finish;
  end

endmodule
