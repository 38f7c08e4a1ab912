// Delimiter detector testbench

module mnr_delim_detect_tb;
  import mnr_pkg::*;

  localparam int WATCHDOG_CLOCKS = 2_000_000;
  localparam int SCENARIOS = 40;
  localparam int REF_TAPS = 3;
  localparam int SILENT_FRAMES = 6;
  localparam int MAX_FRAMES = 200;
  localparam longint Y_MAX = 16383;
  localparam longint TIME_MASK = (64'd1 << TIME_WIDTH) - 1;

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

  // Reference model of the decision rule
  longint model_history[$];
  longint model_reference;
  bit model_reference_started;
  bit model_pending;
  bit model_finished;
  int model_candidate_frame;
  longint model_candidate_metric;
  longint held_weight[NUM_ANTENNAS][REF_TAPS][2];
  int pattern[DELIM_SYMBOLS] = '{-1, 1, -1, -1, 1, 1, 1, -1};

  function automatic longint weight_of(longint h);
    longint shifted = h >>> cfg.delim_shift;
    if (shifted > 32767) return 32767;
    if (shifted < -32768) return -32768;
    return shifted;
  endfunction

  function automatic void model_restart();
    model_history.delete();
    model_reference = 0;
    model_reference_started = 0;
    model_pending = 0;
    model_finished = 0;
  endfunction

  function automatic void model_record(int frame, longint y[NUM_ANTENNAS][REF_TAPS][2],
                                       longint h[NUM_ANTENNAS][REF_TAPS][2]);
    longint z = 0;
    longint metric = 0;
    bit candidate_ok;
    report_t report;
    int count;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      for (int tap = 0; tap < REF_TAPS; tap++) begin
        for (int part = 0; part < 2; part++) begin
          if (!model_pending) held_weight[antenna][tap][part] = weight_of(h[antenna][tap][part]);
          z += y[antenna][tap][part] * held_weight[antenna][tap][part];
        end
      end
    end
    model_history.push_back(z);
    count = model_history.size();
    for (int index = 0; index < DELIM_SYMBOLS; index++) begin
      int position = count - DELIM_SYMBOLS + index;
      if (position >= 0) metric += pattern[index] * model_history[position];
    end
    candidate_ok = count >= DELIM_SYMBOLS && model_reference_started && model_reference > 0 &&
        16 * metric >= longint'(cfg.delim_beta) * model_reference;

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
      if (candidate_ok) begin
        report.candidate = 1;
        report.last_frame = frame & 16'hFFFF;
        model_pending = 1;
        model_candidate_frame = frame & 16'hFFFF;
        model_candidate_metric = metric;
      end else begin
        model_pending = 0;
        if (!model_reference_started) model_reference = z;
        else model_reference = model_reference + ((z - model_reference) >>> 3);
        model_reference_started = 1;
      end
    end
    expected.push_back(report);
  endfunction

  // Drive one record, garbage H when the estimator is stopped
  task automatic send_record(int frame, longint y[NUM_ANTENNAS][REF_TAPS][2],
                             longint h[NUM_ANTENNAS][REF_TAPS][2]);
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
    repeat ($urandom_range(24, 90)) @(negedge clk);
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

  function automatic longint noise(int sigma);
    if (sigma == 0) return 0;
    return longint'($urandom_range(0, 2 * sigma)) - sigma;
  endfunction

  // Scenario with a physical preamble and delimiter
  int confirmed_on_truth = 0;
  int confirmed_total = 0;
  int rejects_seen = 0;
  int restarts_done = 0;

  task automatic run_physical(int scenario);
    longint channel[NUM_ANTENNAS][REF_TAPS][2];
    longint accumulated[NUM_ANTENNAS][REF_TAPS][2];
    longint y[NUM_ANTENNAS][REF_TAPS][2];
    longint h[NUM_ANTENNAS][REF_TAPS][2];
    int preamble = $urandom_range(12, 60);
    int sigma = (scenario % 3 == 0) ? 0 : $urandom_range(50, 2500);
    int first_frame = (scenario % 4 == 1) ? 65536 - $urandom_range(5, 40) : $urandom_range(0, 3000);
    int restart_at = (scenario % 5 == 2) ? $urandom_range(3, preamble - 2) : -1;
    int frame;
    int sign;
    int total_frames = preamble + DELIM_SYMBOLS + SILENT_FRAMES;
    bit accumulate;

    cfg.delim_shift = 5'($urandom_range(0, 9));
    cfg.delim_beta  = 8'((scenario % 2 == 0) ? 64 : $urandom_range(16, 120));
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      for (int tap = 0; tap < REF_TAPS; tap++) begin
        for (int part = 0; part < 2; part++) begin
          channel[antenna][tap][part] = longint'($urandom_range(0, 8000)) - 4000;
          accumulated[antenna][tap][part] = 0;
        end
      end
    end
    pulse_start(first_frame & 16'hFFFF);

    // A record from before the start must be dropped
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      for (int tap = 0; tap < REF_TAPS; tap++) begin
        for (int part = 0; part < 2; part++) begin
          y[antenna][tap][part] = 1000;
          h[antenna][tap][part] = 100000;
        end
      end
    end
    send_record((first_frame - 1) & 16'hFFFF, y, h);

    for (int index = 0; index < total_frames && !model_finished; index++) begin
      frame = (first_frame + index) & 16'hFFFF;
      if (index == restart_at) begin
        pulse_start(frame);
        restarts_done++;
        for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++)
        for (int tap = 0; tap < REF_TAPS; tap++)
        for (int part = 0; part < 2; part++) accumulated[antenna][tap][part] = 0;
      end
      if (index < preamble) sign = 1;
      else if (index < preamble + DELIM_SYMBOLS) sign = pattern[index-preamble];
      else sign = 0;
      accumulate = !model_pending;
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        for (int tap = 0; tap < REF_TAPS; tap++) begin
          for (int part = 0; part < 2; part++) begin
            y[antenna][tap][part] = clip_y(sign * channel[antenna][tap][part] + noise(sigma));
            if (accumulate) begin
              accumulated[antenna][tap][part] += y[antenna][tap][part];
              h[antenna][tap][part] = accumulated[antenna][tap][part];
            end else begin
              h[antenna][tap][part] = longint'($urandom_range(0, 2000000)) - 1000000;
            end
          end
        end
      end
      model_record(frame, y, h);
      if (expected[$].reject) rejects_seen++;
      if (expected[$].confirm) begin
        confirmed_total++;
        if (expected[$].last_frame == ((first_frame + preamble + DELIM_SYMBOLS - 1) & 16'hFFFF))
          confirmed_on_truth++;
      end
      send_record(frame, y, h);
    end

    // Records after a confirmation are ignored
    send_record((frame + 1) & 16'hFFFF, y, h);
  endtask

  // Scenario with decisions set directly, H fixed
  task automatic run_direct(int scenario);
    longint y[NUM_ANTENNAS][REF_TAPS][2];
    longint h[NUM_ANTENNAS][REF_TAPS][2];
    longint z_values[$];
    int first_frame = $urandom_range(0, 65535);
    int frame;
    longint level = longint'($urandom_range(200, 4000));

    cfg.delim_shift = 5'd4;
    cfg.delim_beta  = 8'd64;

    // A dip ahead of the delimiter makes a rising metric, so the first candidate is rejected
    for (int index = 0; index < 12; index++) z_values.push_back(level);
    z_values.push_back(-level);
    z_values.push_back(-3 * level);
    z_values.push_back(-3 * level);
    for (int index = 0; index < DELIM_SYMBOLS; index++) z_values.push_back(pattern[index] * level);
    for (int index = 0; index < SILENT_FRAMES; index++) z_values.push_back(noise(int'(level / 20)));

    pulse_start(first_frame);
    for (int index = 0; index < z_values.size() && !model_finished; index++) begin
      frame = (first_frame + index) & 16'hFFFF;
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        for (int tap = 0; tap < REF_TAPS; tap++) begin
          for (int part = 0; part < 2; part++) begin
            y[antenna][tap][part] = 0;
            h[antenna][tap][part] = model_pending ? longint'($urandom_range(0, 99999)) : 0;
          end
        end
      end
      h[0][1][0] = model_pending ? longint'($urandom_range(0, 99999)) : 16 * 4;
      y[0][1][0] = clip_y(z_values[index] / 4);
      model_record(frame, y, h);
      if (expected[$].reject) rejects_seen++;
      if (expected[$].confirm) confirmed_total++;
      send_record(frame, y, h);
    end
    if (scenario >= 0) begin
      send_record((frame + 1) & 16'hFFFF, y, h);
    end
  endtask

  // Compare what came out with the model
  task automatic check_reports(int scenario);
    repeat (40) @(negedge clk);
    if (observed.size() != expected.size()) begin
      errors++;
      failure = "decision count differs from the model";
      $display("[delim_detect] scenario %0d: %0d decisions, model %0d", scenario, observed.size(),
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
            "[delim_detect] scenario %0d frame %0d: cand %0b conf %0b rej %0b last %0d rm %0d, model frame %0d %0b %0b %0b last %0d rm %0d",
            scenario, got.frame, got.candidate, got.confirm, got.reject, got.last_frame,
            got.rmarker, want.frame, want.candidate, want.confirm, want.reject, want.last_frame,
            want.rmarker);
      end
    end
    observed.delete();
    expected.delete();
  endtask

  initial begin
    cfg = '0;
    cfg.delim_shift = 5'd12;
    cfg.delim_beta = 8'd64;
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

    for (int scenario = 0; scenario < SCENARIOS; scenario++) begin
      if (scenario % 4 == 3) run_direct(scenario);
      else run_physical(scenario);
      check_reports(scenario);
      if (scenario % 10 == 9) begin
        $display(
            "[delim_detect] %0d scenarios, %0d confirmed (%0d on the true last symbol), %0d rejects, %0d errors",
            scenario + 1, confirmed_total, confirmed_on_truth, rejects_seen, errors);
      end
    end

    // Disabled unit takes no records
    $display("[delim_detect] records while disabled");
    ctl_delim_enable = 1'b0;
    run_direct(-1);
    model_restart();
    expected.delete();
    check_reports(-1);
    ctl_delim_enable = 1'b1;

    if (rejects_seen == 0) begin
      errors++;
      failure = "no rejected candidate was exercised";
    end
    if (confirmed_total < SCENARIOS / 2) begin
      errors++;
      failure = "too few confirmations were exercised";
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
