// Receive chain model

typedef enum int {
  RX_ACQUIRE,
  RX_SETTLE,
  RX_ESTIMATE,
  RX_HEADER,
  RX_DONE
} mnr_model_rx_phase_e;

typedef enum int {
  TAP_SAMPLE,
  TAP_SKIP,
  TAP_REPEAT,
  TAP_INVALID
} mnr_model_tap_kind_e;

typedef enum int {
  EST_IDLE,
  EST_WRITE,
  EST_ADD
} mnr_model_est_mode_e;

// Pipeline latencies in clocks
localparam int MODEL_FRONT_LATENCY = 23;
localparam int MODEL_LOAD_CLOCKS = 5;
localparam int MODEL_CORR_EXTRA = 5;
localparam int MODEL_STREAM_STAGE = 5;
localparam int MODEL_RECORD_CLOCKS = 5 + 13 + 2;
localparam int MODEL_FRAMES_MAX = 8191;
localparam int MODEL_DETECT_LATENCY = 28;
localparam int MODEL_LOOP_CLOCKS = 64;
localparam int MODEL_ENGINE_RECORD = 6;
localparam int MODEL_DELIM_EVENT = 13;
localparam int MODEL_STS_RECORD = 5;
localparam int MODEL_DATA_RECORD = 24;
localparam int MODEL_LOCK_REACQUIRE = 4;
localparam int MODEL_RETURN_POLICY = 3;
localparam longint MODEL_OPEN_END = 64'h7FFF_FFFF_FFFF_FFFF;
localparam int MODEL_MARK_AFTER_CONFIRM = 1024;

