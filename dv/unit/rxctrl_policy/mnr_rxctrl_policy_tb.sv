// Receive controller testbench

module mnr_rxctrl_policy_tb;
  import mnr_pkg::*;

  localparam int WATCHDOG_CLOCKS = 4_000_000;
  localparam int CODE_LEN = 31;
  localparam int TAPS = 8 * CODE_LEN;
  localparam int WINDOW_SPAN = 8 * (CODE_LEN - 1);
  localparam int CORR_CLOCKS = (WINDOW_SPAN + NUM_LANES - 1) / NUM_LANES + 5;
  localparam int ENGINE_LAG = CORR_CLOCKS + 1;
  localparam int PendingStepFrames[10] = '{18, 19, 20, 21, 22, 23, 24, 25, 26, 27};
  localparam int ACQ_DECISION_DELAY = 25;
  localparam int DELIM_DECISION_DELAY = 35;
  localparam int JUMP_DELAY = 6;
  localparam int LOCK_DELAY = 20;
  localparam int LatePendingFrames[10] = '{18, 19, 20, 21, 22, 23, 24, 25, 26, 27};
  localparam int P_REF = 64;
  localparam int RECORD_DELAY = (P_REF + 2 + NUM_LANES - 1) / NUM_LANES + 5;
  localparam int DELIM_SHIFT = 4;
  localparam int DELIM_WEIGHT = 4;
  localparam int DELIM_BETA = 160;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;
  string failure = "";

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
  logic                                       agc_ctl_forced;
  logic                                       trk_ctl_lock_lost;
  logic                                       ctl_result_unverified;
  logic                                       seq_rx_enable;
  logic                                       seq_rx_reacquire;
  logic                                       seq_ctl_read_request;
  mnr_rx_event_t                              ctl_seq_event;
  logic              [SYMBOL_COUNT_WIDTH-1:0] ctl_seq_frames;
  logic                                       eng_ctl_frame_start;
  logic              [       FRAME_WIDTH-1:0] eng_ctl_frame;
  mnr_engine_mode_t                           ctl_eng_mode;
  logic                                       ctl_eng_write;
  logic                                       ctl_eng_block_start;
  logic                                       ctl_eng_stream;
  logic                                       ctl_eng_read_start;
  logic                                       ctl_acq_start;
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

  logic                                       agc_stopped;

  mnr_rx_ctrl u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .ctl_front_enable        (ctl_front_enable),
      .ctl_corr_flush          (),
      .front_ctl_label         (front_ctl_label),
      .front_ctl_sample_valid  (front_ctl_sample_valid),
      .agc_ctl_step            (agc_ctl_step),
      .agc_ctl_forced          (agc_ctl_forced),
      .ctl_agc_stopped         (agc_stopped),
      .ctl_result_unverified   (ctl_result_unverified),
      .seq_rx_enable           (seq_rx_enable),
      .seq_rx_reacquire        (seq_rx_reacquire),
      .seq_ctl_read_request    (seq_ctl_read_request),
      .ctl_seq_event           (ctl_seq_event),
      .ctl_seq_frames          (ctl_seq_frames),
      .eng_ctl_frame_start     (eng_ctl_frame_start),
      .eng_ctl_frame           (eng_ctl_frame),
      .ctl_eng_mode            (ctl_eng_mode),
      .ctl_eng_write           (ctl_eng_write),
      .ctl_eng_block_start     (ctl_eng_block_start),
      .ctl_eng_stream          (ctl_eng_stream),
      .ctl_eng_read_start      (ctl_eng_read_start),
      .ctl_acq_start           (ctl_acq_start),
      .ctl_acq_enable          (ctl_acq_enable),
      .ctl_acq_accept          (ctl_acq_accept),
      .ctl_acq_frame           (ctl_acq_frame),
      .acq_ctl_done            (acq_ctl_done),
      .acq_ctl_result          (acq_ctl_result),
      .acq_ctl_armed           (1'b0),
      .trk_ctl_lock_lost       (trk_ctl_lock_lost),
      .ctl_delim_enable        (ctl_delim_enable),
      .ctl_delim_start         (ctl_delim_start),
      .ctl_delim_start_frame   (ctl_delim_start_frame),
      .delim_ctl_decision      (delim_ctl_decision),
      .delim_ctl_decision_frame(delim_ctl_decision_frame),
      .delim_ctl_event         (delim_ctl_event)
  );

  // Real delimiter unit, fed by the stand-in engine's records
  mnr_ref_taps_t    [NUM_ANTENNAS-1:0] eng_delim_ref;
  logic                                real_decision;
  logic             [ FRAME_WIDTH-1:0] real_decision_frame;
  mnr_delim_event_t                    real_event;
  logic             [ FRAME_WIDTH-1:0] lookup_frame;
  logic             [  TIME_WIDTH-1:0] boundary_time;

  mnr_rx_delim u_delim (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg                      (cfg),
      .eng_delim_ref            (eng_delim_ref),
      .ctl_delim_enable         (ctl_delim_enable),
      .ctl_delim_start          (ctl_delim_start),
      .ctl_delim_start_frame    (ctl_delim_start_frame),
      .delim_ctl_decision       (real_decision),
      .delim_ctl_decision_frame (real_decision_frame),
      .delim_ctl_event          (real_event),
      .delim_front_lookup_frame (lookup_frame),
      .front_delim_boundary_time(boundary_time)
  );

  always @(posedge clk) boundary_time <= TIME_WIDTH'(lookup_frame) * TIME_WIDTH'(8 * TAPS * 64);

  // Pick the stand-in or the real delimiter
  logic                               stub_decision;
  logic             [FRAME_WIDTH-1:0] stub_decision_frame;
  mnr_delim_event_t                   stub_event;
  bit                                 use_real_delimiter;

  assign delim_ctl_decision = use_real_delimiter ? real_decision : stub_decision;
  assign delim_ctl_decision_frame = use_real_delimiter ? real_decision_frame : stub_decision_frame;
  assign delim_ctl_event = use_real_delimiter ? real_event : stub_event;

  // Scenario settings
  typedef struct {
    int frame;
    int tap;
  } spot_t;

  typedef struct {
    string name;
    int block;
    int window;
    int detect_from_stream;
    spot_t invalid_spots[$];
    spot_t skip_spots[$];
    spot_t repeat_spots[$];
    int step_frames[$];
    int notch_frames[$];
    int lock_frames[$];
    int candidate_index;
    int delim_mode;
    int limit_mode;
    bit reacquire_after_timeout;
    int reacquire_frame;
    int reacquire_lead;
    bit real_delimiter;
    int decisions[$];
    int frames;
  } scenario_t;

  scenario_t scenario;

  // Stimulus and observation log, replayed by the model
  typedef enum {
    LOG_FRAME,
    LOG_ACQ,
    LOG_JUMP,
    LOG_DELIM,
    LOG_REACQUIRE,
    LOG_STEP,
    LOG_LOCK
  } log_kind_t;

  typedef struct {
    log_kind_t kind;
    int frame;
    mnr_engine_mode_t mode;
    bit write;
    bit block_start;
    bit stream;
    bit detect;
    bit candidate;
    bit confirm;
    bit reject;
    bit forced;
    int last_frame;
    int clock;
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
    entry.block_start = 0;
    entry.stream = 0;
    entry.detect = 0;
    entry.candidate = 0;
    entry.confirm = 0;
    entry.reject = 0;
    entry.forced = 0;
    entry.last_frame = 0;
    entry.clock = int'(cycle);
    return entry;
  endfunction

  event_t observed_events[$];
  int engine_frame = -1;
  bit reacquire_request;
  bit reacquire_done;
  int return_placed = -1;

  // Front-end stand-in, every labelled sample is logged in arrival order
  typedef struct {
    int frame;
    bit bad;
  } sample_t;

  sample_t samples[$];
  int jump_frames[$];
  int front_tap;
  int front_frame;
  bit front_running;
  int jump_countdown;
  int jump_offset;
  int last_label_frame;
  int last_label_tap;
  bit skip_done[$];
  bit repeat_done[$];
  mnr_label_bundle_t delay_line[ENGINE_LAG];

  function automatic bit spot_hit(spot_t spots[$], int frame, int tap);
    foreach (spots[index]) if (spots[index].frame == frame && spots[index].tap == tap) return 1;
    return 0;
  endfunction

  task automatic advance_tap();
    front_tap++;
    if (front_tap == TAPS) begin
      front_tap = 0;
      front_frame++;
    end
  endtask

  task automatic front_clock();
    mnr_label_bundle_t bundle;
    bit step_now;
    bit notch_now;
    bundle = '0;
    front_ctl_sample_valid = '1;
    agc_ctl_step = 1'b0;
    agc_ctl_forced = 1'b0;
    if (front_running) begin
      step_now  = 1'b0;
      notch_now = 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        bit repeat_lane = 1'b0;

        // Slips and the jump act on lane 0
        if (lane == 0) begin
          if (jump_countdown == 1) begin
            bundle.jump = 1'b1;
            front_tap   = (front_tap + jump_offset) % TAPS;
            stimulus.push_back(log_entry(LOG_JUMP, front_frame));
            jump_frames.push_back(front_frame);
          end
          foreach (scenario.skip_spots[index]) begin
            if (!skip_done[index] && scenario.skip_spots[index].frame == front_frame &&
                front_tap >= scenario.skip_spots[index].tap && front_tap < TAPS - 1) begin
              skip_done[index] = 1'b1;
              bundle.skip = 1'b1;
              bundle.skip_frame = FRAME_WIDTH'(front_frame);
              bundle.skip_tap = TAP_WIDTH'(front_tap);
              advance_tap();
            end
          end
          foreach (scenario.repeat_spots[index]) begin
            if (!repeat_done[index] && scenario.repeat_spots[index].frame == front_frame &&
                front_tap >= scenario.repeat_spots[index].tap) begin
              repeat_done[index] = 1'b1;
              repeat_lane = 1'b1;
            end
          end
        end

        // Label the lane
        bundle.lane[lane].valid = 1'b1;
        if (repeat_lane) begin
          bundle.lane[lane].repeat_tap = 1'b1;
          bundle.lane[lane].frame = FRAME_WIDTH'(last_label_frame);
          bundle.lane[lane].tap = TAP_WIDTH'(last_label_tap);
        end else begin
          bundle.lane[lane].frame = FRAME_WIDTH'(front_frame);
          bundle.lane[lane].tap   = TAP_WIDTH'(front_tap);
          if (spot_hit(scenario.invalid_spots, front_frame, front_tap)) begin
            front_ctl_sample_valid[lane] = 1'b0;
          end
        end
        last_label_frame = int'(bundle.lane[lane].frame);
        last_label_tap   = int'(bundle.lane[lane].tap);
        if (!repeat_lane) advance_tap();
      end

      // Gain steps land on lane 0 of one clock
      foreach (scenario.step_frames[index]) begin
        if (scenario.step_frames[index] == int'(bundle.lane[0].frame) &&
            bundle.lane[0].tap >= 10 && bundle.lane[0].tap < 13) begin
          step_now = 1'b1;
        end
      end

      // Notch restart requests come as steps without the forced mark
      foreach (scenario.notch_frames[index]) begin
        if (scenario.notch_frames[index] == int'(bundle.lane[0].frame) &&
            bundle.lane[0].tap >= 10 && bundle.lane[0].tap < 13) begin
          notch_now = 1'b1;
        end
      end
      agc_ctl_step   = step_now || notch_now;
      agc_ctl_forced = step_now;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        samples.push_back('{int'(bundle.lane[lane].frame),
                          !front_ctl_sample_valid[lane] || (lane == 0 && agc_ctl_step)});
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
  int record_due[$];
  int record_frame_due[$];
  int lock_due[$];

  task automatic engine_clock();
    mnr_label_bundle_t bundle = delay_line[ENGINE_LAG-1];
    for (int index = ENGINE_LAG - 1; index > 0; index--) delay_line[index] = delay_line[index-1];
    delay_line[0] = front_ctl_label;
    eng_ctl_frame_start = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (bundle.lane[lane].valid && !bundle.lane[lane].repeat_tap &&
          int'(bundle.lane[lane].frame) != last_engine_label_frame) begin
        last_engine_label_frame = int'(bundle.lane[lane].frame);
        eng_ctl_frame_start = 1'b1;
        eng_ctl_frame = bundle.lane[lane].frame;
      end
    end
  endtask

  // Tell whether an engine frame starts the given number of clocks from now
  function automatic bit frame_start_ahead(int clocks);
    mnr_label_bundle_t bundle;
    if (clocks == 0) return eng_ctl_frame_start;
    bundle = delay_line[ENGINE_LAG-clocks];
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (bundle.lane[lane].valid && !bundle.lane[lane].repeat_tap &&
          int'(bundle.lane[lane].frame) != last_engine_label_frame) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Sample the policy at the frame start, as the engine does
  always @(posedge clk) begin
    int   frame;
    log_t entry;
    if (rst_n && eng_ctl_frame_start && seq_rx_enable) begin
      frame = int'(eng_ctl_frame);
      entry = log_entry(LOG_FRAME, frame);
      engine_frame = frame;
      if (return_placed >= 0) begin
        $display("[rxctrl_policy] %s: frame %0d starts %0d clocks after seq_rx_reacquire",
                 scenario.name, frame, int'(cycle) - return_placed);
        if (scenario.reacquire_lead >= 0 && int'(cycle) - return_placed != scenario.reacquire_lead)
        begin
          errors++;
          failure = "return not placed at its lead";
        end
        return_placed = -1;
      end
      entry.mode = ctl_eng_mode;
      entry.write = ctl_eng_write;
      entry.block_start = ctl_eng_block_start;
      entry.stream = ctl_eng_stream;
      stimulus.push_back(entry);
      if (ctl_eng_stream) begin
        streamed_count++;
        acq_due.push_back(int'(cycle) + (TAPS / 3) + ACQ_DECISION_DELAY);
        acq_frame_due.push_back(frame);
      end
      delim_due.push_back(int'(cycle) + DELIM_DECISION_DELAY);
      delim_frame_due.push_back(frame);
      record_due.push_back(int'(cycle) + RECORD_DELAY);
      record_frame_due.push_back(frame);
      foreach (scenario.lock_frames[index]) begin
        if (scenario.lock_frames[index] == frame) lock_due.push_back(int'(cycle) + LOCK_DELAY);
      end
    end

    // A gain step reaches the controller in this clock, after any frame start of the clock
    if (rst_n && seq_rx_enable && agc_ctl_step) begin
      entry = log_entry(LOG_STEP, engine_frame);
      entry.forced = agc_ctl_forced;
      stimulus.push_back(entry);
    end
    if (rst_n && seq_rx_enable && trk_ctl_lock_lost) begin
      stimulus.push_back(log_entry(LOG_LOCK, engine_frame));
    end
  end

  // Loss of lock pulses from the tracking stand-in
  task automatic lock_clock();
    trk_ctl_lock_lost = 1'b0;
    if (lock_due.size() > 0 && lock_due[0] <= int'(cycle)) begin
      void'(lock_due.pop_front());
      trk_ctl_lock_lost = 1'b1;
    end
  endtask

  // Record controller events with the engine frame
  always @(posedge clk) begin
    if (rst_n && seq_rx_enable) begin
      if (ctl_seq_event.detect) observed_events.push_back('{"detect", engine_frame});
      if (ctl_seq_event.window_closed) observed_events.push_back('{"window_closed", engine_frame});
      if (ctl_seq_event.delim_confirm) observed_events.push_back('{"delim_confirm", engine_frame});
      if (ctl_seq_event.delim_timeout) observed_events.push_back('{"delim_timeout", engine_frame});
      if (ctl_seq_event.agc_restart) observed_events.push_back('{"agc_restart", engine_frame});
      if (ctl_seq_event.lock_lost) observed_events.push_back('{"lock_lost", engine_frame});
    end
  end

  // Stopped level for the AGC only after a confirmation of this enable
  // A pending candidate must leave it low, because a forced step then marks nothing.
  bit confirm_seen;
  bit enable_held;
  int stopped_early;

  always @(posedge clk) begin
    if (!rst_n || !seq_rx_enable) begin
      enable_held <= 1'b0;
    end else begin
      enable_held <= 1'b1;
      if (!enable_held) confirm_seen <= 1'b0;
      else if (ctl_seq_event.delim_confirm) confirm_seen <= 1'b1;
      if (enable_held && agc_stopped && !confirm_seen && !ctl_seq_event.delim_confirm) begin
        if (stopped_early == 0)
          $display(
              "[rxctrl_policy] %s: ctl_agc_stopped high before the confirmation, frame %0d",
              scenario.name,
              engine_frame
          );
        stopped_early++;
      end
    end
  end

  // Reference-tap records for the real delimiter, sent for every frame
  // Only tap P_REF of antenna 0 carries y, and its weight is always DELIM_WEIGHT,
  // so the decision of frame f is the scenario's value for f.
  function automatic int decision_value(int frame);
    int index = frame - int'(ctl_delim_start_frame);
    if (index < 0 || index >= scenario.decisions.size()) return 0;
    return scenario.decisions[index];
  endfunction

  task automatic record_clock();
    eng_delim_ref = '0;
    if (record_due.size() > 0 && record_due[0] <= int'(cycle)) begin
      int frame = record_frame_due.pop_front();
      void'(record_due.pop_front());
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        eng_delim_ref[antenna].valid = 1'b1;
        eng_delim_ref[antenna].frame = FRAME_WIDTH'(frame);
      end
      eng_delim_ref[0].y[1].i = CORR_WIDTH'(decision_value(frame) / DELIM_WEIGHT);
      eng_delim_ref[0].h[1].i = EST_WIDTH'(DELIM_WEIGHT << DELIM_SHIFT);
    end
  endtask

  // Log the real delimiter's decisions for the replay
  always @(posedge clk) begin
    log_t entry;
    if (rst_n && use_real_delimiter && real_decision) begin
      entry = log_entry(LOG_DELIM, int'(real_decision_frame));
      entry.candidate = real_event.candidate;
      entry.confirm = real_event.confirm;
      entry.reject = real_event.reject;
      entry.last_frame = int'(real_event.last_frame);
      stimulus.push_back(entry);
    end
  end

  // Delimiter stand-in
  bit delim_pending;
  int delim_candidate_frame;
  int delim_reject_seen;
  int delim_stub_starts;
  int detect_frame;

  task automatic decision_clock();
    acq_ctl_done = 1'b0;
    stub_decision = 1'b0;
    stub_event = '0;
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
      if (!use_real_delimiter && ctl_delim_enable && frame >= int'(ctl_delim_start_frame)) begin
        delim_decide(frame);
      end
    end
  endtask

  task automatic delim_decide(int frame);
    log_t entry;
    int index = frame - int'(ctl_delim_start_frame);
    bit candidate = index == scenario.candidate_index ||
        (scenario.delim_mode == 1 && index == scenario.candidate_index + 4) ||
        (scenario.delim_mode == 2 && index == scenario.candidate_index + 1) ||
        (scenario.delim_mode == 3 && index > scenario.candidate_index &&
         index <= scenario.candidate_index + 3) ||
        (scenario.delim_mode == 3 && index == scenario.candidate_index + 10);
    if (index == 0) begin
      delim_pending = 1'b0;
      delim_stub_starts++;

      // Set the limit once in mode 3, so the first estimate times out and the second one
      // puts its candidate on the last allowed frame
      if (scenario.limit_mode == 1 || scenario.limit_mode == 2 ||
          (scenario.limit_mode == 3 && delim_stub_starts == 1)) begin
        cfg.rx_delim_limit = SYMBOL_COUNT_WIDTH'(int'(ctl_delim_start_frame) +
            scenario.candidate_index - detect_frame + (scenario.limit_mode == 2 ? -1 : 0));
      end
    end

    // Keep the first estimate of mode 3 free of candidates
    if (scenario.limit_mode == 3 && delim_stub_starts == 1) candidate = 1'b0;
    stub_decision = 1'b1;
    stub_decision_frame = FRAME_WIDTH'(frame);
    if (delim_pending) begin
      bit confirm = scenario.delim_mode == 0 ||
          (scenario.delim_mode == 1 && delim_reject_seen > 0) ||
          (scenario.delim_mode == 2 && delim_reject_seen > 0) ||
          (scenario.delim_mode == 3 && delim_reject_seen > 3);
      if (confirm) begin
        stub_event.confirm = 1'b1;
        stub_event.last_frame = FRAME_WIDTH'(delim_candidate_frame);
        delim_pending = 1'b0;
      end else begin
        stub_event.reject = 1'b1;
        stub_event.last_frame = FRAME_WIDTH'(delim_candidate_frame);
        delim_reject_seen++;
        delim_pending = 1'b0;
      end
    end
    if (!stub_event.confirm && candidate) begin
      if (scenario.limit_mode != 0) begin
        $display("[rxctrl_policy] %s: candidate %0d frames after detection, limit %0d",
                 scenario.name, frame - detect_frame, cfg.rx_delim_limit);
      end
      stub_event.candidate = 1'b1;
      stub_event.last_frame = FRAME_WIDTH'(frame);
      delim_pending = 1'b1;
      delim_candidate_frame = frame;
    end
    entry = log_entry(LOG_DELIM, frame);
    entry.candidate = stub_event.candidate;
    entry.confirm = stub_event.confirm;
    entry.reject = stub_event.reject;
    entry.last_frame = int'(stub_event.last_frame);
    stimulus.push_back(entry);
  endtask

  // Drive everything at the falling edge
  always @(negedge clk) begin
    bit return_due;
    front_clock();
    engine_clock();
    decision_clock();
    record_clock();
    lock_clock();

    // Request a return once the engine has started the scenario's frame
    if (!reacquire_done && scenario.reacquire_frame >= 0 &&
        engine_frame >= scenario.reacquire_frame) begin
      reacquire_done = 1'b1;
      reacquire_request = 1'b1;
    end

    // Hold the request until the next frame start is the scenario's lead away
    return_due = scenario.reacquire_lead < 0 || frame_start_ahead(scenario.reacquire_lead);
    if (reacquire_request && return_due && seq_rx_enable) begin
      seq_rx_reacquire  = 1'b1;
      reacquire_request = 1'b0;
      stimulus.push_back(log_entry(LOG_REACQUIRE, engine_frame));
      if (scenario.reacquire_lead >= 0) return_placed = int'(cycle);
    end
  end

  always @(posedge clk) begin
    if (rst_n && ctl_seq_event.delim_timeout && scenario.reacquire_after_timeout) begin
      reacquire_request = 1'b1;
    end
  end

  // Dead frames by the correlator rule: an output is invalid when any sample
  // from its own to 8(L - 1) samples later is bad
  bit dead[int];

  task automatic find_dead_frames();
    dead.delete();
    foreach (samples[m]) begin
      if (samples[m].bad) begin
        for (int n = (m > WINDOW_SPAN) ? m - WINDOW_SPAN : 0; n <= m; n++) begin
          dead[samples[n].frame] = 1'b1;
        end
      end
    end
    foreach (jump_frames[index]) dead[jump_frames[index]] = 1'b1;
  endtask

  // Controller model, replays the log
  event_t expected_events[$];
  int model_frames;
  bit model_unverified;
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
    int pending[$];
    int det_frame = 0;
    bit jump_seen = 0;
    int estimate_first = 0;
    bit stopped = 0;
    bit step_pending = 0;
    int confirm_clock = 0;
    int current = -1;
    int limit;
    model_state_t return_state = M_ACQUIRE;
    int return_phase = 0;
    bit return_restart = 1;
    bit return_stopped = 0;
    bit return_step_pending = 0;
    int return_clock = -10;
    bit close_due = 0;
    bit return_closed = 0;
    mnr_engine_mode_t mode;
    bit write, block_start, stream;

    find_dead_frames();
    expected_events.delete();
    model_frames = 0;
    model_unverified = 0;
    foreach (stimulus[index]) begin
      log_t entry = stimulus[index];
      limit = int'(cfg.rx_delim_limit);

      // A return past the window closes it two clocks later, and the event is
      // logged ahead of a frame that starts in that clock
      if (close_due && entry.clock >= return_clock + 2) begin
        expected_events.push_back('{"window_closed", current});
        close_due = 0;
      end
      unique case (entry.kind)
        LOG_FRAME: begin
          int g = entry.frame;

          // A frame that starts in the clock of a return or the next one takes
          // the policy formed before the return and leaves the restart pending.
          // A return past the window still hands out one store-only policy.
          bit closing = return_closed && entry.clock == return_clock + 2;
          bit held = entry.clock - return_clock <= 1 || closing;
          model_state_t frame_state = closing ? M_ACQUIRE : held ? return_state : state;
          current = g;
          mode = ENGINE_IDLE;
          write = 0;
          block_start = 0;
          stream = 0;
          case (frame_state)
            M_ACQUIRE: begin
              int next_phase = held ? return_phase : phase;
              mode = ENGINE_ACQUIRE;
              if ((held ? return_restart || closing : restart) || dead.exists(g - 1))
                next_phase = 0;
              else if (next_phase == block) next_phase = 1;
              else next_phase++;
              write = next_phase == 0;
              block_start = next_phase == 1;
              stream = next_phase == block && g < scenario.window;
              if (!held) begin
                phase   = next_phase;
                restart = 0;
                if (stream) pending.push_back(g);
              end
            end
            M_SETTLE: begin
              if (jump_seen && g >= estimate_first) begin
                mode  = ENGINE_ESTIMATE;
                write = 1;
                if (!held) state = M_ESTIMATE;
                model_frames = 1;
              end
            end
            M_ESTIMATE: begin
              if (!(held ? return_stopped : stopped)) begin
                mode = ENGINE_ESTIMATE;
                write = dead.exists(g - 1) || (held ? return_step_pending : step_pending);
                step_pending = 0;
                if (write) begin
                  model_frames = 1;
                  if (!held) model_unverified = 0;
                end else begin
                  model_frames++;
                end
              end
            end
            M_FINISHED: mode = ENGINE_READ;
            default: mode = ENGINE_IDLE;
          endcase
          if (entry.mode != mode || entry.write != write || entry.block_start != block_start ||
              entry.stream != stream) begin
            errors++;
            failure = "policy differs from the model";
            $display(
                "[rxctrl_policy] %s frame %0d: mode %0d write %0b block %0b stream %0b, model %0d %0b %0b %0b",
                scenario.name, g, entry.mode, entry.write, entry.block_start, entry.stream, mode,
                write, block_start, stream);
          end
          policies_checked++;
          if (state == M_ACQUIRE && pending.size() == 0 && g + 1 >= scenario.window) begin
            expected_events.push_back('{"window_closed", g});
            state = M_STOPPED;
          end
        end
        LOG_ACQ: begin
          if (state == M_ACQUIRE && pending.size() > 0 && entry.frame == pending[0]) begin
            void'(pending.pop_front());
            if (entry.detect && !dead.exists(entry.frame)) begin
              state = M_SETTLE;
              pending.delete();
              det_frame = entry.frame;
              jump_seen = 0;
              expected_events.push_back('{"detect", current});
            end else if (pending.size() == 0 && current + 1 >= scenario.window) begin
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
              confirm_clock = entry.clock;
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
        LOG_STEP: begin
          if (entry.forced) begin
            if (state == M_ESTIMATE && !stopped)
              expected_events.push_back('{"agc_restart", current});
            if (state == M_ESTIMATE && stopped) step_pending = 1;
          end

          // A step meets a pending candidate, or an unforced one the settle window
          if (state == M_ESTIMATE && stopped) model_unverified = 1;
          if (state == M_FINISHED && !entry.forced && entry.clock - confirm_clock >= 1 &&
              entry.clock - confirm_clock <= 1024) begin
            model_unverified = 1;
          end
        end
        LOG_LOCK: begin
          if (state == M_FINISHED) begin
            expected_events.push_back('{"lock_lost", current});
          end else if (state == M_ESTIMATE) begin
            expected_events.push_back('{"delim_timeout", current});
            state = M_STOPPED;
          end
        end
        LOG_REACQUIRE: begin
          return_state = state;
          return_phase = phase;
          return_restart = restart;
          return_stopped = stopped;
          return_step_pending = step_pending;
          return_clock = entry.clock;
          return_closed = current + 1 >= scenario.window;
          state = M_ACQUIRE;
          restart = 1;
          pending.delete();
          stopped = 0;
          step_pending = 0;
          model_unverified = 0;
          if (current + 1 >= scenario.window) begin
            close_due = 1;
            state = M_STOPPED;
          end
        end
        default: ;
      endcase
    end
    if (close_due) expected_events.push_back('{"window_closed", current});
  endtask

  // Delimiter rule on the designed decisions, for the real unit
  typedef struct {
    int index;
    bit candidate;
    bit confirm;
    bit reject;
    int last_index;
  } delim_report_t;

  int pattern[DELIM_SYMBOLS] = '{-1, 1, -1, -1, 1, 1, 1, -1};

  function automatic void delimiter_rule(int values[$], ref delim_report_t reports[$]);
    bit pending = 0;
    longint candidate_metric = 0;
    int candidate_index = 0;
    reports.delete();
    for (int s = 0; s < values.size(); s++) begin
      longint metric = 0;
      longint reference = 0;
      bit candidate;
      delim_report_t report;
      if (s >= DELIM_SYMBOLS - 1) begin
        for (int i = 0; i < DELIM_SYMBOLS; i++) begin
          longint z = longint'(values[s-DELIM_SYMBOLS+1+i]);
          metric += pattern[i] * z;
          reference += (z < 0) ? -z : z;
        end
      end
      candidate = s >= DELIM_SYMBOLS - 1 && metric > 0 &&
          256 * metric >= longint'(DELIM_BETA) * reference;
      report = '{s, 0, 0, 0, candidate_index};
      if (pending && metric < candidate_metric) begin
        report.confirm = 1;
        reports.push_back(report);
        return;
      end
      report.reject = pending;
      pending = candidate;
      if (candidate) begin
        report.candidate  = 1;
        report.last_index = s;
        candidate_index   = s;
        candidate_metric  = metric;
      end
      reports.push_back(report);
    end
  endfunction

  // Compare the real unit's decisions with the rule, from each delimiter start
  int plain_rejects_real = 0;
  int replacements_real = 0;
  int delim_starts[$];

  always @(posedge clk) begin
    if (rst_n && use_real_delimiter && ctl_delim_start) begin
      delim_starts.push_back(int'(ctl_delim_start_frame));
    end
  end

  task automatic check_real_delimiter();
    delim_report_t reports[$];
    int segment = -1;
    int start = 0;
    int position = 0;
    delimiter_rule(scenario.decisions, reports);
    foreach (stimulus[index]) begin
      log_t entry = stimulus[index];
      if (entry.kind != LOG_DELIM) continue;

      // Follow restarts of the delimiter
      while (segment + 1 < delim_starts.size() && delim_starts[segment+1] <= entry.frame) begin
        segment++;
        start = delim_starts[segment];
        position = 0;
      end
      if (position >= reports.size()) begin
        errors++;
        failure = "real delimiter decided more frames than the rule";
        break;
      end
      if (entry.frame - start != reports[position].index ||
          entry.candidate != reports[position].candidate ||
          entry.confirm != reports[position].confirm || entry.reject != reports[position].reject ||
          ((entry.candidate || entry.confirm || entry.reject) &&
           entry.last_frame - start != reports[position].last_index)) begin
        errors++;
        failure = "real delimiter differs from the rule";
        $display(
            "[rxctrl_policy] %s decision %0d: cand %0b conf %0b rej %0b last %0d, rule %0b %0b %0b %0d",
            scenario.name, entry.frame - start, entry.candidate, entry.confirm, entry.reject,
            entry.last_frame - start, reports[position].candidate, reports[position].confirm,
            reports[position].reject, reports[position].last_index);
      end
      if (entry.reject && !entry.candidate) plain_rejects_real++;
      if (entry.reject && entry.candidate) replacements_real++;
      position++;
    end

    // The last accumulation runs to its confirmation
    if (position != reports.size()) begin
      errors++;
      failure = "real delimiter decision count differs from the rule";
      $display("[rxctrl_policy] %s: %0d decisions after the last start, rule %0d", scenario.name,
               position, reports.size());
    end
    $display("[rxctrl_policy] %s: %0d delimiter starts, last delimiter symbol at index %0d",
             scenario.name, delim_starts.size(), reports[$].last_index);
  endtask

  // Run one scenario from enable to disable
  int read_starts;
  int acq_starts;
  always @(posedge clk) begin
    if (rst_n && ctl_eng_read_start) read_starts++;
    if (rst_n && ctl_acq_start) acq_starts++;
  end

  task automatic run_scenario(scenario_t setting);
    scenario = setting;
    $display("[rxctrl_policy] scenario %s", setting.name);
    stimulus.delete();
    observed_events.delete();
    samples.delete();
    jump_frames.delete();
    skip_done.delete();
    repeat_done.delete();
    foreach (setting.skip_spots[index]) skip_done.push_back(1'b0);
    foreach (setting.repeat_spots[index]) repeat_done.push_back(1'b0);
    acq_due.delete();
    acq_frame_due.delete();
    delim_due.delete();
    delim_frame_due.delete();
    record_due.delete();
    record_frame_due.delete();
    lock_due.delete();
    streamed_count = 0;
    reacquire_request = 1'b0;
    reacquire_done = 1'b0;
    return_placed = -1;
    delim_reject_seen = 0;
    delim_stub_starts = 0;
    delim_pending = 0;
    engine_frame = -1;
    last_engine_label_frame = -1;
    read_starts = 0;
    acq_starts = 0;
    use_real_delimiter = setting.real_delimiter;
    delim_starts.delete();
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
    if (acq_starts != 1) begin
      errors++;
      failure = "detector start not pulsed once per enable";
    end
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
    if (ctl_result_unverified != model_unverified) begin
      errors++;
      failure = "notch unverified mark differs from the model";
      $display("[rxctrl_policy] %s: unverified mark %0b, model %0b", setting.name,
               ctl_result_unverified, model_unverified);
    end
    if (setting.real_delimiter) check_real_delimiter();
    $display(
        "[rxctrl_policy] %s: %0d policies, %0d events, %0d dead frames, F %0d, mark %0b, %0d errors so far",
        setting.name, policies_checked, expected_events.size(), dead.size(), model_frames,
        model_unverified, errors);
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
    setting.reacquire_frame = -1;
    setting.reacquire_lead = -1;
    setting.real_delimiter = 0;
    setting.frames = 45;
    return setting;
  endfunction

  // Designed decisions for the real delimiter, in units of 2000
  function automatic void add_values(ref int values[$], input int steps[$]);
    foreach (steps[index]) values.push_back(steps[index] * 2000);
  endfunction

  function automatic scenario_t real_scenario(string name, int lead[$], int extra[$]);
    scenario_t setting = base_scenario(name);
    setting.real_delimiter = 1;
    setting.frames = 70;
    for (int index = 0; index < 10; index++) setting.decisions.push_back(2000);
    add_values(setting.decisions, lead);
    for (int index = 0; index < extra.size(); index++) setting.decisions.push_back(2000);
    foreach (pattern[index]) setting.decisions.push_back(pattern[index] * 2000);
    add_values(setting.decisions, '{0, 0, 0, 0, 0, 0});
    return setting;
  endfunction

  initial begin
    scenario_t setting;
    int ten[$];
    int none[$];
    cfg = '0;
    cfg.code_len = 7'(CODE_LEN);
    cfg.p_ref = 10'(P_REF);
    cfg.delim_shift = 5'(DELIM_SHIFT);
    cfg.delim_beta = 8'(DELIM_BETA);
    seq_rx_enable = 1'b0;
    seq_rx_reacquire = 1'b0;
    seq_ctl_read_request = 1'b0;
    agc_ctl_step = 1'b0;
    agc_ctl_forced = 1'b0;
    trk_ctl_lock_lost = 1'b0;
    front_ctl_label = '0;
    front_ctl_sample_valid = '1;
    eng_ctl_frame_start = 1'b0;
    eng_ctl_frame = '0;
    acq_ctl_done = 1'b0;
    acq_ctl_result = '0;
    stub_decision = 1'b0;
    stub_decision_frame = '0;
    stub_event = '0;
    eng_delim_ref = '0;
    use_real_delimiter = 0;
    front_running = 1'b0;
    reacquire_request = 1'b0;
    for (int index = 0; index < ENGINE_LAG; index++) delay_line[index] = '0;
    for (int index = 0; index < 10; index++) ten.push_back(1);

    $display("[rxctrl_policy] reset");
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    setting = base_scenario("clean");
    run_scenario(setting);

    // Bad samples early in a frame spoil the end of the frame before it
    setting = base_scenario("invalid_in_block");
    setting.invalid_spots = '{'{2, 100}, '{9, 100}, '{10, 100}};
    setting.detect_from_stream = 1;
    run_scenario(setting);

    setting = base_scenario("invalid_streamed_frame");
    setting.block = 3;
    setting.invalid_spots = '{'{3, 100}};
    setting.detect_from_stream = 1;
    run_scenario(setting);

    // Window boundary at 8(L - 1) samples, moved by a slip earlier in the frame
    setting = base_scenario("window_boundary");
    setting.block = 2;
    setting.detect_from_stream = 0;
    setting.frames = 30;
    setting.invalid_spots = '{
        '{3, WINDOW_SPAN - 1},
        '{7, WINDOW_SPAN},
        '{11, WINDOW_SPAN},
        '{15, WINDOW_SPAN - 1},
        '{19, WINDOW_SPAN + 1},
        '{23, TAPS - 1}
    };
    setting.skip_spots = '{'{11, 50}, '{19, 60}, '{19, 80}};
    setting.repeat_spots = '{'{15, 40}};
    run_scenario(setting);

    setting = base_scenario("gain_step_in_estimate");
    setting.step_frames = '{20, 21, 26};
    setting.candidate_index = 14;
    setting.frames = 50;
    run_scenario(setting);

    setting = base_scenario("reject_and_resume");
    setting.delim_mode = 1;
    run_scenario(setting);

    // A forced step while a chain of candidates holds the estimator, then the rejection
    foreach (PendingStepFrames[index]) begin
      setting = base_scenario($sformatf("step_while_pending_%0d", PendingStepFrames[index]));
      setting.delim_mode = 3;
      setting.step_frames = '{PendingStepFrames[index]};
      run_scenario(setting);
    end

    // Notch restart requests around the stop, and a loss of lock after the confirmation
    setting = base_scenario("notch_request_in_estimate");
    setting.notch_frames = '{20};
    setting.frames = 50;
    run_scenario(setting);

    setting = base_scenario("notch_request_after_confirm");
    setting.notch_frames = '{28, 36};
    run_scenario(setting);

    setting = base_scenario("notch_request_past_settle_window");
    setting.notch_frames = '{40};
    run_scenario(setting);

    foreach (LatePendingFrames[index]) begin
      setting =
          base_scenario($sformatf("notch_request_while_pending_%0d", LatePendingFrames[index]));
      setting.delim_mode = 3;
      setting.notch_frames = '{LatePendingFrames[index]};
      run_scenario(setting);
    end

    // A forced step while the confirmed candidate was pending
    for (int frame = 22; frame <= 27; frame++) begin
      setting = base_scenario($sformatf("forced_step_at_candidate_%0d", frame));
      setting.step_frames = '{frame};
      run_scenario(setting);
    end
    for (int frame = 26; frame <= 27; frame++) begin
      setting = base_scenario($sformatf("forced_step_before_confirm_%0d", frame));
      setting.delim_mode = 3;
      setting.step_frames = '{frame};
      run_scenario(setting);
    end

    setting = base_scenario("lock_lost_after_confirm");
    setting.lock_frames = '{5, 34, 40};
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

    // A timed-out estimate, then a candidate on the last allowed frame after reacquisition
    setting = base_scenario("timeout_then_candidate_at_limit");
    setting.limit_mode = 3;
    setting.reacquire_after_timeout = 1;
    setting.frames = 60;
    run_scenario(setting);

    // Returns whose next frame starts in the clock of seq_rx_reacquire, one clock or two later
    for (int lead = 0; lead <= 2; lead++) begin
      setting = base_scenario($sformatf("return_after_timeout_lead_%0d", lead));
      setting.limit_mode = 2;
      setting.reacquire_after_timeout = 1;
      setting.reacquire_lead = lead;
      setting.window = 30;
      setting.frames = 50;
      run_scenario(setting);
    end

    setting = base_scenario("return_from_estimate_lead_1");
    setting.reacquire_frame = 18;
    setting.reacquire_lead = 1;
    setting.frames = 60;
    run_scenario(setting);

    setting = base_scenario("return_after_confirm_lead_1");
    setting.reacquire_frame = 30;
    setting.reacquire_lead = 1;
    setting.frames = 70;
    run_scenario(setting);

    setting = base_scenario("return_in_acquisition_lead_1");
    setting.detect_from_stream = 0;
    setting.reacquire_frame = 5;
    setting.reacquire_lead = 1;
    setting.frames = 20;
    run_scenario(setting);

    // RF settle after the receive-start gain load makes frame 0 dead
    setting = base_scenario("settle_at_enable");
    for (int tap = 18; tap < 18 + 3 * 64; tap++) setting.invalid_spots.push_back('{0, tap});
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
    setting.invalid_spots = '{'{4, 100}};
    run_scenario(setting);

    // The real delimiter unit decides
    setting = real_scenario("real_delimiter_clean", none, '{1, 1});
    run_scenario(setting);

    setting = real_scenario("real_delimiter_reject_and_resume", '{4, 6, -2, -6}, ten);
    run_scenario(setting);

    setting = real_scenario("real_delimiter_replace", '{0, 0, -6}, ten);
    run_scenario(setting);

    setting = real_scenario("real_delimiter_gain_step", '{4, 6, -2, -6}, ten);
    setting.step_frames = '{24};
    setting.frames = 80;
    run_scenario(setting);

    $display("[rxctrl_policy] %0d plain rejects and %0d replacements from the real delimiter",
             plain_rejects_real, replacements_real);
    if (plain_rejects_real == 0 || replacements_real == 0) begin
      errors++;
      failure = "the real delimiter gave no plain reject or no replacement";
    end
    $display("[rxctrl_policy] %0d clocks with ctl_agc_stopped before a confirmation",
             stopped_early);
    if (stopped_early != 0) begin
      errors++;
      failure = "ctl_agc_stopped high while a candidate was pending";
    end
    if (errors == 0) begin
      $display("TEST PASSED rxctrl_policy");
      $finish;
    end else begin
      $display("TEST FAILED rxctrl_policy: %s (%0d errors)", failure, errors);
      $fatal(1, "rxctrl_policy failed");
    end
  end

endmodule
