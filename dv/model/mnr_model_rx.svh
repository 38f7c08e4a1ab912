// Receive chain model
//
// API
//   new(frame)                          receive enable with the frame's configuration and code
//   update_delay_clocks                 clocks from the detecting window to the rate load
//   acq_zero_each_block                 every block starts with a D := 0 frame
//   push_clock(adc, valid)              one ADC clock, the first call is the first clock after enable
//   finished()                          delimiter confirmed or a timeout seen
//   result                              mnr_model_rx_result, complete once finished
//   predict_estimate(stream, frame)     run a whole stream and return the result

typedef enum int {
  RX_ACQUIRE,
  RX_WAIT,
  RX_ESTIMATE,
  RX_DONE
} mnr_model_rx_phase_e;

typedef enum int {
  TAP_SAMPLE,
  TAP_SKIP,
  TAP_REPEAT,
  TAP_INVALID
} mnr_model_tap_kind_e;

class mnr_model_rx;

  int update_delay_clocks;
  bit acq_zero_each_block;

  mnr_model_frame frame;
  mnr_cfg_t cfg;
  int taps;
  mnr_model_conditioner conditioners[NUM_ANTENNAS];
  mnr_model_derotator derotator;
  mnr_model_labeller labeller;
  mnr_model_correlator correlator;
  mnr_model_engine engines[NUM_ANTENNAS];
  mnr_model_detector detector;
  mnr_model_delimiter delimiter;
  mnr_model_first_path first_path;
  mnr_model_rx_result result;

  mnr_model_rx_phase_e phase;
  int clock_index;
  bit frame_open;
  int current_frame;
  int current_ready;

  // Acquisition state
  int acq_write_frame;
  int acq_block_start;
  bit acq_block_writes;
  mnr_model_acq_mode_e acq_mode;

  // Scheduled rate load
  bit update_pending;
  int update_clock;

  // Estimator state
  bit est_accumulate;
  bit est_write;
  mnr_iq15_t ref_y[NUM_ANTENNAS][3];

  function new(mnr_model_frame frame);
    this.frame = frame;
    cfg = frame.cfg;
    taps = frame.symbol_samples();
    update_delay_clocks = 32;
    acq_zero_each_block = 0;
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
    result = new();
    phase = RX_ACQUIRE;
    clock_index = 0;
    frame_open = 0;
    acq_write_frame = 0;
    acq_block_start = 1;
    acq_block_writes = 0;
    update_pending = 0;
  endfunction

  function bit finished();
    return phase == RX_DONE;
  endfunction

  function void push_clock(mnr_model_adc_clock_t adc, bit valid = 1);
    mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] conditioned;
    mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] derotated;
    mnr_model_label_t labels[NUM_LANES];

    // Load the acquired rates
    if (update_pending && clock_index == update_clock) begin
      derotator.rate = result.carrier_rate;
      labeller.rate  = result.clock_rate;
      labeller.request_jump(((int'(cfg.p_ref) - result.acq_peak_tap) % taps + taps) % taps);
      update_pending = 0;
    end

    // Condition, derotate and label
    for (int a = 0; a < NUM_ANTENNAS; a++) conditioned[a] = conditioners[a].run(adc.sample[a]);
    derotated = derotator.run(conditioned);
    labeller.run(adc.time_base, labels);
    if (labels[0].jump) begin
      result.jump_frame = labels[0].frame;
      result.estimate_first = labels[0].frame + 2;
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

    result.skips   = labeller.skips;
    result.repeats = labeller.repeats;
    clock_index++;
  endfunction

  function void process(mnr_model_corr_t out);
    mnr_iq15_t none[NUM_ANTENNAS];
    mnr_iq15_t y[NUM_ANTENNAS];
    foreach (none[a]) none[a] = '0;
    foreach (y[a]) y[a] = out.y[a];
    if (out.label.skip)
      tap_event(out.label.skip_frame, out.label.skip_tap, TAP_SKIP, none, out.ready_clock);
    if (out.label.repeat_tap)
      tap_event(out.label.frame, out.label.tap, TAP_REPEAT, y, out.ready_clock);
    else if (!out.label.valid)
      tap_event(out.label.frame, out.label.tap, TAP_INVALID, y, out.ready_clock);
    else tap_event(out.label.frame, out.label.tap, TAP_SAMPLE, y, out.ready_clock);
  endfunction

  function void tap_event(int frame_number, int tap, mnr_model_tap_kind_e kind,
                          mnr_iq15_t y[NUM_ANTENNAS], int ready);
    if (frame_open && frame_number != current_frame) end_frame(current_frame);
    if (phase == RX_DONE) return;
    if (!frame_open || frame_number != current_frame) start_frame(frame_number);
    current_ready = ready;
    if (phase == RX_ACQUIRE) acquire(tap, kind, y);
    else if (phase == RX_ESTIMATE) estimate(tap, kind, y);
  endfunction

  function void start_frame(int frame_number);
    frame_open = 1;
    current_frame = frame_number;
    if (phase == RX_ACQUIRE) begin
      if (frame_number == acq_write_frame) acq_mode = ACQ_WRITE_ZERO;
      else if (frame_number == acq_block_start && acq_block_writes) acq_mode = ACQ_WRITE_FIRST;
      else acq_mode = ACQ_ADD;
    end
    if (phase == RX_WAIT && result.estimate_first >= 0 && frame_number >= result.estimate_first)
      phase = RX_ESTIMATE;
    if (phase == RX_ESTIMATE) begin
      est_write = (frame_number == result.estimate_first);
      est_accumulate = est_write || !delimiter.pending;
      if (est_accumulate) result.frames++;
      foreach (ref_y[a, n]) ref_y[a][n] = '0;
    end
  endfunction

  function void acquire(int tap, mnr_model_tap_kind_e kind, mnr_iq15_t y[NUM_ANTENNAS]);
    bit write = (acq_mode != ACQ_ADD);
    if (kind == TAP_REPEAT) return;
    if (kind != TAP_SAMPLE) begin
      if (write) foreach (engines[a]) engines[a].clear(tap);
      return;
    end
    foreach (engines[a]) engines[a].acquire(tap, y[a], int'(cfg.acq_shift), acq_mode);
  endfunction

  function void estimate(int tap, mnr_model_tap_kind_e kind, mnr_iq15_t y[NUM_ANTENNAS]);
    int offset = tap - int'(cfg.p_ref) + 1;
    if (kind == TAP_REPEAT) return;
    if (est_accumulate) begin
      if (kind == TAP_SAMPLE) foreach (engines[a]) engines[a].estimate(tap, y[a], est_write);
      else if (est_write) foreach (engines[a]) engines[a].clear(tap);
    end
    if (kind == TAP_SAMPLE && offset >= 0 && offset < 3)
      foreach (engines[a]) ref_y[a][offset] = y[a];
  endfunction

  function void end_frame(int frame_number);
    if (phase == RX_ACQUIRE) end_acquisition_frame(frame_number);
    else if (phase == RX_ESTIMATE) end_estimator_frame(frame_number);
  endfunction

  function void end_acquisition_frame(int frame_number);
    if (frame_number != acq_block_start + int'(cfg.acq_block) - 1) return;

    // Close the window at its last decision
    if (frame_number >= int'(cfg.rx_window)) begin
      result.receive_timeout = 1;
      phase = RX_DONE;
      return;
    end

    detector.evaluate(engines, cfg);
    if (detector.detect) begin
      result.detected = 1;
      result.detect_frame = frame_number;
      result.acq_peak = detector.peak;
      result.acq_peak_tap = detector.peak_tap;
      result.acq_total = detector.total;
      result.acq_angle = detector.angle;
      result.carrier_rate = detector.carrier_rate;
      result.clock_rate = detector.clock_rate;
      update_pending = 1;
      update_clock = current_ready + update_delay_clocks;
      phase = RX_WAIT;
      return;
    end

    // Start the next block
    if (acq_zero_each_block) begin
      acq_write_frame = frame_number + 1;
      acq_block_start = frame_number + 2;
    end else begin
      acq_block_start  = frame_number + 1;
      acq_block_writes = 1;
    end
  endfunction

  function void end_estimator_frame(int frame_number);
    mnr_model_complex_t h[NUM_ANTENNAS][3];
    longint z;
    mnr_model_delim_e state;

    // Decide the frame from the reference taps
    for (int a = 0; a < NUM_ANTENNAS; a++)
    for (int n = 0; n < 3; n++) h[a][n] = engines[a].h(int'(cfg.p_ref) - 1 + n);
    z = delimiter.decision(ref_y, h);
    state = delimiter.step(frame_number, z);
    result.decisions = delimiter.decisions;
    result.metrics = delimiter.metrics;
    result.reference = delimiter.reference;

    if (state == DELIM_CONFIRM) begin
      finish(delimiter.last_frame);
      return;
    end
    if (!delimiter.pending && frame_number - result.detect_frame >= int'(cfg.rx_delim_limit)) begin
      result.delim_timeout = 1;
      phase = RX_DONE;
    end
  endfunction

  function void finish(int last_frame);
    result.confirmed = 1;
    result.last_delim_frame = last_frame;
    result.rmarker = labeller.boundary(last_frame + 1);
    first_path.run(engines, cfg, result.rmarker);
    result.fp_tap = first_path.tap;
    result.fp_fraction = first_path.fraction;
    result.peak_power = first_path.peak_power;
    result.noise_power = first_path.noise_power;
    result.angle = first_path.angle;
    result.timestamp = first_path.timestamp;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      result.estimate[a] = new[taps];
      for (int t = 0; t < taps; t++) result.estimate[a][t] = engines[a].h(t);
    end
    phase = RX_DONE;
  endfunction

  function mnr_model_rx_result predict_estimate(mnr_model_adc_clock_t stream[$],
                                                mnr_model_frame frame);
    mnr_model_rx model = new(frame);
    model.update_delay_clocks = update_delay_clocks;
    model.acq_zero_each_block = acq_zero_each_block;
    foreach (stream[k]) begin
      model.push_clock(stream[k]);
      if (model.finished()) break;
    end
    return model.result;
  endfunction

endclass