class mnr_model_rx;

  int detect_latency_clocks;

  mnr_model_frame frame;
  mnr_cfg_t cfg;
  int taps;
  int insert_group;
  mnr_model_conditioner conditioners[NUM_ANTENNAS];
  mnr_model_derotator derotator;
  mnr_model_labeller labeller;
  mnr_model_correlator correlator;
  mnr_model_engine engines[NUM_ANTENNAS];
  mnr_model_detector detector;
  mnr_model_delimiter delimiter;
  mnr_model_first_path first_path;
  mnr_model_track track;
  bit track_trace;
  longint loop_clocks[$];
  logic signed [31:0] loop_carrier[$];
  logic signed [31:0] loop_clock[$];
  string loop_kind[$];

  // Offsets that the testbench adds to every acquisition rate load
  int carrier_offset;
  int clock_offset;

  // Clocks from the lane that closes a data span to its record on a steady stream. A record whose
  // RAKE start waits for the weight load comes later, which the model does not follow, so a
  // plusarg can move it for diagnosis.
  int data_record_clocks;
  mnr_model_header header;
  mnr_model_sts sts;
  mnr_model_rx_result result;

  mnr_model_rx_phase_e phase;
  int clock_index;
  int newest_frame;
  bit frame_open;
  int current_frame;
  bit current_dead;
  bit previous_dead;

  // Acquisition state
  int block_size;
  int acq_phase;
  bit store_next;
  mnr_model_acq_mode_e acq_mode;
  bit streamed;
  bit stream_open;
  int close_clock;

  // Refusal of the acquired pulse grid, from a load until a decision finds the grid empty or a
  // loss of lock before the confirmation
  bit refusing;

  // Frame in progress when a header error returned to acquisition, which acquisition leaves out
  int skipped_frame;

  // Positions of the frame in progress behind the delimiter, kept for a return that stores it
  int frame_first_input;
  int header_taps[$];
  mnr_model_tap_kind_e header_kinds[$];
  mnr_iq15_t header_y[$][NUM_ANTENNAS];

  // Arming decision, loaded by the next decision unless that one detects on its own
  bit armed;
  int armed_frame;
  longint armed_peak;
  int armed_peak_tap;
  longint armed_total;
  int armed_angle;
  mnr_model_complex_t armed_sum;
  mnr_model_complex_t armed_tap_sum;
  logic signed [31:0] armed_carrier_rate;
  logic signed [31:0] armed_clock_rate;
  int armed_jump_offset;

  // Scheduled rate load and jump
  bit update_pending;
  int update_clock;

  // Estimator state
  mnr_model_est_mode_e est_mode;
  mnr_iq15_t ref_y[NUM_ANTENNAS][3];
  bit ref_seen[3];
  int ref_clock;
  bit record_taken;
  mnr_model_delim_e record_state;

  // Loss of lock waiting for the frame in which acquisition starts again
  bit lock_pending;
  longint lock_clock;
  longint lock_decision_clock;

  // Loss of lock after the confirmation, reported to the receive controller in lock_after_clock
  bit lock_after_pending;
  longint lock_after_clock;
  bit lock_wait_timestamp;

  // Notch restart requests, estimator writing frames and pending candidates, by receive clock
  longint notch_request_clocks[$];
  longint write_clocks[$];
  longint pending_from[$];
  longint pending_to[$];
  int position_clock;

  // Reference-tap sums of the sequence blocks
  mnr_model_complex_t sequence_ref[NUM_ANTENNAS][3];
  int sequence_block;

  function new(mnr_model_frame frame);
    this.frame = frame;
    cfg = frame.cfg;
    taps = frame.symbol_samples();
    insert_group = (SAMPLES_PER_ELEMENT * (frame.code_len() - 1) + NUM_LANES - 1) / NUM_LANES;
    detect_latency_clocks = MODEL_DETECT_LATENCY;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      conditioners[a] = new(cfg);
      engines[a] = new(frame.code_len());
    end
    derotator = new(cfg.carrier_rate);
    labeller = new(frame.code_len(), cfg.clock_rate);
    correlator = new(frame.code);
    detector = new();
    delimiter = new(cfg);
    first_path = new();
    track = new();
    track_trace = $test$plusargs("track_trace");
    carrier_offset = 0;
    clock_offset = 0;
    void'($value$plusargs("acq_carrier_offset=%d", carrier_offset));
    void'($value$plusargs("acq_clock_offset=%d", clock_offset));
    data_record_clocks = MODEL_DATA_RECORD;
    void'($value$plusargs("model_data_record=%d", data_record_clocks));
    labeller.reference_tap = int'(cfg.p_ref);
    header = new();
    sts = new(frame);
    result = new();
    phase = RX_ACQUIRE;
    clock_index = 0;
    newest_frame = 0;
    frame_open = 0;
    current_dead = 0;
    previous_dead = 0;
    block_size = (cfg.acq_block == 0) ? 1 : int'(cfg.acq_block);
    acq_phase = 0;
    store_next = 1;
    streamed = 0;
    armed = 0;
    refusing = 0;
    skipped_frame = -1;
    update_pending = 0;
    est_mode = EST_IDLE;
    sequence_block = 0;
    lock_pending = 0;
    lock_after_pending = 0;
    lock_wait_timestamp = 0;
    foreach (sequence_ref[a, d]) sequence_ref[a][d] = '0;
  endfunction

  function bit finished();
    return phase == RX_DONE;
  endfunction

  // gain_step marks the clock whose samples are the first taken at a new gain, and
  // notch_request the ADC port clock in which a notch requests a restart
  function void push_clock(mnr_model_adc_clock_t adc, bit valid = 1, bit gain_step = 0,
                           bit notch_request = 0);
    mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] conditioned;
    mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] derotated;
    mnr_model_label_t labels[NUM_LANES];

    // Load the acquired rates and the jump
    if (update_pending && clock_index == update_clock) begin
      result.carrier_rate += 32'(carrier_offset);
      result.clock_rate += 32'(clock_offset);
      derotator.rate = result.carrier_rate;
      labeller.rate  = result.clock_rate;
      labeller.request_jump(result.jump_offset);
      update_pending = 0;
      track.start(derotator.rate, labeller.rate);
      loop_clocks.delete();
      loop_carrier.delete();
      loop_clock.delete();
      loop_kind.delete();
      result.note_load(clock_index - MODEL_LOAD_CLOCKS, derotator.rate, labeller.rate,
                       "acquisition");
    end

    // Load the loop rates that fall due
    while (loop_clocks.size() != 0 && loop_clocks[0] <= longint'(clock_index)) begin
      derotator.rate = loop_carrier[0];
      labeller.rate  = loop_clock[0];
      result.note_load(loop_clocks[0] - MODEL_LOAD_CLOCKS, loop_carrier[0], loop_clock[0],
                       loop_kind[0]);
      void'(loop_clocks.pop_front());
      void'(loop_carrier.pop_front());
      void'(loop_clock.pop_front());
      void'(loop_kind.pop_front());
    end

    // Condition, derotate and label
    for (int a = 0; a < NUM_ANTENNAS; a++) conditioned[a] = conditioners[a].run(adc.sample[a]);
    derotated = derotator.run(conditioned);
    labeller.run(adc.time_base, labels);
    newest_frame = labels[NUM_LANES-1].frame;
    if (labels[0].jump) begin
      result.jump_frame = labels[0].frame;
      result.estimate_first = labels[0].frame + 2;
    end

    // Count a gain step that reaches the correlator input during the accumulation
    if (gain_step && (phase == RX_SETTLE || phase == RX_ESTIMATE) && result.estimate_first >= 0 &&
        labels[0].frame >= result.estimate_first && !delimiter.pending && !result.confirmed)
      result.agc_restarts++;

    // End the header on a loss after the delimiter, one clock after its report
    if (lock_after_pending && longint'(clock_index) > lock_after_clock) end_on_lock_loss();

    // Demodulate the header from the front samples
    if (phase == RX_HEADER) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        mnr_iq8_t x[NUM_ANTENNAS];
        for (int a = 0; a < NUM_ANTENNAS; a++) x[a] = derotated[a][l];
        sequence_reference(labels[l], x, valid);
        sts.push(labels[l], x, valid);
        header.push(labels[l], x, valid);
        if (header.span_closed) data_record();
      end
      if (sts.complete && sts.armed) finish_sequence();
      if (header.complete) finish_header();
    end

    // Correlate and accumulate
    for (int l = 0; l < NUM_LANES; l++) begin
      mnr_model_sample_t sample;
      mnr_model_corr_t   out;
      sample.label = labels[l];
      sample.label.valid = valid;
      sample.input_clock = clock_index;
      for (int a = 0; a < NUM_ANTENNAS; a++) sample.x[a] = derotated[a][l];
      if (correlator.push(sample, clock_index, out) && phase != RX_DONE) process(out);
    end

    // Mark the frame for a notch request that H or its stopped estimate saw
    if (notch_request) begin
      notch_request_clocks.push_back(longint'(clock_index));
      result.notch_requests++;
    end
    if (notch_request_clocks.size() != 0 && result.confirmed) mark_notch_requests();

    result.loop_updates = track.updates;
    result.skips = labeller.skips;
    result.repeats = labeller.repeats;
    clock_index++;
  endfunction

  function void process(mnr_model_corr_t out);
    mnr_iq15_t none[NUM_ANTENNAS];
    mnr_iq15_t y[NUM_ANTENNAS];
    mnr_model_tap_kind_e kind;
    foreach (none[a]) none[a] = '0;
    foreach (y[a]) y[a] = out.y[a];
    if (out.label.skip)
      position(out.label.skip_frame, out.label.skip_tap, TAP_SKIP, none, out.input_clock);
    if (out.label.repeat_tap) kind = TAP_REPEAT;
    else if (!out.valid) kind = TAP_INVALID;
    else kind = TAP_SAMPLE;
    position(out.label.frame, out.label.tap, kind, y, out.input_clock);

    // Mark the frame dead
    if (!out.valid || out.label.jump) current_dead = 1;
  endfunction

  // One engine position in arrival order
  function void position(int frame_number, int tap, mnr_model_tap_kind_e kind,
                         mnr_iq15_t y[NUM_ANTENNAS], int input_clock);
    if (frame_open && frame_number != current_frame) end_frame(current_frame);

    // Follow the frames and their shift behind the delimiter too, for a return after the header
    if (phase == RX_HEADER) begin
      if (frame_number != current_frame) begin
        position_clock = input_clock;
        start_frame(frame_number);
      end
      if (kind == TAP_SAMPLE) foreach (engines[a]) engines[a].observe(y[a], int'(cfg.acq_shift));
      header_taps.push_back(tap);
      header_kinds.push_back(kind);
      header_y.push_back(y);
      return;
    end

    // Restart acquisition at the first frame that starts after a loss of lock has been reported
    if (frame_open && frame_number != current_frame && lock_pending &&
        longint'(input_clock + insert_group + MODEL_CORR_EXTRA) >= lock_clock + MODEL_LOCK_REACQUIRE) begin
      lock_pending = 0;
      return_to_acquisition(lock_decision_clock);
      if (phase >= RX_HEADER) return;
    end
    position_clock = input_clock;
    if (!frame_open || frame_number != current_frame) start_frame(frame_number);

    // Gather the next frame shift in every mode
    if (kind == TAP_SAMPLE) foreach (engines[a]) engines[a].observe(y[a], int'(cfg.acq_shift));
    if (phase == RX_ACQUIRE && frame_number == skipped_frame) return;
    if (phase == RX_ACQUIRE) acquire(tap, kind, y, input_clock);
    else if (phase == RX_ESTIMATE) estimate(tap, kind, y, input_clock);
  endfunction

  function void start_frame(int frame_number);
    foreach (engines[a]) engines[a].start_frame();
    previous_dead = frame_open && current_dead;
    if (frame_open) result.dead_frames[current_frame] = current_dead;
    frame_open = 1;
    current_frame = frame_number;
    current_dead = 0;
    frame_first_input = position_clock;
    header_taps.delete();
    header_kinds.delete();
    header_y.delete();

    // Close the window once no decision is open and nothing is armed
    if (phase == RX_ACQUIRE && frame_number >= int'(cfg.rx_window) && !armed) begin
      result.receive_timeout = 1;
      phase = RX_DONE;
      return;
    end

    if (phase == RX_ACQUIRE) pick_block_phase(frame_number);

    if (phase == RX_SETTLE && result.estimate_first >= 0 && frame_number >= result.estimate_first)
      phase = RX_ESTIMATE;

    // Pick the estimator mode and count F
    if (phase == RX_ESTIMATE) begin
      if (delimiter.pending) est_mode = EST_IDLE;
      else if (frame_number == result.estimate_first || previous_dead) est_mode = EST_WRITE;
      else est_mode = EST_ADD;
      if (est_mode == EST_WRITE) begin
        result.frames = 1;
        write_clocks.push_back(longint'(position_clock));
        delimiter.restart(frame_number);
      end else if (est_mode == EST_ADD) begin
        if (result.frames < MODEL_FRAMES_MAX) result.frames++;
      end
      foreach (ref_y[a, n]) ref_y[a][n] = '0;
      foreach (ref_seen[n]) ref_seen[n] = 0;
      record_taken = 0;
    end
  endfunction

  // Pick the block phase
  function void pick_block_phase(int frame_number);
    if (store_next || previous_dead) acq_phase = 0;
    else if (acq_phase == block_size) acq_phase = 1;
    else acq_phase++;
    store_next = 0;
    acq_mode = (acq_phase == 0) ? ACQ_WRITE_ZERO : (acq_phase == 1) ? ACQ_WRITE_FIRST : ACQ_ADD;
    streamed = (acq_phase == block_size) || (armed && acq_phase == 2);
    result.acq_phases[frame_number] = acq_phase;
    stream_open = 0;
    armed_tap_sum = '0;
    if (streamed) detector.open();
  endfunction

  function void acquire(int tap, mnr_model_tap_kind_e kind, mnr_iq15_t y[NUM_ANTENNAS],
                        int input_clock);
    bit write = (acq_mode != ACQ_ADD);
    mnr_model_complex_t d;
    if (kind == TAP_REPEAT) return;
    if (kind != TAP_SAMPLE) begin
      if (write) foreach (engines[a]) engines[a].clear(tap);
      return;
    end
    foreach (engines[a]) engines[a].acquire(tap, y[a], int'(cfg.acq_shift), acq_mode);

    // Stream D of both antennas
    if (!streamed) return;
    if (!stream_open && tap > 1) return;
    stream_open = 1;
    d.i = engines[0].d(tap).i + engines[1].d(tap).i;
    d.q = engines[0].d(tap).q + engines[1].d(tap).q;
    detector.add(tap, d);
    if (armed && tap == armed_peak_tap) armed_tap_sum = d;
    close_clock = input_clock;
  endfunction

  function void estimate(int tap, mnr_model_tap_kind_e kind, mnr_iq15_t y[NUM_ANTENNAS],
                         int input_clock);
    int offset = ((tap - int'(cfg.p_ref) + 1) % taps + taps) % taps;
    if (kind == TAP_REPEAT) return;
    if (est_mode == EST_WRITE || est_mode == EST_ADD) begin
      if (kind == TAP_SAMPLE)
        foreach (engines[a]) engines[a].estimate(tap, y[a], est_mode == EST_WRITE);
      else if (est_mode == EST_WRITE) foreach (engines[a]) engines[a].clear(tap);
    end

    // Collect the reference taps and take the record after the last of them
    if (offset < 3) begin
      ref_seen[offset] = 1;
      ref_clock = input_clock;
      if (kind == TAP_SAMPLE) foreach (engines[a]) ref_y[a][offset] = y[a];
      if (ref_seen[0] && ref_seen[1] && ref_seen[2] && !record_taken) take_record(current_frame);
    end
  endfunction

  function void end_frame(int frame_number);
    if (phase == RX_ACQUIRE) end_acquisition_frame(frame_number);
    else if (phase == RX_ESTIMATE) end_estimator_frame(frame_number);
  endfunction

  function void end_acquisition_frame(int frame_number);
    bit accepted;
    longint armed_magnitude = mnr_model_math::magnitude(armed_tap_sum.i, armed_tap_sum.q);
    if (!streamed || !stream_open) return;

    // Decide against the rate the derotator runs at, which the loops may have set
    detector.decide(cfg, derotator.rate);
    result.decisions_made++;

    // End the refusal once the refused taps hold less than half of Z, and judge this decision free
    if (refusing && 2 * detector.refused_total < detector.total) begin
      refusing = 0;
      result.refusal_ends++;
    end
    accepted = detector.detect && !current_dead && !refused(detector.jump_offset);

    // Arm on a first detection and load nothing yet
    if (!armed) begin
      if (!accepted) return;
      armed = 1;
      armed_frame = frame_number;
      armed_peak = detector.peak;
      armed_peak_tap = detector.peak_tap;
      armed_total = detector.total;
      armed_angle = detector.angle;
      armed_sum = detector.sum;
      armed_carrier_rate = detector.carrier_rate;
      armed_clock_rate = detector.clock_rate;
      armed_jump_offset = detector.jump_offset;
      result.armings++;
      return;
    end

    // Load on the confirming decision, from itself or from the arming one
    armed = 0;
    result.detected = 1;
    result.detections++;
    result.detect_frame  = frame_number;
    result.armed_frame   = armed_frame;
    result.confirmed_own = accepted;
    if (accepted && near_armed(detector.peak_tap)) joint_angle(detector.sum);
    else if (accepted && paired_armed(detector.peak_tap) && 4 * armed_magnitude >= detector.peak)
      joint_angle(armed_tap_sum);
    if (accepted) begin
      result.acq_peak = detector.peak;
      result.acq_peak_tap = detector.peak_tap;
      result.acq_total = detector.total;
      result.acq_angle = detector.angle;
      result.carrier_rate = detector.carrier_rate;
      result.clock_rate = detector.clock_rate;
      result.jump_offset = detector.jump_offset;
    end else begin
      result.acq_peak = armed_peak;
      result.acq_peak_tap = armed_peak_tap;
      result.acq_total = armed_total;
      result.acq_angle = armed_angle;
      result.carrier_rate = armed_carrier_rate;
      result.clock_rate = armed_clock_rate;
      result.jump_offset = armed_jump_offset;
    end
    result.estimate_first = -1;
    refusing = 1;
    update_pending = 1;
    update_clock = close_clock + insert_group + MODEL_CORR_EXTRA + MODEL_STREAM_STAGE +
        detect_latency_clocks + MODEL_LOAD_CLOCKS;
    result.load_clock = update_clock;
    phase = RX_SETTLE;
  endfunction

  function bit near_armed(int tap);
    int distance = ((tap - armed_peak_tap) % taps + taps) % taps;
    return distance <= 1 || distance == taps - 1;
  endfunction

  // A peak two to four taps from the armed one may lie on the other path of a pair
  function bit paired_armed(int tap);
    int distance = ((tap - armed_peak_tap) % taps + taps) % taps;
    return (distance >= 2 && distance <= 4) || (distance >= taps - 4 && distance <= taps - 2);
  endfunction

  // Take the angle of both decisions' D together, so that a whole first block keeps its products.
  // Away from the arming tap, the confirming frame's D at that tap stands in for its own peak.
  function void joint_angle(mnr_model_complex_t confirming);
    mnr_model_complex_t combined;
    combined.i = (armed_sum.i + confirming.i) >>> 1;
    combined.q = (armed_sum.q + confirming.q) >>> 1;
    detector.angle = mnr_model_math::cordic_angle(combined.i, combined.q, MODEL_ACQ_CORDIC_WIDTH);
    mnr_model_detector::rates(int'(cfg.code_len), derotator.rate, detector.angle, cfg.clock_ratio,
                              detector.carrier_rate, detector.clock_rate);
    result.joint_angle = 1;
  endfunction

  // Refuse a later peak on the pulse grid through P_REF, which is the frame already acquired
  function bit refused(int jump_offset);
    int grid = jump_offset % SAMPLES_PER_ELEMENT;
    return refusing && (grid <= 1 || grid == SAMPLES_PER_ELEMENT - 1);
  endfunction

  // Queue the loop rates presented to the front in a given clock
  function void schedule_loop(longint clock, string kind);
    if (clock + MODEL_LOAD_CLOCKS <= longint'(clock_index))
      $error(
          "loop load for clock %0d computed in clock %0d", clock + MODEL_LOAD_CLOCKS, clock_index
      );
    loop_clocks.push_back(clock + MODEL_LOAD_CLOCKS);
    loop_carrier.push_back(track.carrier_rate);
    loop_clock.push_back(track.clock_rate);
    loop_kind.push_back(kind);
  endfunction

  // Drop the loads not yet presented when a loop event comes
  function void drop_loads(longint event_clock);
    while (loop_clocks.size() != 0 && loop_clocks[$] - MODEL_LOAD_CLOCKS > event_clock) begin
      void'(loop_clocks.pop_back());
      void'(loop_carrier.pop_back());
      void'(loop_clock.pop_back());
      void'(loop_kind.pop_back());
    end
  endfunction

  // Decide a frame once its record has been taken
  function void end_estimator_frame(int frame_number);
    int since_detect = frame_number - result.detect_frame;
    if (!record_taken) return;
    if (record_state == DELIM_CONFIRM) begin
      finish(delimiter.last_frame);
      return;
    end
    if (record_state == DELIM_CANDIDATE || record_state == DELIM_REPLACE) return;
    if (since_detect >= int'(cfg.rx_delim_limit)) delimiter_timeout();
  endfunction

  // Run the loops and the delimiter on the engine's record, in its own clock
  function void take_record(int frame_number);
    mnr_model_complex_t h[NUM_ANTENNAS][3];
    mnr_model_complex_t y[NUM_ANTENNAS][3];
    longint record_clock;
    longint event_clock;
    mnr_model_delim_e state;
    longint z;
    bit proposed = 0;
    bit timeout;
    int since_detect = frame_number - result.detect_frame;
    bit allowed = (since_detect <= int'(cfg.rx_delim_limit));

    record_taken = 1;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int n = 0; n < 3; n++) begin
        h[a][n]   = engines[a].h((int'(cfg.p_ref) - 1 + n + taps) % taps);
        y[a][n].i = ref_y[a][n].i;
        y[a][n].q = ref_y[a][n].q;
      end
    end
    record_clock = longint'(ref_clock) + insert_group + MODEL_CORR_EXTRA + MODEL_ENGINE_RECORD;
    event_clock  = record_clock + MODEL_DELIM_EVENT;

    // Update the phase sums, then propose both loops' update
    if (est_mode != EST_IDLE) begin
      longint phase = labeller.reference_at(frame_number);
      track.add(frame_number, phase, est_mode == EST_WRITE, h);
      if (track.state == LOOP_TRACK && cfg.track_enable) begin
        track.update(y, h, phase, cfg, frame.code_len());
        proposed = 1;
      end
    end
    z = delimiter.decision(ref_y, h);
    state = delimiter.step(frame_number, z, h, allowed);
    result.decisions = delimiter.decisions;
    result.metrics = delimiter.metrics;
    result.references = delimiter.references;
    if (state == DELIM_CANDIDATE || state == DELIM_REPLACE) result.candidates++;
    if (state == DELIM_REJECT) result.rejects++;

    // Note when a candidate becomes pending and when it is rejected or confirmed
    if (state == DELIM_CANDIDATE) begin
      result.candidate_clock = event_clock;
      pending_from.push_back(event_clock);
      pending_to.push_back(MODEL_OPEN_END);
    end
    if (state == DELIM_REJECT && pending_to.size() != 0) pending_to[$] = event_clock;
    if (state == DELIM_CONFIRM) begin
      result.confirm_clock = event_clock;
      if (pending_to.size() != 0) pending_to[$] = event_clock + MODEL_MARK_AFTER_CONFIRM;
    end

    // Load the update 64 clocks after the record unless an event drops it first
    if (track_trace)
      $display(
          "[model] frame %0d record %0d: %s",
          frame_number,
          record_clock,
          track.errors_text(
              proposed
          )
      );
    // A decision at the delimiter limit raises delim_timeout, which drops the update in flight
    timeout = (state == DELIM_NONE || state == DELIM_REJECT) &&
        since_detect >= int'(cfg.rx_delim_limit);

    // Keep the decision sign only of a record whose update stands, which also decides the loss
    if (state == DELIM_NONE && !timeout && proposed) track.note_record();
    if (state == DELIM_NONE && !timeout) begin
      if (proposed && track.lock_lost()) begin
        lose_lock(record_clock);
      end else if (proposed) begin
        track.commit();
        schedule_loop(record_clock + MODEL_LOOP_CLOCKS, "preamble");
        if (track_trace) $display("[model] %s", track.rates_text());
      end
    end else begin
      drop_loads(event_clock);
    end

    // Hold the loops from a candidate
    if ((state == DELIM_CANDIDATE || state == DELIM_REPLACE) &&
        (track.state == LOOP_TRACK || track.state == LOOP_HOLD)) begin
      track.hold();
      if (cfg.track_enable) schedule_loop(event_clock + 1, "hold");
    end
    if (state == DELIM_REJECT && track.state == LOOP_HOLD) track.state = LOOP_TRACK;
    if (timeout) track.state = LOOP_OFF;
    if (state == DELIM_CONFIRM) begin
      if (track.state != LOOP_OFF) track.state = (cfg.sts_pulses != 0) ? LOOP_SEQUENCE : LOOP_DATA;
      track.tracking_flags.delete();
      track.clear_wraps();
      result.clock_integral = track.loop_clock_rate();
    end
    record_state = state;
  endfunction

  // A notch request marks the frame when its first sample reaches the correlator input from the
  // candidate event to the rejection event, or up to 1,024 clocks after the confirmation event,
  // unless a writing frame starts after it and before the confirmation.
  function void mark_notch_requests();
    result.notch_marks = 0;
    foreach (notch_request_clocks[index]) begin
      longint request = notch_request_clocks[index];
      bit pending = 0;
      bit rewritten = 0;
      foreach (pending_from[run])
      if (request >= pending_from[run] && request <= pending_to[run]) pending = 1;
      foreach (write_clocks[write])
      if (write_clocks[write] > request && write_clocks[write] < result.confirm_clock)
        rewritten = 1;
      if (pending && !rewritten) result.notch_marks++;
    end
    result.unverified = result.notch_marks != 0;
  endfunction

  // Sum the sequence samples at the reference taps and update the carrier loop once a block
  function void sequence_reference(mnr_model_label_t label, mnr_iq8_t x[NUM_ANTENNAS], bit valid);
    longint block_positions = longint'(STS_PULSE_SPACING) * STS_PULSES_PER_BLOCK;
    longint last_position = block_positions * (sequence_block + 1) - STS_PULSE_SPACING +
        longint'(cfg.sts_offset) + 1;
    longint k;
    bit placed = 0;
    if (!sts.armed || sequence_block >= sts.pulses / STS_PULSES_PER_BLOCK) return;

    // Note a skipped reference tap as placed
    if (label.skip && sts.position(label.skip_frame, label.skip_tap) == last_position) placed = 1;

    // Add a usable sample on a reference tap
    if (!label.repeat_tap) begin
      k = sts.position(label.frame, label.tap);
      if (k >= 0 && k < longint'(STS_PULSE_SPACING) * sts.pulses) begin
        int pulse = int'(k / STS_PULSE_SPACING);
        int d = int'(k % STS_PULSE_SPACING) - int'(cfg.sts_offset) + 1;
        if (d >= 0 && d < 3 && label.valid && valid) begin
          for (int a = 0; a < NUM_ANTENNAS; a++) begin
            sequence_ref[a][d].i += sts.polarity[pulse] * int'(x[a].i);
            sequence_ref[a][d].q += sts.polarity[pulse] * int'(x[a].q);
          end
        end
      end
      if (k == last_position) placed = 1;
    end
    if (!placed) return;

    // Run both loops on the block's record, unless its flag completes a loss of lock
    result.sequence_turns.push_back(mnr_model_track::record_turns(sequence_ref, track.last_h));
    if (track.state == LOOP_SEQUENCE && cfg.track_enable) begin
      longint record_clock = longint'(clock_index) + MODEL_STS_RECORD;
      track.update_sequence(sequence_ref, labeller.tau >>> 16, cfg,
                            sequence_block == sts.pulses / STS_PULSES_PER_BLOCK - 1);
      track.note_tracking_record();
      if (track.tracking_lock_lost()) lose_lock(record_clock);
      else begin
        track.commit();
        schedule_loop(record_clock + MODEL_LOOP_CLOCKS, "sequence");
      end
      if (track_trace)
        $display(
            "[model] sequence block %0d: %s, %s",
            sequence_block,
            track.errors_text(
                1
            ),
            track.rates_text()
        );
    end
    result.sequence_records++;
    foreach (sequence_ref[a, d]) sequence_ref[a][d] = '0;
    sequence_block++;
  endfunction

  // Run both loops on the record of one header bit, signed by its own decision
  function void data_record();
    mnr_model_complex_t x[NUM_ANTENNAS][3];
    longint soft_sum;
    longint imaginary;
    longint decision;
    int j = header.closed_bit;
    header.span_closed = 0;
    header.bit_value(j, first_path.weight, soft_sum, imaginary);
    decision = (soft_sum < 0) ? -1 : 1;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int n = 0; n < 3; n++) begin
        x[a][n].i = decision * header.sum_i[j][a][MODEL_RAKE_LEAD-1+n];
        x[a][n].q = decision * header.sum_q[j][a][MODEL_RAKE_LEAD-1+n];
      end
    end
    result.data_records++;
    if (track.state != LOOP_SEQUENCE && track.state != LOOP_DATA) return;
    track.state = LOOP_DATA;
    if (!cfg.track_enable) return;
    track.update_data(x, labeller.tau >>> 16, cfg);
    if (track.data_lock_lost()) begin
      if (track_trace)
        $display(
            "[model] header bit %0d: %s, wraps %0d", j, track.errors_text(1), track.next_data_wraps
        );
      lose_lock(longint'(clock_index) + data_record_clocks);
      return;
    end
    track.commit_data();
    schedule_loop(longint'(clock_index) + data_record_clocks + MODEL_LOOP_CLOCKS, "data");
    if (track_trace)
      $display(
          "[model] header bit %0d: %s, wraps %0d, %s",
          j,
          track.errors_text(
              1
          ),
          track.data_wraps,
          track.rates_text()
      );
  endfunction

  // Drop the update, stop the loops and report the loss 64 clocks after the record
  function void lose_lock(longint record_clock);
    if (result.confirmed) begin
      lose_lock_after_delimiter(record_clock + MODEL_LOOP_CLOCKS);
      return;
    end
    track.state = LOOP_OFF;
    refusing = 0;
    result.lock_losses++;
    result.lock_loss_clocks.push_back(record_clock + MODEL_LOOP_CLOCKS);
    lock_pending = 1;
    lock_clock = record_clock + MODEL_LOOP_CLOCKS;
    lock_decision_clock = lock_clock + MODEL_FRONT_LATENCY + 2;
    if (track_trace) $display("[model] loss of lock on the record of clock %0d", record_clock);
  endfunction

  // A loss reported after the confirmation ends the frame in the next clock, unless the header
  // result was published first
  function void lose_lock_after_delimiter(longint report_clock);
    track.state = LOOP_OFF;
    result.lock_losses++;
    result.lock_loss_clocks.push_back(report_clock);
    if (lock_after_pending) return;
    lock_after_pending = 1;
    lock_after_clock = report_clock;
    result.lock_report_clock = report_clock;
    if (track_trace)
      $display("[model] loss of lock after the delimiter, reported in clock %0d", report_clock);
  endfunction

  // With no header result yet, LOCK_LOST is counted at once and the header ends with the timestamp
  // group, or at once when that group is already out
  function void end_on_lock_loss();
    lock_after_pending = 0;
    if (phase != RX_HEADER) return;
    result.lock_lost = 1;
    result.lock_lost_count++;
    if (result.ts_valid) end_header_on_loss();
    else lock_wait_timestamp = 1;
  endfunction

  // End the header with VALID and LOCK_LOST and without HEADER_OK. A sequence that has not been
  // checked by then is never checked.
  function void end_header_on_loss();
    lock_wait_timestamp = 0;
    result.lock_waited_clock = clock_index;
    result.header_done = 1;
    result.header_ok = 0;
    result.crc_ok = 0;
    result.header_fields = '0;
    if (sts.armed) begin
      sts.armed = 0;
      result.sts_checked = 0;
      result.tamper = 0;
    end
    header_error();
  endfunction

  // Count a header error. Inside the window the receive returns to acquisition with the results
  // cleared, and after it the error ends the receive. The window test takes the header result
  // clock, which the model places only roughly.
  function void header_error();
    result.header_errors++;
    if (NUM_LANES * longint'(clock_index) >= longint'(cfg.rx_window) * taps) begin
      phase = RX_DONE;
      return;
    end
    result.header_returns++;
    result.clear_frame();

    // Restart acquisition at the first frame whose policy the engine samples from clock e + 3,
    // keeping the refused grid
    delimiter.restart(current_frame);
    armed = 0;
    streamed = 0;
    stream_open = 0;
    store_next = 1;
    skipped_frame = current_frame;
    update_pending = 0;

    // Stop the loops, the sequence and the header, and drop the abandoned frame's marks
    track.state = LOOP_OFF;
    drop_loads(longint'(clock_index));
    lock_after_pending = 0;
    lock_wait_timestamp = 0;
    sts = new(frame);
    header = new();
    first_path = new();
    sequence_block = 0;
    foreach (sequence_ref[a, d]) sequence_ref[a][d] = '0;
    notch_request_clocks.delete();
    write_clocks.delete();
    pending_from.delete();
    pending_to.delete();
    phase = RX_ACQUIRE;

    // Store the frame in progress when the engine samples its policy in clock e + 3 or later, one
    // clock after its first position enters
    if (frame_first_input + insert_group + MODEL_CORR_EXTRA + 1 >= clock_index + MODEL_RETURN_POLICY)
      store_current_frame();
  endfunction

  // Replay the positions of the frame in progress as its store-only frame. The model takes a
  // position when the correlator output is ready, a few clocks before the engine samples the
  // policy for it, so a return can reach a frame whose first positions the model has already seen.
  function void store_current_frame();
    skipped_frame = -1;
    pick_block_phase(current_frame);
    foreach (header_taps[n]) acquire(header_taps[n], header_kinds[n], header_y[n], position_clock);
    header_taps.delete();
    header_kinds.delete();
    header_y.delete();
  endfunction

  // The window test uses the clock in which the sequencer sees the decision,
  // which the guides give to within a clock or two.
  function void delimiter_timeout();
    return_to_acquisition(
        longint'(ref_clock) + MODEL_FRONT_LATENCY + insert_group +
                          MODEL_CORR_EXTRA + MODEL_RECORD_CLOCKS + 1);
  endfunction

  // Return to acquisition while the window is open
  function void return_to_acquisition(longint decision_clock);
    result.delim_timeouts++;
    delimiter.restart(current_frame);
    armed = 0;
    if (NUM_LANES * decision_clock < longint'(cfg.rx_window) * taps) begin
      phase = RX_ACQUIRE;
      store_next = 1;
      result.estimate_first = -1;
      return;
    end
    result.delim_timeout = 1;
    phase = RX_DONE;
  endfunction

  function void finish(int last_frame);
    result.confirmed = 1;
    result.last_delim_frame = last_frame;
    result.rmarker = labeller.boundary(last_frame + 1);
    first_path.correction = track.correction(labeller.boundary_at(last_frame + 1), last_frame);
    first_path.run(engines, cfg, result.rmarker);
    result.timing_correction = first_path.correction;
    result.fp_power = first_path.fp_power;
    result.fit_residual = first_path.fit_residual;
    result.fp_tap = first_path.tap;
    result.fp_fraction = first_path.fraction;
    result.fp_peak_tap = first_path.peak_tap;
    result.fp_early_tap = first_path.early_tap;
    result.peak_power = first_path.peak_power;
    result.noise_power = first_path.noise_power;
    result.angle = first_path.angle;
    result.exact_angle = first_path.exact_angle;
    result.timestamp = first_path.timestamp;
    result.ts_valid = (cfg.sts_pulses == 0);
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      result.estimate[a] = new[taps];
      for (int t = 0; t < taps; t++) result.estimate[a][t] = engines[a].h(t);
    end

    // Hand over to the sequence and the header
    sts.start(last_frame);
    header.start(cfg, last_frame);
    header.note_front(newest_frame);
    result.header_frame = header.header_frame;
    phase = RX_HEADER;
  endfunction

  function void finish_sequence();
    sts.check(cfg, result.frames, result.fp_tap, result.fp_early_tap,
              first_path.power[result.fp_tap]);
    result.sts_power = sts.sequence_power;
    sts.armed = 0;
    result.sts_checked = 1;
    result.ts_valid = 1;
    result.sts_skips = sts.skips;
    result.sts_repeats = sts.repeats;
    result.sts_slips = sts.slips;
    result.sts_tap = sts.frame_tap;
    result.sts_peak_tap = sts.peak_tap;
    result.sts_early = sts.early;
    result.sts_late = sts.late;
    result.sts_low_power = sts.low_power;
    result.sts_power_ratio = sts.power_ratio;
    result.tamper = sts.tamper;
    foreach (result.sts_estimate[a]) begin
      result.sts_estimate[a] = new[STS_TAPS];
      for (int u = 0; u < STS_TAPS; u++) result.sts_estimate[a][u] = sts.estimate[a][u];
    end
    if (lock_wait_timestamp) end_header_on_loss();
  endfunction

  // The header result follows the last header sample by about the data record latency, so a loss
  // reported before then still ends the header. A loss reported after a good header leaves the
  // payload running, and the frame ends with LOCK_LOST, which the model marks without modelling
  // the payload.
  function void finish_header();
    if (lock_after_pending && lock_after_clock < longint'(clock_index) + MODEL_DATA_RECORD)
      end_on_lock_loss();
    if (phase != RX_HEADER) return;
    if (lock_wait_timestamp) begin
      end_header_on_loss();
      return;
    end
    header.decide(first_path.weight);
    result.header_done = 1;
    result.header_late = header.late_start;
    result.header_fields = header.fields;
    result.crc_ok = header.crc_ok;
    result.header_ok = header.crc_ok && !header.late_start &&
        (int'(header.fields[PAYLOAD_LENGTH_WIDTH-1:0]) <= int'(cfg.rx_buf_len));
    foreach (header.soft_value[j]) result.header_soft[j] = header.soft_value[j];
    foreach (header.quadrature[j]) result.header_quadrature[j] = header.quadrature[j];
    if (lock_after_pending && result.header_ok) begin
      lock_after_pending = 0;
      result.lock_lost   = 1;
      result.lock_lost_count++;
    end
    if (result.header_ok) phase = RX_DONE;
    else header_error();
  endfunction

  function mnr_model_rx_result predict_estimate(mnr_model_adc_clock_t stream[$],
                                                mnr_model_frame frame);
    mnr_model_rx model = new(frame);
    model.detect_latency_clocks = detect_latency_clocks;
    foreach (stream[k]) begin
      model.push_clock(stream[k]);
      if (model.finished()) break;
    end
    return model.result;
  endfunction

endclass
