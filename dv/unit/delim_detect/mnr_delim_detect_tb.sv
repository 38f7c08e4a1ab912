// Delimiter detector testbench

module mnr_delim_detect_tb;
  import mnr_pkg::*;

  localparam int WATCHDOG_CLOCKS = 3_000_000;
  localparam int RANDOM_SCENARIOS = 48;
  localparam int REF_TAPS = 3;
  localparam int SILENT_FRAMES = 6;
  localparam longint Y_MAX = 16383;
  localparam longint TIME_MASK = (64'd1 << TIME_WIDTH) - 1;
  localparam longint FRAME_MASK = (64'd1 << FRAME_WIDTH) - 1;
  localparam int DEFAULT_BETA = 160;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;
  string failure = "";

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) begin
      $display("TEST FAILED delim_detect: watchdog after %0d clocks", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Unit under test
  mnr_cfg_t                            cfg;
  mnr_ref_taps_t    [NUM_ANTENNAS-1:0] eng_delim_ref;
  logic                                ctl_delim_enable;
  logic                                ctl_delim_start;
  logic             [ FRAME_WIDTH-1:0] ctl_delim_start_frame;
  logic                                delim_ctl_decision;
  logic             [ FRAME_WIDTH-1:0] delim_ctl_decision_frame;
  mnr_delim_event_t                    delim_ctl_event;
  logic             [ FRAME_WIDTH-1:0] delim_front_lookup_frame;
  logic             [  TIME_WIDTH-1:0] front_delim_boundary_time;

  mnr_rx_delim u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg                      (cfg),
      .eng_delim_ref            (eng_delim_ref),
      .ctl_delim_enable         (ctl_delim_enable),
      .ctl_delim_start          (ctl_delim_start),
      .ctl_delim_start_frame    (ctl_delim_start_frame),
      .delim_ctl_decision       (delim_ctl_decision),
      .delim_ctl_decision_frame (delim_ctl_decision_frame),
      .delim_ctl_event          (delim_ctl_event),
      .delim_front_lookup_frame (delim_front_lookup_frame),
      .front_delim_boundary_time(front_delim_boundary_time)
  );

  // Boundary-time history stand-in, answers one clock after the frame number
  longint time_base;

  function automatic longint boundary_time(int frame);
    return (time_base + longint'(frame) * 65024 + longint'(frame % 7) * 64) & TIME_MASK;
  endfunction

  always @(posedge clk) begin
    front_delim_boundary_time <= TIME_WIDTH'(boundary_time(int'(delim_front_lookup_frame)));
  end

  // Expected and observed reports
  typedef struct {
    int frame;
    bit candidate;
    bit confirm;
    bit reject;
    int last_frame;
    longint rmarker;
  } report_t;

  report_t expected[$];
  report_t observed[$];

  always @(posedge clk) begin
    report_t report;
    if (rst_n && delim_ctl_decision) begin
      report.frame = int'(delim_ctl_decision_frame);
      report.candidate = delim_ctl_event.candidate;
      report.confirm = delim_ctl_event.confirm;
      report.reject = delim_ctl_event.reject;
      report.last_frame = int'(delim_ctl_event.last_frame);
      report.rmarker = longint'(delim_ctl_event.rmarker);
      observed.push_back(report);
    end else if (rst_n && (delim_ctl_event.candidate || delim_ctl_event.confirm ||
                           delim_ctl_event.reject)) begin
      errors++;
      failure = "event without a decision";
    end
  end

  // Decision rule model
  typedef longint taps_t[NUM_ANTENNAS][REF_TAPS][2];

  int pattern[DELIM_SYMBOLS] = '{-1, 1, -1, -1, 1, 1, 1, -1};
  longint model_history[$];
  bit model_pending;
  bit model_finished;
  int model_candidate_frame;
  longint model_candidate_metric;
  longint model_decision;
  taps_t held_weight;

  // Weigh by the whole estimate, whatever DELIM_SHIFT says
  function automatic longint weight_of(longint h);
    return h;
  endfunction

  function automatic void model_restart();
    model_history.delete();
    model_pending  = 0;
    model_finished = 0;
  endfunction

  function automatic void model_record(int frame, taps_t y, taps_t h);
    longint z = 0;
    longint metric = 0;
    longint reference = 0;
    bit candidate_ok;
    report_t report;
    int count;

    // Decide the frame, with the candidate's weights while one is pending
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      for (int tap = 0; tap < REF_TAPS; tap++) begin
        for (int part = 0; part < 2; part++) begin
          if (!model_pending) held_weight[antenna][tap][part] = weight_of(h[antenna][tap][part]);
          z += y[antenna][tap][part] * held_weight[antenna][tap][part];
        end
      end
    end
    model_decision = z;
    model_history.push_back(z);
    count = model_history.size();

    // Weigh the last eight decisions
    if (count >= DELIM_SYMBOLS) begin
      for (int index = 0; index < DELIM_SYMBOLS; index++) begin
        longint value = model_history[count-DELIM_SYMBOLS+index];
        metric += pattern[index] * value;
        reference += (value < 0) ? -value : value;
      end
    end
    candidate_ok = count >= DELIM_SYMBOLS && metric > 0 &&
        256 * metric >= longint'(cfg.delim_beta) * reference;

    // Confirm, replace or reject
    report.frame = frame & 16'hFFFF;
    report.candidate = 0;
    report.confirm = 0;
    report.reject = 0;
    report.last_frame = model_candidate_frame;
    report.rmarker = -1;
    if (model_pending && metric < model_candidate_metric) begin
      report.confirm = 1;
      report.rmarker = boundary_time((model_candidate_frame + 1) & 16'hFFFF);
      model_pending  = 0;
      model_finished = 1;
    end else begin
      report.reject = model_pending;
      model_pending = candidate_ok;
      if (candidate_ok) begin
        report.candidate = 1;
        report.last_frame = frame & 16'hFFFF;
        model_candidate_frame = frame & 16'hFFFF;
        model_candidate_metric = metric;
      end
    end
    expected.push_back(report);
  endfunction

  // Drive one record
  task automatic send_record(int frame, taps_t y, taps_t h);
    @(negedge clk);
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      eng_delim_ref[antenna].valid = 1'b1;
      eng_delim_ref[antenna].frame = FRAME_WIDTH'(frame);
      for (int tap = 0; tap < REF_TAPS; tap++) begin
        eng_delim_ref[antenna].y[tap].i = CORR_WIDTH'(y[antenna][tap][0]);
        eng_delim_ref[antenna].y[tap].q = CORR_WIDTH'(y[antenna][tap][1]);
        eng_delim_ref[antenna].h[tap].i = EST_WIDTH'(h[antenna][tap][0]);
        eng_delim_ref[antenna].h[tap].q = EST_WIDTH'(h[antenna][tap][1]);
      end
    end
    @(negedge clk);
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      eng_delim_ref[antenna].valid = 1'b0;
      eng_delim_ref[antenna].y = {$urandom, $urandom, $urandom};
      eng_delim_ref[antenna].h = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    end
    repeat ($urandom_range(14, 90)) @(negedge clk);
  endtask

  task automatic pulse_start(int frame);
    @(negedge clk);
    ctl_delim_start = 1'b1;
    ctl_delim_start_frame = FRAME_WIDTH'(frame);
    @(negedge clk);
    ctl_delim_start = 1'b0;
    model_restart();
  endtask

  function automatic longint clip_y(longint value);
    if (value > Y_MAX) return Y_MAX;
    if (value < -Y_MAX - 1) return -Y_MAX - 1;
    return value;
  endfunction

  // Roughly Gaussian noise from three uniform draws
  function automatic longint noise(int sigma);
    longint sum = 0;
    if (sigma == 0) return 0;
    for (int draw = 0; draw < 3; draw++) begin
      sum += longint'($urandom_range(0, 2 * sigma)) - sigma;
    end
    return sum;
  endfunction

  // Totals
  int confirmed_total = 0;
  int confirmed_on_truth = 0;
  int signal_scenarios = 0;
  int signal_on_truth = 0;
  int rejects_seen = 0;
  int plain_rejects_seen = 0;
  int replacements_seen = 0;
  int restarts_done = 0;

  function automatic void count_report();
    if (expected[$].reject && expected[$].candidate) replacements_seen++;
    else if (expected[$].reject) plain_rejects_seen++;
    if (expected[$].reject) rejects_seen++;
  endfunction

  // Physical scenario: preamble, delimiter and guard through a channel
  typedef struct {
    string name;
    int code_len;
    int preamble;
    int shift;
    int beta;
    int noise_percent;
    int restart_left;
    bit garbage_hold;
    bit wrap;
    bit must_confirm;
  } physical_t;

  task automatic run_physical(physical_t setting);
    taps_t channel;
    taps_t accumulated;
    taps_t y;
    taps_t h;
    real amplitude;
    real phase;
    real tap_gain[REF_TAPS];
    int sigma;
    int first_frame;
    int restart_at;
    int total_frames;
    int last_delimiter;
    int frame;
    int sign;
    bit accumulate;
    bit carries_signal;
    longint decisions[$];
    int confirmed_frame;

    // Channel at the three reference taps, the middle one strongest
    amplitude   = real'($urandom_range(10, 45)) * real'(2 * setting.code_len) / 3.0;
    tap_gain[0] = real'($urandom_range(35, 65)) / 100.0;
    tap_gain[1] = 1.0;
    tap_gain[2] = real'($urandom_range(35, 65)) / 100.0;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      phase = 6.283185307179586 * real'($urandom_range(0, 999)) / 1000.0;
      for (int tap = 0; tap < REF_TAPS; tap++) begin
        channel[antenna][tap][0] = longint'($rtoi(amplitude * tap_gain[tap] * $cos(phase)));
        channel[antenna][tap][1] = longint'($rtoi(amplitude * tap_gain[tap] * $sin(phase)));
        accumulated[antenna][tap][0] = 0;
        accumulated[antenna][tap][1] = 0;
      end
    end
    sigma = int'($rtoi(amplitude * real'(setting.noise_percent) / 100.0));
    cfg.delim_shift = 5'(setting.shift);
    cfg.delim_beta = 8'(setting.beta);
    first_frame = setting.wrap ? 65536 - $urandom_range(5, 40) : $urandom_range(0, 3000);
    restart_at = setting.restart_left > 0 ? setting.preamble - setting.restart_left : -1;
    total_frames = setting.preamble + DELIM_SYMBOLS + SILENT_FRAMES;
    last_delimiter = (first_frame + setting.preamble + DELIM_SYMBOLS - 1) & 16'hFFFF;
    pulse_start(first_frame & 16'hFFFF);

    // A record from before the start must be dropped
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      for (int tap = 0; tap < REF_TAPS; tap++) begin
        y[antenna][tap] = '{1000, 1000};
        h[antenna][tap] = '{100000, 100000};
      end
    end
    send_record((first_frame - 1) & 16'hFFFF, y, h);

    // Frames as the estimator would see them
    confirmed_frame = -1;
    for (int index = 0; index < total_frames && !model_finished; index++) begin
      frame = (first_frame + index) & 16'hFFFF;
      if (index == restart_at) begin
        pulse_start(frame);
        restarts_done++;
        decisions.delete();
        for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++)
        for (int tap = 0; tap < REF_TAPS; tap++) accumulated[antenna][tap] = '{0, 0};
      end
      if (index < setting.preamble) sign = 1;
      else if (index < setting.preamble + DELIM_SYMBOLS) sign = pattern[index-setting.preamble];
      else sign = 0;
      accumulate = !model_pending;
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        for (int tap = 0; tap < REF_TAPS; tap++) begin
          for (int part = 0; part < 2; part++) begin
            y[antenna][tap][part] = clip_y(sign * channel[antenna][tap][part] + noise(sigma));
            if (accumulate) accumulated[antenna][tap][part] += y[antenna][tap][part];
            if (accumulate || !setting.garbage_hold) begin
              h[antenna][tap][part] = accumulated[antenna][tap][part];
            end else begin
              h[antenna][tap][part] = longint'($urandom_range(0, 2000000)) - 1000000;
            end
          end
        end
      end
      model_record(frame, y, h);
      decisions.push_back(model_decision);
      count_report();
      if (expected[$].confirm) confirmed_frame = expected[$].last_frame;
      send_record(frame, y, h);
    end

    // Send one record after a confirmation, which must be ignored
    // An unconfirmed scenario skips it, because the model would have to decide it.
    if (model_finished) send_record((frame + 1) & 16'hFFFF, y, h);

    // Judge whether the decisions carried the signal around the delimiter
    begin
      int base = setting.preamble - (restart_at < 0 ? 0 : restart_at);
      carries_signal = 1;
      for (int index = base - DELIM_SYMBOLS; index < base + DELIM_SYMBOLS; index++) begin
        int want = index < base ? 1 : pattern[index-base];
        if (index >= 0 && index < decisions.size() && decisions[index] * want <= 0) begin
          carries_signal = 0;
        end
      end
    end
    if (setting.must_confirm && confirmed_frame != last_delimiter) begin
      errors++;
      failure = "a clean delimiter was not confirmed on its last symbol";
    end
    if (confirmed_frame >= 0) confirmed_total++;
    if (confirmed_frame == last_delimiter) confirmed_on_truth++;
    if (carries_signal) begin
      signal_scenarios++;
      if (confirmed_frame == last_delimiter) begin
        signal_on_truth++;
      end else begin
        errors++;
        failure = "decisions carried the signal but the delimiter was missed";
        $display("[delim_detect] %s: confirmed frame %0d, true last symbol %0d", setting.name,
                 confirmed_frame, last_delimiter);
      end
    end
    $display(
        "[delim_detect] %s: L %0d N %0d shift %0d beta %0d noise %0d%%, %s", setting.name,
        setting.code_len, setting.preamble, setting.shift, setting.beta, setting.noise_percent,
        confirmed_frame == last_delimiter ? "confirmed on the last symbol" : (confirmed_frame < 0 ? "not confirmed" : $sformatf
        ("confirmed on frame %0d, last symbol %0d, decisions %s", confirmed_frame, last_delimiter,
         carries_signal ? "carry the signal" : "do not carry the signal")));
    if (confirmed_frame != last_delimiter) begin
      foreach (decisions[index]) $write(" %0d", decisions[index]);
      $write("\n");
    end
  endtask

  // Directed scenario: decisions set through one tap with a fixed weight of 4
  task automatic run_directed(string name, longint values[$], int restart_index, int beta);
    taps_t y;
    taps_t h;
    int first_frame = $urandom_range(0, 65535);
    int frame;

    cfg.delim_shift = 5'd4;
    cfg.delim_beta  = 8'(beta);
    pulse_start(first_frame);
    for (int index = 0; index < values.size() && !model_finished; index++) begin
      frame = (first_frame + index) & 16'hFFFF;
      if (index == restart_index) pulse_start(frame);
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        for (int tap = 0; tap < REF_TAPS; tap++) begin
          y[antenna][tap] = '{0, 0};
          h[antenna][tap] = '{0, 0};
        end
      end
      h[0][1][0] = 64;
      y[0][1][0] = clip_y(values[index] / 4);
      model_record(frame, y, h);
      count_report();
      if (expected[$].confirm) confirmed_total++;
      send_record(frame, y, h);
    end
    $display("[delim_detect] %s: %0d decisions", name, expected.size());
  endtask

  // Compare what came out with the model
  task automatic check_reports(string name);
    repeat (40) @(negedge clk);
    if (observed.size() != expected.size()) begin
      errors++;
      failure = "decision count differs from the model";
      $display("[delim_detect] %s: %0d decisions, model %0d", name, observed.size(),
               expected.size());
    end
    while (observed.size() > 0 && expected.size() > 0) begin
      report_t got = observed.pop_front();
      report_t want = expected.pop_front();
      if (got.frame != want.frame || got.candidate != want.candidate || got.confirm != want.confirm
          || got.reject != want.reject ||
          ((got.candidate || got.confirm || got.reject) && got.last_frame != want.last_frame) ||
          (got.confirm && got.rmarker != want.rmarker)) begin
        errors++;
        failure = "decision differs from the model";
        $display(
            "[delim_detect] %s frame %0d: cand %0b conf %0b rej %0b last %0d rm %0d, model frame %0d %0b %0b %0b last %0d rm %0d",
            name, got.frame, got.candidate, got.confirm, got.reject, got.last_frame, got.rmarker,
            want.frame, want.candidate, want.confirm, want.reject, want.last_frame, want.rmarker);
      end
    end
    observed.delete();
    expected.delete();
  endtask

  function automatic physical_t base_physical(string name, int code_len, int preamble);
    physical_t setting;
    setting.name = name;
    setting.code_len = code_len;
    setting.preamble = preamble;
    setting.shift = 12;
    setting.beta = DEFAULT_BETA;
    setting.noise_percent = 25;
    setting.restart_left = 0;
    setting.garbage_hold = 0;
    setting.wrap = 0;
    setting.must_confirm = 0;
    return setting;
  endfunction

  // Directed decision sequences, in units of u
  function automatic void scaled(ref longint values[$], input int pattern_values[$], longint unit);
    foreach (pattern_values[index]) values.push_back(longint'(pattern_values[index]) * unit);
  endfunction

  task automatic run_directed_set();
    longint values[$];
    int ones[$];
    int delimiter[$];
    int guard[$];
    longint unit = 4 * longint'($urandom_range(100, 900));

    for (int index = 0; index < 10; index++) ones.push_back(1);
    foreach (pattern[index]) delimiter.push_back(pattern[index]);
    guard = '{0, 0, 0, 0};

    // A burst gives a candidate whose next metric is higher but below the threshold
    values.delete();
    scaled(values, ones, unit);
    scaled(values, '{4, 6, -2, -6}, unit);
    scaled(values, ones, unit);
    scaled(values, delimiter, unit);
    scaled(values, guard, unit);
    run_directed("reject_and_resume", values, -1, DEFAULT_BETA);
    if (expected.size() < 14 || !expected[12].candidate || !expected[13].reject ||
        expected[13].candidate || !expected[$].confirm ||
        expected[$].last_frame != expected[$-1].frame) begin
      errors++;
      failure = "directed reject-and-resume sequence did not behave as designed";
    end
    check_reports("reject_and_resume");

    // A rising metric makes the next frame replace the candidate
    values.delete();
    scaled(values, ones, unit);
    scaled(values, '{0, 0, -6}, unit);
    scaled(values, ones, unit);
    scaled(values, delimiter, unit);
    scaled(values, guard, unit);
    run_directed("replace", values, -1, DEFAULT_BETA);
    begin
      bit replaced = 0;
      foreach (expected[index])
      if (expected[index].reject && expected[index].candidate) replaced = 1;
      if (!replaced || !expected[$].confirm) begin
        errors++;
        failure = "directed replacement sequence did not behave as designed";
      end
    end
    check_reports("replace");

    // Exactly on the threshold, 3A = 13B with one wrong sign, and just below it
    values.delete();
    scaled(values, ones, unit);
    scaled(values, '{-2, 2, -2, 3, 2, 2, 2, -1, 0, 0}, unit);
    run_directed("on_threshold", values, -1, DEFAULT_BETA);
    if (expected.size() < 18 || !expected[17].candidate) begin
      errors++;
      failure = "threshold equality did not give a candidate in the model";
    end
    check_reports("on_threshold");
    values.delete();
    scaled(values, ones, unit);
    values.push_back(-2 * unit);
    values.push_back(2 * unit);
    values.push_back(-2 * unit);
    values.push_back(3 * unit + 4);
    scaled(values, '{2, 2, 2, -1, 0, 0}, unit);
    run_directed("below_threshold", values, -1, DEFAULT_BETA);
    check_reports("below_threshold");

    // A perfect pattern within the first eight decisions after a restart is no candidate
    values.delete();
    scaled(values, '{1, 1, 1, 1, 1}, unit);
    scaled(values, delimiter, unit);
    scaled(values, guard, unit);
    scaled(values, ones, unit);
    scaled(values, delimiter, unit);
    scaled(values, guard, unit);
    run_directed("restart_before_pattern", values, 4, DEFAULT_BETA);
    check_reports("restart_before_pattern");

    // Silence gives M = Q = 0, and a negative metric is never a candidate
    values.delete();
    scaled(values, '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0}, unit);
    scaled(values, '{1, -1, 1, 1, -1, -1, -1, 1, 0, 0}, unit);
    run_directed("silence_and_inverse", values, -1, 1);
    check_reports("silence_and_inverse");

    // Smallest DELIM_BETA and the largest
    values.delete();
    scaled(values, ones, unit);
    scaled(values, '{2, 1, -1, 1}, unit);
    scaled(values, delimiter, unit);
    scaled(values, guard, unit);
    run_directed("beta_zero", values, -1, 0);
    check_reports("beta_zero");
    values.delete();
    scaled(values, ones, unit);
    scaled(values, delimiter, unit);
    scaled(values, guard, unit);
    run_directed("beta_max", values, -1, 255);
    check_reports("beta_max");
  endtask

  initial begin
    physical_t setting;

    cfg = '0;
    cfg.delim_shift = 5'd12;
    cfg.delim_beta = 8'(DEFAULT_BETA);
    eng_delim_ref = '0;
    ctl_delim_enable = 1'b0;
    ctl_delim_start = 1'b0;
    ctl_delim_start_frame = '0;
    time_base = (longint'($urandom) << 8) & TIME_MASK;

    $display("[delim_detect] reset");
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    ctl_delim_enable = 1'b1;

    // Cases that broke the previous reference rule
    $display("[delim_detect] short preambles, small weights and restarts");
    for (int trial = 0; trial < 4; trial++) begin
      setting = base_physical("short_l127", 127, 16);
      setting.noise_percent = 10 + 10 * trial;
      run_physical(setting);
      check_reports(setting.name);
    end
    for (int trial = 0; trial < 4; trial++) begin
      setting = base_physical("l31_shift12", 31, 16 + 16 * trial);
      setting.noise_percent = 10 + 10 * trial;
      run_physical(setting);
      check_reports(setting.name);
    end
    // Run a large DELIM_SHIFT on a weak short frame, where a shifted weight rounds to zero or one
    for (int trial = 0; trial < 8; trial++) begin
      setting = base_physical("small_weights", 31, 16 + 4 * trial);
      setting.shift = 18 + trial % 4;
      setting.noise_percent = 5 + 2 * trial;
      setting.must_confirm = 1;
      run_physical(setting);
      check_reports(setting.name);
    end
    for (int trial = 0; trial < 6; trial++) begin
      setting = base_physical("restart", trial % 2 == 0 ? 31 : 127, $urandom_range(16, 48));
      setting.restart_left = 3 + trial;
      setting.wrap = trial % 3 == 1;
      run_physical(setting);
      check_reports(setting.name);
    end

    // Heavy noise, where the decisions need not carry the signal
    for (int trial = 0; trial < 6; trial++) begin
      setting = base_physical("heavy_noise", trial % 2 == 0 ? 31 : 127, 16 + 8 * trial);
      setting.noise_percent = 70 + 10 * trial;
      run_physical(setting);
      check_reports(setting.name);
    end

    // Directed sequences
    $display("[delim_detect] directed decision sequences");
    run_directed_set();

    // Random realistic frames
    $display("[delim_detect] %0d random scenarios", RANDOM_SCENARIOS);
    for (int scenario = 0; scenario < RANDOM_SCENARIOS; scenario++) begin
      setting = base_physical("random", $urandom_range(CODE_LEN_MIN, CODE_LEN_MAX),
                              $urandom_range(16, 80));
      setting.shift = $urandom_range(8, 14);
      setting.beta = (scenario % 2 == 0) ? DEFAULT_BETA : $urandom_range(96, 220);
      setting.noise_percent = $urandom_range(5, 50);
      setting.restart_left = (scenario % 5 == 2) ? $urandom_range(3, 12) : 0;
      setting.garbage_hold = scenario % 3 == 0;
      setting.wrap = scenario % 4 == 1;
      run_physical(setting);
      check_reports(setting.name);
      if (scenario % 12 == 11) begin
        $display(
            "[delim_detect] %0d random scenarios, %0d confirmed (%0d on the true last symbol), %0d errors",
            scenario + 1, confirmed_total, confirmed_on_truth, errors);
      end
    end

    // Disabled unit takes no records
    $display("[delim_detect] records while disabled");
    ctl_delim_enable = 1'b0;
    begin
      longint values[$];
      for (int index = 0; index < 20; index++) values.push_back(4000);
      run_directed("disabled", values, -1, DEFAULT_BETA);
    end
    expected.delete();
    check_reports("disabled");
    ctl_delim_enable = 1'b1;

    $display(
        "[delim_detect] %0d of %0d scenarios whose decisions carry the signal confirmed on the true last symbol",
        signal_on_truth, signal_scenarios);
    $display(
        "[delim_detect] %0d confirmations, %0d on the true last symbol, %0d rejects (%0d plain, %0d replacements), %0d restarts",
        confirmed_total, confirmed_on_truth, rejects_seen, plain_rejects_seen, replacements_seen,
        restarts_done);
    if (plain_rejects_seen == 0 || replacements_seen == 0) begin
      errors++;
      failure = "reject and replacement were not both exercised";
    end
    if (errors == 0) begin
      $display("TEST PASSED delim_detect");
      $finish;
    end else begin
      $display("TEST FAILED delim_detect: %s (%0d errors)", failure, errors);
      $fatal(1, "delim_detect failed");
    end
  end

endmodule
