// Receive controller testbench

module mnr_rxctrl_policy_tb;
  import mnr_pkg::*;

  localparam int WATCHDOG_CLOCKS = 4_000_000;
  localparam int CODE_LEN = 31;
  localparam int TAPS = 8 * CODE_LEN;
  localparam int ENGINE_LAG = 87;
  localparam int ACQ_DECISION_DELAY = 25;
  localparam int DELIM_DECISION_DELAY = 35;
  localparam int JUMP_DELAY = 6;
  localparam int P_REF = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;
  string failure = "";
  string scenario_name = "";

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) begin
      $display("TEST FAILED rxctrl_policy: watchdog after %0d clocks", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Controller under test
  mnr_cfg_t                                   cfg;
  logic                                       ctl_front_enable;
  mnr_label_bundle_t                          front_ctl_label;
  logic              [         NUM_LANES-1:0] front_ctl_sample_valid;
  logic                                       agc_ctl_step;
  logic                                       seq_rx_enable;
  logic                                       seq_rx_reacquire;
  logic                                       seq_ctl_read_request;
  mnr_rx_event_t                              ctl_seq_event;
  logic              [SYMBOL_COUNT_WIDTH-1:0] ctl_seq_frames;
  logic                                       eng_ctl_frame_start;
  logic              [       FRAME_WIDTH-1:0] eng_ctl_frame;
  mnr_engine_mode_t                           ctl_eng_mode;
  logic                                       ctl_eng_write;
  logic                                       ctl_eng_stream;
  logic                                       ctl_eng_read_start;
  logic                                       ctl_acq_enable;
  logic                                       ctl_acq_accept;
  logic              [       FRAME_WIDTH-1:0] ctl_acq_frame;
  logic                                       acq_ctl_done;
  mnr_acq_result_t                            acq_ctl_result;
  logic                                       ctl_delim_enable;
  logic                                       ctl_delim_start;
  logic              [       FRAME_WIDTH-1:0] ctl_delim_start_frame;
  logic                                       delim_ctl_decision;
  logic              [       FRAME_WIDTH-1:0] delim_ctl_decision_frame;
  mnr_delim_event_t                           delim_ctl_event;

  mnr_rx_ctrl u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .ctl_front_enable        (ctl_front_enable),
      .front_ctl_label         (front_ctl_label),
      .front_ctl_sample_valid  (front_ctl_sample_valid),
      .agc_ctl_step            (agc_ctl_step),
      .seq_rx_enable           (seq_rx_enable),
      .seq_rx_reacquire        (seq_rx_reacquire),
      .seq_ctl_read_request    (seq_ctl_read_request),
      .ctl_seq_event           (ctl_seq_event),
      .ctl_seq_frames          (ctl_seq_frames),
      .eng_ctl_frame_start     (eng_ctl_frame_start),
      .eng_ctl_frame           (eng_ctl_frame),
      .ctl_eng_mode            (ctl_eng_mode),
      .ctl_eng_write           (ctl_eng_write),
      .ctl_eng_stream          (ctl_eng_stream),
      .ctl_eng_read_start      (ctl_eng_read_start),
      .ctl_acq_enable          (ctl_acq_enable),
      .ctl_acq_accept          (ctl_acq_accept),
      .ctl_acq_frame           (ctl_acq_frame),
      .acq_ctl_done            (acq_ctl_done),
      .acq_ctl_result          (acq_ctl_result),
      .ctl_delim_enable        (ctl_delim_enable),
      .ctl_delim_start         (ctl_delim_start),
      .ctl_delim_start_frame   (ctl_delim_start_frame),
      .delim_ctl_decision      (delim_ctl_decision),
      .delim_ctl_decision_frame(delim_ctl_decision_frame),
      .delim_ctl_event         (delim_ctl_event)
  );

  // Scenario settings
  typedef struct {
    string name;
    int block;
    int window;
    int detect_from_stream;
    int invalid_frames[$];
    int step_frames[$];
    int candidate_index;
    int delim_mode;
    int limit_mode;
    bit reacquire_after_timeout;
    int frames;
  } scenario_t;

  scenario_t scenario;

  // Stimulus and observation log, replayed by the model
  typedef enum {
    LOG_FRAME,
    LOG_ACQ,
    LOG_JUMP,
    LOG_DELIM,
    LOG_REACQUIRE
  } log_kind_t;

  typedef struct {
    log_kind_t kind;
    int frame;
    mnr_engine_mode_t mode;
    bit write;
    bit stream;
    bit detect;
    bit candidate;
    bit confirm;
    bit reject;
    int last_frame;
  } log_t;

  typedef struct {
    string kind;
    int frame;
  } event_t;

  log_t stimulus[$];

  function automatic log_t log_entry(log_kind_t kind, int frame);
    log_t entry;
    entry.kind = kind;
    entry.frame = frame;
    entry.mode = ENGINE_IDLE;
    entry.write = 0;
    entry.stream = 0;
    entry.detect = 0;
    entry.candidate = 0;
    entry.confirm = 0;
    entry.reject = 0;
    entry.last_frame = 0;
    return entry;
  endfunction
  event_t observed_events[$];
  bit disturbed[int];
  int engine_frame = -1;

  // Front end stand-in
  int front_tap;
  int front_frame;
  bit front_running;
  int jump_countdown;
  int jump_offset;
  mnr_label_bundle_t delay_line[ENGINE_LAG];

  task automatic front_clock();
    mnr_label_bundle_t bundle;
    bit invalid_lane;
    bundle = '0;
    front_ctl_sample_valid = '1;
    if (front_running) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane == 0 && jump_countdown == 1) begin
          bundle.jump = 1'b1;
          front_tap   = (front_tap + jump_offset) % TAPS;
          stimulus.push_back(log_entry(LOG_JUMP, front_frame));
          disturbed[front_frame] = 1'b1;
        end
        bundle.lane[lane].valid = 1'b1;
        bundle.lane[lane].frame = FRAME_WIDTH'(front_frame);
        bundle.lane[lane].tap = TAP_WIDTH'(front_tap);
        invalid_lane = 1'b0;
        foreach (scenario.invalid_frames[index]) begin
          if (scenario.invalid_frames[index] == front_frame && front_tap == 100) begin
            invalid_lane = 1'b1;
          end
        end
        if (invalid_lane) begin
          front_ctl_sample_valid[lane] = 1'b0;
          disturbed[front_frame] = 1'b1;
        end
        if (jump_countdown == 1) disturbed[front_frame] = 1'b1;
        front_tap++;
        if (front_tap == TAPS) begin
          front_tap = 0;
          front_frame++;
        end
      end
      agc_ctl_step = 1'b0;
      foreach (scenario.step_frames[index]) begin
        if (scenario.step_frames[index] == int'(bundle.lane[0].frame) &&
            bundle.lane[0].tap >= 10 && bundle.lane[0].tap < 13) begin
          agc_ctl_step = 1'b1;
          disturbed[int'(bundle.lane[0].frame)] = 1'b1;
        end
      end
      if (jump_countdown > 0) jump_countdown--;
    end
    front_ctl_label = bundle;
  endtask

  // Engine stand-in, frame starts from the delayed labels
  int last_engine_label_frame;
  int streamed_count;
  int acq_due[$];
  int acq_frame_due[$];
  int delim_due[$];
  int delim_frame_due[$];

  // Delimiter stand-in
  int delim_first_frame;
  bit delim_pending;
  int delim_candidate_frame;
  int delim_reject_seen;
  int detect_frame;

  task automatic engine_clock();
    mnr_label_bundle_t bundle = delay_line[ENGINE_LAG-1];
    for (int index = ENGINE_LAG - 1; index > 0; index--) delay_line[index] = delay_line[index-1];
    delay_line[0] = front_ctl_label;
    eng_ctl_frame_start = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (bundle.lane[lane].valid && int'(bundle.lane[lane].frame) != last_engine_label_frame) begin
        last_engine_label_frame = int'(bundle.lane[lane].frame);
        eng_ctl_frame_start = 1'b1;
        eng_ctl_frame = bundle.lane[lane].frame;
      end
    end
  endtask

  // Sample the policy at the frame start, as the engine does
  always @(posedge clk) begin
    int   frame;
    log_t entry;
    if (rst_n && eng_ctl_frame_start && seq_rx_enable) begin
      frame = int'(eng_ctl_frame);
      entry = log_entry(LOG_FRAME, frame);
      engine_frame = frame;
      entry.mode = ctl_eng_mode;
      entry.write = ctl_eng_write;
      entry.stream = ctl_eng_stream;
      stimulus.push_back(entry);
      if (ctl_eng_stream) begin
        streamed_count++;
        acq_due.push_back(int'(cycle) + (TAPS / 3) + ACQ_DECISION_DELAY);
        acq_frame_due.push_back(frame);
      end
      delim_due.push_back(int'(cycle) + DELIM_DECISION_DELAY);
      delim_frame_due.push_back(frame);
    end
  end

  // Record controller events with the engine frame
  always @(posedge clk) begin
    if (rst_n && seq_rx_enable) begin
      if (ctl_seq_event.detect) observed_events.push_back('{"detect", engine_frame});
      if (ctl_seq_event.window_closed) observed_events.push_back('{"window_closed", engine_frame});
      if (ctl_seq_event.delim_confirm) observed_events.push_back('{"delim_confirm", engine_frame});
      if (ctl_seq_event.delim_timeout) observed_events.push_back('{"delim_timeout", engine_frame});
      if (ctl_seq_event.agc_restart) observed_events.push_back('{"agc_restart", engine_frame});
    end
  end

  // Acquisition and delimiter decisions
  task automatic decision_clock();
    acq_ctl_done = 1'b0;
    delim_ctl_decision = 1'b0;
    delim_ctl_event = '0;
    seq_rx_reacquire = 1'b0;
    if (acq_due.size() > 0 && acq_due[0] <= int'(cycle)) begin
      int   frame = acq_frame_due.pop_front();
      bit   raw = scenario.detect_from_stream > 0 && streamed_count >= scenario.detect_from_stream;
      log_t entry = log_entry(LOG_ACQ, frame);
      void'(acq_due.pop_front());
      acq_ctl_done = 1'b1;
      acq_ctl_result = '0;
      acq_ctl_result.frame = FRAME_WIDTH'(frame);
      acq_ctl_result.detect = raw && ctl_acq_accept;
      entry.detect = raw;
      stimulus.push_back(entry);
      if (raw && ctl_acq_accept) begin
        jump_countdown = JUMP_DELAY;
        jump_offset = $urandom_range(0, TAPS - 1);
        detect_frame = frame;
      end
    end
    if (delim_due.size() > 0 && delim_due[0] <= int'(cycle)) begin
      int frame = delim_frame_due.pop_front();
      void'(delim_due.pop_front());
      if (ctl_delim_enable && frame >= int'(ctl_delim_start_frame)) begin
        delim_decide(frame);
      end
    end
  endtask

  task automatic delim_decide(int frame);
    log_t entry;
    int index = frame - int'(ctl_delim_start_frame);
    bit candidate = index == scenario.candidate_index ||
        (scenario.delim_mode == 1 && index == scenario.candidate_index + 4) ||
        (scenario.delim_mode == 2 && index == scenario.candidate_index + 1);
    if (index == 0) begin
      delim_pending = 1'b0;
      if (scenario.limit_mode != 0) begin
        cfg.rx_delim_limit = SYMBOL_COUNT_WIDTH'(int'(ctl_delim_start_frame) +
            scenario.candidate_index - detect_frame + (scenario.limit_mode == 2 ? -1 : 0));
      end
    end
    delim_ctl_decision = 1'b1;
    delim_ctl_decision_frame = FRAME_WIDTH'(frame);
    if (delim_pending) begin
      bit confirm = scenario.delim_mode == 0 ||
          (scenario.delim_mode == 1 && delim_reject_seen > 0) ||
          (scenario.delim_mode == 2 && delim_reject_seen > 0);
      if (confirm) begin
        delim_ctl_event.confirm = 1'b1;
        delim_ctl_event.last_frame = FRAME_WIDTH'(delim_candidate_frame);
        delim_pending = 1'b0;
      end else begin
        delim_ctl_event.reject = 1'b1;
        delim_ctl_event.last_frame = FRAME_WIDTH'(delim_candidate_frame);
        delim_reject_seen++;
        delim_pending = 1'b0;
      end
    end
    if (!delim_ctl_event.confirm && candidate) begin
      delim_ctl_event.candidate = 1'b1;
      delim_ctl_event.last_frame = FRAME_WIDTH'(frame);
      delim_pending = 1'b1;
      delim_candidate_frame = frame;
    end
    entry = log_entry(LOG_DELIM, frame);
    entry.candidate = delim_ctl_event.candidate;
    entry.confirm = delim_ctl_event.confirm;
    entry.reject = delim_ctl_event.reject;
    entry.last_frame = int'(delim_ctl_event.last_frame);
    stimulus.push_back(entry);
  endtask

  // Drive everything at the falling edge
  bit reacquire_request;
  always @(negedge clk) begin
    front_clock();
    engine_clock();
    decision_clock();
    if (reacquire_request) begin
      seq_rx_reacquire  = 1'b1;
      reacquire_request = 1'b0;
      stimulus.push_back(log_entry(LOG_REACQUIRE, engine_frame));
    end
  end

  always @(posedge clk) begin
    if (rst_n && ctl_seq_event.delim_timeout && scenario.reacquire_after_timeout) begin
      reacquire_request = 1'b1;
    end
  end

  // Reference model, replays the log with the controller rules
  event_t expected_events[$];
  int model_frames;
  int policies_checked;

  task automatic run_model();
    typedef enum {
      M_ACQUIRE,
      M_SETTLE,
      M_ESTIMATE,
      M_FINISHED,
      M_STOPPED
    } model_state_t;
    model_state_t state = M_ACQUIRE;
    int block = scenario.block == 0 ? 1 : scenario.block;
    int phase = 0;
    bit restart = 1;
    bit pending = 0;
    int pending_frame = 0;
    int det_frame = 0;
    bit jump_seen = 0;
    int estimate_first = 0;
    bit stopped = 0;
    bit restart_run = 0;
    int current = -1;
    int limit;
    mnr_engine_mode_t mode;
    bit write, stream;

    expected_events.delete();
    model_frames = 0;
    foreach (stimulus[index]) begin
      log_t entry = stimulus[index];
      limit = int'(cfg.rx_delim_limit);
      unique case (entry.kind)
        LOG_FRAME: begin
          int g = entry.frame;
          current = g;
          mode = ENGINE_IDLE;
          write = 0;
          stream = 0;
          case (state)
            M_ACQUIRE: begin
              mode = ENGINE_ACQUIRE;
              phase = (restart || disturbed.exists(g - 1) || phase == block) ? 0 : phase + 1;
              restart = 0;
              write = phase == 0;
              stream = phase == block && g < scenario.window;
              if (stream) begin
                pending = 1;
                pending_frame = g;
              end
            end
            M_SETTLE: begin
              if (jump_seen && g >= estimate_first) begin
                mode = ENGINE_ESTIMATE;
                write = 1;
                state = M_ESTIMATE;
                model_frames = 1;
                restart_run = 0;
              end
            end
            M_ESTIMATE: begin
              if (!stopped) begin
                mode  = ENGINE_ESTIMATE;
                write = disturbed.exists(g - 1);
                if (write) begin
                  model_frames = 1;
                  if (!restart_run) expected_events.push_back('{"agc_restart", g});
                  restart_run = 1;
                end else begin
                  model_frames++;
                  restart_run = 0;
                end
              end
            end
            M_FINISHED: mode = ENGINE_READ;
            default: mode = ENGINE_IDLE;
          endcase
          if (entry.mode != mode || entry.write != write || entry.stream != stream) begin
            errors++;
            failure = "policy differs from the model";
            $display(
                "[rxctrl_policy] %s frame %0d: mode %0d write %0b stream %0b, model %0d %0b %0b",
                scenario.name, g, entry.mode, entry.write, entry.stream, mode, write, stream);
          end
          policies_checked++;
          if (state == M_ACQUIRE && !pending && g + 1 >= scenario.window) begin
            expected_events.push_back('{"window_closed", g});
            state = M_STOPPED;
          end
        end
        LOG_ACQ: begin
          if (state == M_ACQUIRE && pending && entry.frame == pending_frame) begin
            pending = 0;
            if (entry.detect && !disturbed.exists(entry.frame)) begin
              state = M_SETTLE;
              det_frame = entry.frame;
              jump_seen = 0;
              expected_events.push_back('{"detect", current});
            end else if (current + 1 >= scenario.window) begin
              expected_events.push_back('{"window_closed", current});
              state = M_STOPPED;
            end
          end
        end
        LOG_JUMP: begin
          if (state == M_SETTLE && !jump_seen) begin
            jump_seen = 1;
            estimate_first = entry.frame + 2;
          end
        end
        LOG_DELIM: begin
          if (state == M_ESTIMATE) begin
            if (entry.confirm) begin
              expected_events.push_back('{"delim_confirm", current});
              state = M_FINISHED;
            end else if (entry.candidate && entry.last_frame - det_frame <= limit) begin
              stopped = 1;
            end else if (entry.frame - det_frame >= limit) begin
              expected_events.push_back('{"delim_timeout", current});
              state = M_STOPPED;
            end else begin
              stopped = 0;
            end
          end
        end
        LOG_REACQUIRE: begin
          state   = M_ACQUIRE;
          restart = 1;
          pending = 0;
          stopped = 0;
          if (current + 1 >= scenario.window) begin
            expected_events.push_back('{"window_closed", current});
            state = M_STOPPED;
          end
        end
        default: ;
      endcase
    end
  endtask

  // Run one scenario from enable to disable
  int read_starts;
  always @(posedge clk) if (rst_n && ctl_eng_read_start) read_starts++;

  task automatic run_scenario(scenario_t setting);
    scenario = setting;
    scenario_name = setting.name;
    $display("[rxctrl_policy] scenario %s", setting.name);
    stimulus.delete();
    observed_events.delete();
    disturbed.delete();
    acq_due.delete();
    acq_frame_due.delete();
    delim_due.delete();
    delim_frame_due.delete();
    streamed_count = 0;
    delim_reject_seen = 0;
    delim_pending = 0;
    engine_frame = -1;
    last_engine_label_frame = -1;
    read_starts = 0;
    cfg.acq_block = 6'(setting.block);
    cfg.rx_window = 16'(setting.window);
    cfg.rx_delim_limit = 13'd4112;

    @(negedge clk);
    seq_rx_enable = 1'b1;
    repeat (3) @(negedge clk);
    front_running = 1'b1;
    front_tap = 0;
    front_frame = 0;
    jump_countdown = 0;

    while (front_frame < setting.frames) begin
      @(negedge clk);
      if (ctl_eng_mode == ENGINE_READ && read_starts == 0 && $urandom_range(0, 99) == 0) begin
        seq_ctl_read_request = 1'b1;
        @(negedge clk);
        seq_ctl_read_request = 1'b0;
        repeat (3 * TAPS) @(negedge clk);
        if (read_starts != 1) begin
          errors++;
          failure = "read pass not started once";
        end
      end
    end

    seq_rx_enable = 1'b0;
    front_running = 1'b0;
    repeat (ENGINE_LAG + 60) @(negedge clk);

    run_model();
    if (observed_events.size() != expected_events.size()) begin
      errors++;
      failure = "event count differs from the model";
    end
    for (
        int index = 0; index < observed_events.size() || index < expected_events.size(); index++
    ) begin
      string got = index < observed_events.size() ? $sformatf(
          "%s@%0d", observed_events[index].kind, observed_events[index].frame
      ) : "none";
      string want = index < expected_events.size() ? $sformatf(
          "%s@%0d", expected_events[index].kind, expected_events[index].frame
      ) : "none";
      if (got != want) begin
        errors++;
        failure = "event differs from the model";
        $display("[rxctrl_policy] %s event %0d: %s, model %s", setting.name, index, got, want);
      end
    end
    if (int'(ctl_seq_frames) != model_frames) begin
      errors++;
      failure = "accumulated frame count differs from the model";
      $display("[rxctrl_policy] %s: F %0d, model %0d", setting.name, ctl_seq_frames, model_frames);
    end
    $display("[rxctrl_policy] %s: %0d policies, %0d events, F %0d, %0d errors so far",
             setting.name, policies_checked, expected_events.size(), model_frames, errors);
  endtask

  function automatic scenario_t base_scenario(string name);
    scenario_t setting;
    setting.name = name;
    setting.block = 4;
    setting.window = 200;
    setting.detect_from_stream = 2;
    setting.candidate_index = 12;
    setting.delim_mode = 0;
    setting.limit_mode = 0;
    setting.reacquire_after_timeout = 0;
    setting.frames = 45;
    return setting;
  endfunction

  initial begin
    scenario_t setting;
    cfg = '0;
    cfg.code_len = 7'(CODE_LEN);
    cfg.p_ref = 10'(P_REF);
    seq_rx_enable = 1'b0;
    seq_rx_reacquire = 1'b0;
    seq_ctl_read_request = 1'b0;
    agc_ctl_step = 1'b0;
    front_ctl_label = '0;
    front_ctl_sample_valid = '1;
    eng_ctl_frame_start = 1'b0;
    eng_ctl_frame = '0;
    acq_ctl_done = 1'b0;
    acq_ctl_result = '0;
    delim_ctl_decision = 1'b0;
    delim_ctl_decision_frame = '0;
    delim_ctl_event = '0;
    front_running = 1'b0;
    reacquire_request = 1'b0;
    for (int index = 0; index < ENGINE_LAG; index++) delay_line[index] = '0;

    $display("[rxctrl_policy] reset");
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    setting = base_scenario("clean");
    run_scenario(setting);

    setting = base_scenario("invalid_in_block");
    setting.invalid_frames = '{2, 9, 10};
    setting.detect_from_stream = 1;
    run_scenario(setting);

    setting = base_scenario("invalid_streamed_frame");
    setting.block = 3;
    setting.invalid_frames = '{3};
    setting.detect_from_stream = 1;
    run_scenario(setting);

    setting = base_scenario("gain_step_in_estimate");
    setting.step_frames = '{20, 21, 26};
    setting.candidate_index = 14;
    setting.frames = 50;
    run_scenario(setting);

    setting = base_scenario("reject_and_resume");
    setting.delim_mode = 1;
    run_scenario(setting);

    setting = base_scenario("reject_with_new_candidate");
    setting.delim_mode = 2;
    run_scenario(setting);

    setting = base_scenario("candidate_at_limit");
    setting.limit_mode = 1;
    run_scenario(setting);

    setting = base_scenario("candidate_after_limit");
    setting.limit_mode = 2;
    setting.reacquire_after_timeout = 1;
    setting.window = 30;
    run_scenario(setting);

    setting = base_scenario("window_closes");
    setting.detect_from_stream = 0;
    setting.window = 17;
    setting.block = 5;
    run_scenario(setting);

    setting = base_scenario("detect_in_last_window_block");
    setting.detect_from_stream = 3;
    setting.window = 15;
    setting.block = 4;
    run_scenario(setting);

    setting = base_scenario("block_of_one");
    setting.block = 1;
    setting.detect_from_stream = 5;
    setting.invalid_frames = '{4};
    run_scenario(setting);

    if (errors == 0) begin
      $display("TEST PASSED rxctrl_policy");
      $finish;
    end else begin
      $display("TEST FAILED rxctrl_policy: %s (%0d errors)", failure, errors);
      $fatal(1, "rxctrl_policy failed");
    end
  end

endmodule
