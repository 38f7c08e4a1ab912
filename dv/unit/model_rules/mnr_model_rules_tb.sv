// Model rule test

module mnr_model_rules_tb;

  import mnr_pkg::*;
  import mnr_model_pkg::*;

  `include "model_rules_expected.svh"

  localparam int WATCHDOG_CLOCKS = 10000;
  localparam int ANGLE_BOUND = 16;
  localparam int RANDOM_ANGLES = 20000;

  logic clk = 0;
  int clocks = 0;
  int checks = 0;
  int failures = 0;
  string first_failure = "";

  always #1 clk = ~clk;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG_CLOCKS) begin
      $display("TEST FAILED model_rules: watchdog after %0d clocks", clocks);
      $fatal(1);
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (first_failure == "") first_failure = what;
      $display("[model_rules] FAIL %s", what);
    end
  endfunction

  function automatic int angle_error(int angle, int exact);
    int difference = (angle - exact) & 16'hFFFF;
    return (difference > 32767) ? 65536 - difference : difference;
  endfunction

  // CORDIC against the Python steps and the exact angle
  task automatic test_cordic();
    int worst = 0;
    int mismatches = 0;
    for (int n = 0; n < RULES_CORDIC_CASES; n++) begin
      int angle = mnr_model_math::cordic_angle(
          RULES_CORDIC[n][0], RULES_CORDIC[n][1], int'(RULES_CORDIC[n][2])
      );
      if (angle != int'(RULES_CORDIC[n][3])) begin
        if (mismatches == 0)
          check(0, $sformatf(
                "CORDIC of (%0d, %0d) width %0d is %0d, expected %0d",
                RULES_CORDIC[n][0],
                RULES_CORDIC[n][1],
                RULES_CORDIC[n][2],
                angle,
                RULES_CORDIC[n][3]
                ));
        mismatches++;
      end
    end
    check(mismatches == 0, $sformatf("%0d CORDIC known answers differ", mismatches));

    // Stay within 2^-12 turn of the exact angle
    for (int n = 0; n < RANDOM_ANGLES; n++) begin
      int width = (n % 2 == 0) ? MODEL_ACQ_CORDIC_WIDTH : MODEL_ANGLE_CORDIC_WIDTH;
      int size = 1 + int'($urandom_range(width - 2));
      longint i = $signed(64'({$urandom, $urandom})) >>> (64 - size);
      longint q = $signed(64'({$urandom, $urandom})) >>> (64 - size);
      int error;
      if (i == 0 && q == 0) continue;
      error = angle_error(mnr_model_math::cordic_angle(i, q, width), mnr_model_math::angle16(i, q));
      if (error > worst) worst = error;
    end
    check(worst <= ANGLE_BOUND, $sformatf("CORDIC error %0d units", worst));
    $display(
        "[model_rules] CORDIC: %0d known answers, worst error %0d of %0d units over %0d inputs",
        RULES_CORDIC_CASES, worst, ANGLE_BOUND, RANDOM_ANGLES);
  endtask

  // Carrier and clock rate after a detection
  task automatic test_rates();
    mnr_model_detector detector = new();
    mnr_model_frame frame = new();
    int mismatches = 0;
    check(frame.cfg.clock_ratio == 8179, "CLOCK_RATIO reset value");
    check(int'($floor(65536.0 * 998.4e6 / 8.0e9 + 0.5)) == 8179,
          "CLOCK_RATIO reset is the sample rate over 8 GHz");
    for (int n = 0; n < RULES_RATE_CASES; n++) begin
      logic signed [31:0] carrier_rate;
      logic signed [31:0] clock_rate;
      check(mnr_model_detector::reciprocal(int'(RULES_RATE[n][0])) == RULES_RATE[n][4], $sformatf(
            "RECIP[%0d]", RULES_RATE[n][0]));
      mnr_model_detector::rates(int'(RULES_RATE[n][0]), 32'(RULES_RATE[n][1]),
                                int'(RULES_RATE[n][2]), 16'(RULES_RATE[n][3]), carrier_rate,
                                clock_rate);
      if (longint'(carrier_rate) != RULES_RATE[n][5] || longint'(clock_rate) != RULES_RATE[n][6])
        mismatches++;
    end
    check(mismatches == 0, $sformatf("%0d rate cases differ", mismatches));

    // The detector's own path from D to the rates
    frame.cfg.code_len = 7'd127;
    frame.cfg.clock_ratio = 16'd8179;
    detector.open();
    begin
      mnr_model_complex_t d;
      d.i = 1000;
      d.q = 0;
      detector.add(3, d);
      d.i = 300000;
      d.q = 200000;
      detector.add(4, d);
      d.i = -300000;
      d.q = 0;
      detector.add(5, d);
    end
    detector.decide(frame.cfg, 32'sd1000);
    check(
        detector.peak == 400000 && detector.peak_tap == 4 && detector.total == 1000 + 400000 + 300000,
        "detector peak, first tap on a tie, sum");
    check(detector.angle == mnr_model_math::cordic_angle(300000, 200000, MODEL_ACQ_CORDIC_WIDTH),
          "detector angle from the CORDIC");
    check(longint'(detector.carrier_rate) == 1000 + ((longint'(detector.angle) * 16513) >>> 8),
          "detector carrier rate");
    check(detector.jump_offset == 64 - 4, "jump offset P_REF - t_max");
    frame.cfg.p_ref = 10'd2;
    detector.decide(frame.cfg, 32'sd1000);
    check(detector.jump_offset == 1016 - 2, "jump offset modulo 8L");
    $display("[model_rules] rates checked over %0d cases", RULES_RATE_CASES);
  endtask

  // CFAR boundary with 128 L M against ACQ_ALPHA Z
  task automatic test_cfar();
    mnr_model_detector detector = new();
    mnr_model_frame frame = new();
    mnr_model_complex_t d;
    frame.cfg.code_len = 7'd31;
    frame.cfg.cfar_enable = 1;
    frame.cfg.acq_threshold = 25'd100;
    detector.open();
    d.i = 100;
    d.q = 0;
    detector.add(0, d);
    d.i = 31;
    detector.add(1, d);

    // 128 x 31 x 100 = 396800 against alpha x 131
    frame.cfg.acq_alpha = 16'd3029;
    detector.decide(frame.cfg, 0);
    check(detector.detect, "CFAR at 396800 >= 396799");
    frame.cfg.acq_alpha = 16'd3030;
    detector.decide(frame.cfg, 0);
    check(!detector.detect, "CFAR at 396800 < 396930");
    frame.cfg.cfar_enable   = 0;
    frame.cfg.acq_threshold = 25'd101;
    detector.decide(frame.cfg, 0);
    check(!detector.detect, "threshold one above the peak");
    $display("[model_rules] CFAR boundary checked");
  endtask

  // Stream one acquisition decision: a peak, then magnitude on and off the grid through P_REF
  function automatic void refusal_decision(mnr_model_rx rx, int peak_tap, longint on_grid,
                                           longint off_grid, bit dead = 0);
    mnr_model_complex_t d;
    int reference = int'(rx.cfg.p_ref);
    rx.phase = RX_ACQUIRE;
    rx.streamed = 1;
    rx.stream_open = 1;
    rx.current_dead = dead;
    rx.detector.open();
    d.q = 0;
    d.i = 10000;
    rx.detector.add(peak_tap, d);
    d.i = on_grid / 2;
    rx.detector.add(reference + 8, d);
    rx.detector.add(reference + 16, d);
    d.i = off_grid;
    rx.detector.add(reference + 4, d);
    rx.end_acquisition_frame(20);
  endfunction

  // Refused taps, and the end of the refusal at 2 Z_R < Z
  task automatic test_refusal();
    mnr_model_detector detector = new();
    mnr_model_frame frame = new();
    mnr_model_rx rx;
    mnr_model_complex_t d;
    int tap_list[6] = '{1015, 0, 1, 2, 6, 16};

    // Sum the taps t with (t - P_REF) mod 8 of 0, 1 or 7, across the wrap of 8L
    frame.cfg.p_ref = 10'd8;
    detector.open();
    d.q = 0;
    for (int n = 0; n < 6; n++) begin
      d.i = 1 << n;
      detector.add(tap_list[n], d);
    end
    detector.decide(frame.cfg, 0);
    check(detector.total == 63 && detector.refused_total == 1 + 2 + 4 + 32, $sformatf(
          "Z_R of taps 1015, 0, 1 and 16 at P_REF = 8 is %0d", detector.refused_total));
    frame.cfg.p_ref = 10'd7;
    detector.decide(frame.cfg, 0);
    check(detector.refused_total == 1 + 2 + 16 + 32, $sformatf(
          "Z_R of taps 1015, 0, 6 and 16 at P_REF = 7 is %0d", detector.refused_total));

    // A peak on the grid stays refused while the grid holds half of Z
    frame.cfg.p_ref = 10'd64;
    frame.cfg.cfar_enable = 0;
    rx = new(frame);
    rx.refusing = 1;
    refusal_decision(rx, 64, 0, 9999);
    check(rx.refusing && !rx.armed, "peak on the grid with 2 Z_R > Z refused");
    refusal_decision(rx, 65, 0, 10000);
    check(rx.refusing && !rx.armed, "peak on the grid with 2 Z_R = Z refused");

    // A peak off the grid arms and leaves the refusal standing
    refusal_decision(rx, 66, 15000, 0);
    check(rx.refusing && rx.armed && rx.result.refusal_ends == 0,
          "peak two taps off the grid arms while the refusal stands");

    // The first decision with 2 Z_R < Z ends the refusal and is itself free
    rx.armed = 0;
    refusal_decision(rx, 63, 0, 10001);
    check(!rx.refusing && rx.armed && rx.result.refusal_ends == 1,
          "decision with 2 Z_R < Z ends the refusal and arms on the grid");

    // A load sets the refusal again
    refusal_decision(rx, 64, 0, 0);
    check(rx.refusing && rx.phase == RX_SETTLE && rx.result.detections == 1,
          "confirming decision loads and refuses the grid again");

    // A loss of lock before the confirmation ends it, and one after leaves it
    rx.lose_lock(1000);
    check(!rx.refusing, "loss of lock before the confirmation ends the refusal");
    rx.refusing = 1;
    rx.result.confirmed = 1;
    rx.lose_lock(2000);
    check(rx.refusing, "loss of lock after the confirmation keeps the refusal");

    // A dead frame's decision ends the refusal as well
    rx.result.confirmed = 0;
    refusal_decision(rx, 64, 0, 10001, 1);
    check(!rx.refusing && !rx.armed && rx.result.refusal_ends == 2,
          "decision on a dead frame with 2 Z_R < Z ends the refusal");

    // A load sets the refusal also when its own grid is empty
    refusal_decision(rx, 64, 0, 10001);
    check(!rx.refusing && rx.armed, "empty grid arms on the grid");
    refusal_decision(rx, 64, 0, 10001);
    check(rx.refusing && rx.phase == RX_SETTLE && rx.result.detections == 2,
          "confirming decision on an empty grid loads and refuses the grid again");

    // A decision with Z = 0 leaves the refusal standing, so its zero peak on the grid is refused
    rx.cfg.acq_threshold = '0;
    rx.phase = RX_ACQUIRE;
    rx.streamed = 1;
    rx.stream_open = 1;
    rx.current_dead = 0;
    rx.detector.open();
    d = '0;
    rx.detector.add(64, d);
    rx.detector.add(68, d);
    rx.end_acquisition_frame(21);
    check(rx.refusing && !rx.armed && rx.result.refusal_ends == 2,
          "decision with Z = 0 keeps the refusal and refuses its peak on the grid");
    $display("[model_rules] refusal checked");
  endtask

  // Parabola fraction against the Python table
  task automatic test_fraction();
    int mismatches = 0;
    for (int n = 0; n < RULES_FRACTION_CASES; n++) begin
      int fraction = mnr_model_first_path::fraction_of(
          RULES_FRACTION[n][0], RULES_FRACTION[n][1], RULES_FRACTION[n][2]
      );
      if (fraction != int'(RULES_FRACTION[n][3])) begin
        if (mismatches == 0)
          check(0, $sformatf(
                "fraction of %0d %0d %0d is %0d, expected %0d",
                RULES_FRACTION[n][0],
                RULES_FRACTION[n][1],
                RULES_FRACTION[n][2],
                fraction,
                RULES_FRACTION[n][3]
                ));
        mismatches++;
      end
    end
    check(mismatches == 0, $sformatf("%0d fraction cases differ", mismatches));
    check(mnr_model_first_path::fraction_of(0, 100, 100) == 31, "positive fraction capped at 31");
    check(mnr_model_first_path::fraction_of(100, 100, 0) == -32, "negative fraction capped at -32");
    check(mnr_model_first_path::fraction_of(100, 200, 150) == 10, "fraction 64 x 50 / 300");
    $display("[model_rules] fraction checked over %0d cases", RULES_FRACTION_CASES);
  endtask

  // Delimiter candidate, confirmation, replacement and rejection
  task automatic test_delimiter();
    mnr_model_frame frame = new();
    mnr_model_delimiter delimiter;
    mnr_model_complex_t h[NUM_ANTENNAS][3];
    mnr_model_complex_t other[NUM_ANTENNAS][3];
    mnr_iq15_t y[NUM_ANTENNAS][3];
    mnr_model_delim_e state;
    int outcome;

    check(frame.cfg.delim_beta == 160, "DELIM_BETA reset value");
    foreach (h[a, n]) begin
      h[a][n].i = 1 << 20;
      h[a][n].q = -(1 << 19);
      other[a][n].i = 0;
      other[a][n].q = 0;
      y[a][n] = '0;
    end

    // Seven pattern decisions after a restart are no candidate, the eighth is
    frame.cfg.delim_beta = 8'd255;
    delimiter = new(frame.cfg);
    delimiter.restart(100);
    for (int i = 0; i < DELIM_SYMBOLS - 1; i++) begin
      state = delimiter.step(100 + i, 10 * MODEL_DELIM[i+1], h, 1);
      check(state == DELIM_NONE, $sformatf("no candidate at decision %0d", i + 1));
    end
    delimiter.restart(107);
    for (int i = 0; i < DELIM_SYMBOLS; i++)
      state = delimiter.step(107 + i, 10 * MODEL_DELIM[i], h, 1);
    check(state == DELIM_CANDIDATE && delimiter.metric == 80 && delimiter.reference == 80,
          "candidate at the eighth decision after a restart");

    // The candidate's weights stay in use
    foreach (y[a, n]) y[a][n].i = 15'sd2;
    check(delimiter.decision(y, other) == 6 * 2 * (longint'(1) << 20),
          "candidate weights while pending");

    // Confirm below the candidate metric
    state = delimiter.step(115, 0, other, 1);
    check(state == DELIM_CONFIRM && delimiter.last_frame == 114,
          "confirmation names the candidate");

    // Replace when the next frame is a candidate with at least the same metric
    frame.cfg.delim_beta = 8'd64;
    delimiter = new(frame.cfg);
    delimiter.restart(0);
    for (int i = 0; i < DELIM_SYMBOLS - 1; i++) void'(delimiter.step(i, 0, h, 1));
    state = delimiter.step(7, -10, h, 1);
    check(state == DELIM_CANDIDATE && delimiter.metric == 10, "single decision candidate");
    state = delimiter.step(8, -30, h, 1);
    check(
        state == DELIM_REPLACE && delimiter.candidate_frame == 8 && delimiter.pending &&
          delimiter.metric == 20 && delimiter.reference == 40,
        "replacement by a stronger window");
    state = delimiter.step(9, -60, h, 1);
    check(state == DELIM_REJECT && !delimiter.pending, "rejection without a new candidate");

    // Threshold 256 M >= beta Q, exactly on it and one step below
    frame.cfg.delim_beta = 8'd128;
    for (int x = 7; x <= 8; x++) begin
      delimiter = new(frame.cfg);
      delimiter.restart(0);
      for (int i = 0; i < DELIM_SYMBOLS; i++)
      state = delimiter.step(i, (i == 0) ? x : 3 * MODEL_DELIM[i], h, 1);
      check((state == DELIM_CANDIDATE) == (x == 7), $sformatf(
            "M %0d Q %0d with DELIM_BETA 128", delimiter.metric, delimiter.reference));
    end

    // No candidate for M <= 0, for a window beyond the limit, or with beta over Q
    delimiter = new(frame.cfg);
    delimiter.restart(0);
    for (int i = 0; i < DELIM_SYMBOLS; i++) state = delimiter.step(i, -5 * MODEL_DELIM[i], h, 1);
    check(state == DELIM_NONE && delimiter.metric == -40, "inverted pattern");
    delimiter = new(frame.cfg);
    delimiter.restart(0);
    for (int i = 0; i < DELIM_SYMBOLS; i++) state = delimiter.step(i, 5 * MODEL_DELIM[i], h, 0);
    check(state == DELIM_NONE, "candidate past the limit not accepted");
    delimiter = new(frame.cfg);
    delimiter.restart(0);
    for (int i = 0; i < DELIM_SYMBOLS; i++) state = delimiter.step(i, 0, h, 1);
    check(state == DELIM_NONE, "silence");

    // Weights are the whole H, whatever DELIM_SHIFT holds
    frame.cfg.delim_shift = 5'd12;
    delimiter = new(frame.cfg);
    check(delimiter.weight(40000) == 40000 && delimiter.weight(-(longint'(1) << 26)
          ) == -(longint'(1) << 26), "whole H as the weight");
    outcome = int'(delimiter.weight(-32768));
    check(outcome == -32768, "sat16 keeps -32768");
    $display("[model_rules] delimiter rule checked");
  endtask

  // First path search with planted estimates
  task automatic test_first_path();
    mnr_model_frame frame = new();
    mnr_model_engine engines[NUM_ANTENNAS];
    mnr_model_first_path search = new();
    mnr_model_complex_t value;
    int taps = 248;
    frame.cfg.code_len = 7'd31;
    frame.cfg.fp_shift = 0;
    frame.cfg.fp_noise_log2 = 3'd2;
    frame.cfg.fp_noise_offset = 10'd1000;
    frame.cfg.fp_window = 10'd12;
    frame.cfg.fp_noise_factor = 8'd32;
    frame.cfg.fp_peak_fraction = 8'd64;
    frame.cfg.rake_shift = 5'd4;
    frame.cfg.p_ref = 10'd1;
    frame.cfg.rx_ant_delay = 16'd10;
    check(new_frame_fraction() == 128, "FP_PEAK_FRACTION reset value");
    foreach (engines[a]) engines[a] = new(31);

    // Peak at tap 2, a path at tap 246, noise taps after the offset wrap
    foreach (engines[a]) begin
      for (int t = 0; t < taps; t++) begin
        value.i = 3;
        value.q = 0;
        engines[a].put_estimate(t, value);
      end
      value.i = 1000;
      engines[a].put_estimate(2, value);
      value.i = 600;
      engines[a].put_estimate(246, value);
      value.i = 500;
      engines[a].put_estimate(247, value);
      value.i = -90000;
      value.q = 90000;
      engines[a].put_estimate(1, value);
    end
    value.i = 1000;
    value.q = 0;
    foreach (engines[a]) engines[a].put_estimate(1, value);
    value.i = 999;
    value.q = 0;
    foreach (engines[a]) engines[a].put_estimate(0, value);
    search.run(engines, frame.cfg, 40'hFF_FFFF_FFF0);

    // Tap 1 ties with tap 2, so the earlier one is the peak
    check(search.peak == 2 * 1000 * 1000 && search.peak_tap == 1, "peak, earliest on a tie");
    check(search.noise == 2 * 9, $sformatf("noise floor %0d over the wrapped span", search.noise));
    check(search.leading_tap == 246, $sformatf(
          "leading edge %0d in the wrapped window", search.leading_tap));
    check(
        (search.tap >= 242 || search.tap <= 2) && search.fraction >= -32 &&
          search.fraction <= 31 && search.offset >= -4 && search.offset <= 4,
        $sformatf("fit at tap %0d fraction %0d", search.tap, search.fraction));
    check(
        search.timestamp == 40'(longint'(40'hFF_FFFF_FFF0) +
                                  64 * ((search.tap >= 1 + taps / 2) ? search.tap - taps : search.tap) +
                                  search.fraction - 10),
        "timestamp across the wrap, the path before tap 0 counted from P_REF");
    check(
        search.weight_shift == 7 && search.weight[0][0].i == 3 && search.weight[1][1].i == 7 &&
          search.weight[0][3].i == 7,
        "RAKE weights from tap P_REF - 2 modulo 8L, M 1000 and RAKE_SHIFT 4");
    check(search.weight[0][7].i == 0, "RAKE weight of a small tap");

    // Scale the weights from the largest component, truncating toward zero
    frame.cfg.rake_shift = 5'd0;
    clear_estimates(engines);
    value.i = 300;
    value.q = -300;
    engines[0].put_estimate(1, value);
    value.i = 3;
    value.q = -3;
    engines[1].put_estimate(6, value);
    value.i = 299;
    value.q = -299;
    engines[1].put_estimate(247, value);
    value.i = 1000;
    value.q = 1000;
    engines[0].put_estimate(7, value);
    search.capture_weights(engines, frame.cfg);
    check(
        search.weight_shift == 2 && search.weight[0][2].i == 75 && search.weight[0][2].q == -75 &&
          search.weight[1][7].i == 0 && search.weight[1][7].q == 0,
        "M 300 gives K 2, and 300, -300, 3, -3 give 75, -75, 0, 0");
    check(search.weight[1][0].i == 74 && search.weight[1][0].q == -74,
          "299 and -299 truncate to 74 and -74");

    // Check the largest estimate, -2^26, on antenna B
    value.i = -(longint'(1) << 26);
    value.q = 63;
    engines[1].put_estimate(3, value);
    search.capture_weights(engines, frame.cfg);
    check(
        search.weight_shift == 20 && search.weight[1][4].i == -64 && search.weight[1][4].q == 0 &&
          search.weight[0][2].i == 0,
        "H of -2^26 gives K 20 and a weight of -64");

    // Check small estimates, the step at M = 128 and a RAKE_SHIFT that clears the weights
    clear_estimates(engines);
    value.i = 63;
    value.q = -1;
    foreach (engines[a]) engines[a].put_estimate(3, value);
    search.capture_weights(engines, frame.cfg);
    check(search.weight_shift == 0 && search.weight[0][4].i == 63 && search.weight[1][4].q == -1,
          "M below 64 gives weights equal to H");
    frame.cfg.rake_shift = 5'd7;
    search.capture_weights(engines, frame.cfg);
    check(search.weight_shift == 7 && search.weight[0][4].i == 0 && search.weight[1][4].q == 0,
          "RAKE_SHIFT 7 clears every weight");
    frame.cfg.rake_shift = 5'd0;
    value.i = -128;
    value.q = 127;
    engines[0].put_estimate(2, value);
    search.capture_weights(engines, frame.cfg);
    check(
        search.weight_shift == 1 && search.weight[0][3].i == -64 && search.weight[0][3].q == 63 &&
          search.weight[0][4].i == 31,
        "M 128 gives K 1");

    // Round the sub-grid vertex half away from zero
    check(mnr_model_first_path::vertex(0, 10, 10) == 4 && mnr_model_first_path::vertex(10, 10, 0
          ) == -4, "vertex at the edge of its range");
    check(mnr_model_first_path::vertex(6, 10, 8) == 1 && mnr_model_first_path::vertex(5, 10, 8
          ) == 2, "vertex rounded to the nearest");
    check(mnr_model_first_path::vertex(0, 13, 10) == 3 && mnr_model_first_path::vertex(10, 13, 0
          ) == -3, "vertex halves away from zero");
    check(mnr_model_first_path::vertex(4, 4, 4) == 0, "vertex of a flat top");
    check(search.template[1][3] == 126 && search.template[7][7] == -14, "template table");

    // Power limit and window of zero
    foreach (engines[a]) begin
      value.i = 1 << 25;
      value.q = 1 << 25;
      engines[a].put_estimate(100, value);
    end
    frame.cfg.fp_window = 10'd0;
    search.run(engines, frame.cfg, 0);
    check(search.peak == MODEL_POWER_LIMIT && search.peak_power == 32'hFFFF_FFFF,
          "power limited to 2^32 - 1");
    check(search.leading_tap == 100, "window of zero gives the peak tap as the edge");
    $display("[model_rules] first path checked");
  endtask

  function automatic void clear_estimates(mnr_model_engine engines[NUM_ANTENNAS]);
    mnr_model_complex_t zero = '0;
    foreach (engines[a]) for (int t = 0; t < engines[a].taps; t++) engines[a].put_estimate(t, zero);
  endfunction

  function automatic int new_frame_fraction();
    mnr_model_frame frame = new();
    return int'(frame.cfg.fp_peak_fraction);
  endfunction

  // Header positions, despreading and CRC
  task automatic test_header();
    mnr_model_frame frame = new();
    mnr_model_header header = new();
    mnr_model_label_t label;
    mnr_iq8_t x[NUM_ANTENNAS];
    mnr_model_complex_t weight[NUM_ANTENNAS][MODEL_RAKE_TAPS];
    logic [15:0] fields = 16'h2A5C;
    logic [15:0] crc = mnr_model_crc::header(fields);
    bit sent[HEADER_BITS];
    int taps = 248;

    frame.cfg.code_len = 7'd31;
    frame.cfg.p_ref = 10'd0;
    header.start(frame.cfg, 20);
    check(header.header_frame == 25, "header frame after four guard symbols");

    // u = 0 sits in the frame before the header with P_REF = 0
    label = '0;
    label.valid = 1;
    label.frame = 24;
    label.tap = taps - 2;
    x[0] = '{i: 8'sd10, q: 8'sd0};
    x[1] = '{i: 8'sd0, q: -8'sd4};
    header.push(label, x, 1);
    check(header.sum_i[0][0][0] == 10 && header.sum_q[0][1][0] == -4,
          "position 0 in the frame before");

    // Bit 3, pulse 5, weight 7
    label.frame = 25 + (3 * 1024 + 8 * 5 + 7 - 2) / taps;
    label.tap   = (3 * 1024 + 8 * 5 + 7 - 2) % taps;
    header.push(label, x, 1);
    check(header.sum_i[3][0][7] == 10 * MODEL_SPREAD[5], "despread with s[5]");

    // Repeats and invalid samples add nothing
    label.repeat_tap = 1;
    header.push(label, x, 1);
    label.repeat_tap = 0;
    header.push(label, x, 0);
    check(header.sum_i[3][0][7] == 10 * MODEL_SPREAD[5], "repeat and invalid lanes ignored");

    // Decide a synthetic header through its tap sums
    for (int b = 0; b < HEADER_FIELD_BITS; b++) sent[b] = fields[b];
    for (int b = 0; b < 16; b++) sent[HEADER_FIELD_BITS+b] = crc[15-b];
    header.start(frame.cfg, 20);
    foreach (weight[a, w]) begin
      weight[a][w].i = (w == 2) ? 50 : 0;
      weight[a][w].q = (w == 2) ? -20 : 0;
    end
    for (int b = 0; b < HEADER_BITS; b++) begin
      header.sum_i[b][0][2] = sent[b] ? -300 : 300;
      header.sum_q[b][0][2] = sent[b] ? 100 : -100;
    end
    header.decide(weight);
    check(header.fields == fields && header.crc_ok, "fields and CRC of a clean header");
    check(header.soft_value[0] == (sent[0] ? -1 : 1) * (50 * 300 + 20 * 100), "soft value");
    header.sum_i[20][0][2] = -header.sum_i[20][0][2];
    header.sum_q[20][0][2] = -header.sum_q[20][0][2];
    header.decide(weight);
    check(!header.crc_ok, "CRC error on an inverted CRC bit");
    $display("[model_rules] header checked");
  endtask

  // Register map rules of the interface and host guides
  task automatic test_registers();
    mnr_model_regs regs = new();
    logic [31:0] data;
    check(regs.read(REG_DELIM_CONFIG, data) == RESP_OKAY && data == 32'h0000_A00C,
          "DELIM_CONFIG reset");
    check(regs.read(REG_FP_THRESHOLD, data) == RESP_OKAY && data == 32'h0000_8040,
          "FP_THRESHOLD reset");
    check(regs.read(REG_RAKE_SHIFT, data) == RESP_OKAY && data == 32'h0000_0900,
          "RAKE_SHIFT reset");
    void'(regs.write(REG_CODE_LEN, 32'd31));
    check(regs.read(REG_CODE_LEN | 12'h2, data) == RESP_OKAY && data == 31,
          "address bits 1:0 ignored on a read");
    void'(regs.write(REG_P_REF | 12'h3, 32'd77));
    check(regs.read(REG_P_REF, data) == RESP_OKAY && data == 77,
          "address bits 1:0 ignored on a write");
    void'(regs.write(REG_CODE0 + 28, 32'hFFFF_FFFF));
    void'(regs.read(REG_CODE0 + 28, data));
    check(data == 32'h3FFF_FFFF, "code element 127 reads zero");
    check(regs.mapped(12'h054) == 0 && regs.read(12'h056, data) == RESP_SLVERR,
          "unmapped address with low bits");

    // The interrupt pin follows one clock later
    void'(regs.write(REG_IRQ_ENABLE, 32'h3B));
    void'(regs.clock_edge(0, 0, 0, 0, '0, 6'b000010, 0));
    check(regs.irq() && !regs.irq_pin, "interrupt pin low in the clock of the set");
    void'(regs.clock_edge(0, 0, 0, 0, '0, '0, 0));
    check(regs.irq_pin, "interrupt pin high one clock later");

    // Read before write at the same edge
    void'(regs.read(REG_IRQ_STATUS, data));
    void'(regs.clock_edge(1, REG_IRQ_STATUS, 32'h2, 4'hF, '0, '0, 0));
    check(data == 32'h2, "read served before the write of the same edge");
    void'(regs.read(REG_IRQ_STATUS, data));
    check(data == 0, "write one to clear after the edge");

    // Load the time base two clocks after the TIME_HI write
    regs.set_time(40'h00_0000_0C00);
    void'(regs.write(REG_TIME_LO, 32'hFFFF_FF7F));
    void'(regs.write(REG_TIME_LO, 32'h0000_0012, 4'b0001));
    void'(regs.read(REG_TIME_LO, data));
    check(data == 32'h0000_0D80, "TIME_LO reads the time base after a write");
    void'(regs.write(REG_TIME_HI, 32'h0000_00FF));
    void'(regs.read(REG_TIME_HI, data));
    check(data == 0, "TIME_HI reads the captured byte after a write");
    void'(regs.read(REG_TIME_LO, data));
    check(data == 32'h0000_0E40, "time base counts on in the first clock after the load");
    void'(regs.clock_edge(0, 0, 0, 0, '0, '0, 0));
    void'(regs.read(REG_TIME_LO, data));
    check(data == 32'hFFFF_FF00 && regs.time_base == 40'hFF_FFFF_FF00,
          "time base loaded in the second clock, bits 5:0 cleared");
    void'(regs.read(REG_TIME_HI, data));
    check(data == 32'hFF, "TIME_LO read captures bits 39:32");
    repeat (2) void'(regs.clock_edge(0, 0, 0, 0, '0, '0, 0));
    check(regs.time_base == 40'h00_0000_0080, "time base wraps after the load");

    // Take bits 39:32 from TIME_HI without byte 0, and drop the load while BUSY
    void'(regs.write(REG_TIME_LO, 32'h0000_1000));
    void'(regs.write(REG_TIME_HI, 32'h0000_0012, 4'b0010));
    void'(regs.clock_edge(0, 0, 0, 0, '0, '0, 0));
    check(regs.time_base == 40'hFF_0000_1000, "TIME_HI write without byte 0");
    regs.set_status(8'h10);
    void'(regs.write(REG_TIME_HI, 32'h0000_0001));
    void'(regs.clock_edge(0, 0, 0, 0, '0, '0, 0));
    check(regs.time_base == 40'hFF_0000_1180, "TIME_HI write dropped while BUSY");
    regs.set_status(8'h00);
    $display("[model_rules] registers checked");
  endtask

  initial begin
    $display("[model_rules] start");
    test_cordic();
    @(posedge clk);
    test_rates();
    @(posedge clk);
    test_cfar();
    @(posedge clk);
    test_refusal();
    @(posedge clk);
    test_fraction();
    @(posedge clk);
    test_delimiter();
    @(posedge clk);
    test_first_path();
    @(posedge clk);
    test_header();
    @(posedge clk);
    test_registers();
    @(posedge clk);
    $display("[model_rules] %0d checks, %0d failed", checks, failures);
    if (failures == 0) begin
      $display("TEST PASSED model_rules");
      $finish;
    end else begin
      $display("TEST FAILED model_rules: %s", first_failure);
      $fatal(1);
    end
  end

endmodule
