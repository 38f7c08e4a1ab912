// Tracking loops, phase sums and timing correction

typedef enum int {
  LOOP_OFF,
  LOOP_TRACK,
  LOOP_HOLD,
  LOOP_SEQUENCE,
  LOOP_DATA
} mnr_model_loop_e;

class mnr_model_track;

  localparam int RECENT_FRAMES = 8;
  localparam int DETECTOR_WIDTH = 36;
  localparam int DETECTOR_BITS = 16;
  localparam int SLOPE_NUMERATOR = 129;
  localparam int SLOPE_SHIFT = 4;
  localparam int ERROR_BITS = 16;
  localparam int RATE_BITS = 32;
  localparam int RECIP_SHIFT = 8;
  localparam int SEQUENCE_GAIN = 4;
  localparam int SEQUENCE_MIDDLE = 127;
  localparam int SEQUENCE_MIDDLE_SHIFT = 10;
  localparam int DATA_GAIN = 64;
  localparam int DATA_HALF_SPAN_SHIFT = 7;
  localparam int RATIO_SHIFT = 16;
  localparam int CORRECTION_SHIFT = 10;
  localparam int CORRECTION_BITS = 16;
  localparam int LOCK_RECORDS = 8;
  localparam int LOCK_LIMIT = 6;
  localparam int TRACKING_LOCK_LIMIT = 3;
  localparam int TRACKING_LOCK_ANGLE = 12288;
  localparam int QUARTER_TURN = 16384;
  localparam int WRAP_LIMIT = 2;

  mnr_model_loop_e state;

  // Loop values in use
  logic signed [31:0] carrier_integral;
  logic signed [31:0] clock_integral;
  logic signed [31:0] implied_clock;
  logic signed [31:0] carrier_rate;
  logic signed [31:0] clock_rate;

  // Update proposed by the latest record
  logic signed [31:0] next_carrier_integral;
  logic signed [31:0] next_clock_integral;
  logic signed [31:0] next_implied_clock;
  logic signed [31:0] next_carrier_rate;
  logic signed [31:0] next_clock_rate;
  int carrier_error;
  int timing_error;
  longint clock_error;
  longint template_phase;
  int updates;
  bit negative;
  bit negative_records[$];

  // Detector sum c_I of the latest record, and the flags watched after the confirmation
  longint in_phase;
  bit tracking_flags[$];

  // Carrier error of the last data record that loaded, and the wraps counted since the clear
  int data_error;
  bit data_error_held;
  int data_wraps;
  int next_data_wraps;

  // Phase sums and the H of the last estimator record
  longint sum;
  int count;
  longint recent[$];
  longint delimiter_phase;
  int recent_frames[$];
  mnr_model_complex_t last_h[NUM_ANTENNAS][3];

  function new();
    state = LOOP_OFF;
    carrier_integral = 0;
    clock_integral = 0;
    implied_clock = 0;
    carrier_rate = 0;
    clock_rate = 0;
    sum = 0;
    count = 0;
    updates = 0;
    clear_wraps();
    foreach (last_h[a, d]) last_h[a][d] = '0;
  endfunction

  // Round half away from zero, for a positive divisor only
  static function longint div(longint numerator, longint divisor);
    longint magnitude = (numerator < 0) ? -numerator : numerator;
    longint quotient = (magnitude + divisor / 2) / divisor;
    return (numerator < 0) ? -quotient : quotient;
  endfunction

  static function logic signed [31:0] rate(longint value);
    return 32'(mnr_model_math::wrap(value, RATE_BITS));
  endfunction

  // Implied clock rate of a carrier rate, the acquisition's rule
  static function logic signed [31:0] implied(logic signed [31:0] carrier, logic [15:0] ratio);
    return rate((longint'(carrier) * longint'(ratio)) >>> RATIO_SHIFT);
  endfunction

  function void start(logic signed [31:0] carrier, logic signed [31:0] clock);
    state = LOOP_TRACK;
    carrier_integral = carrier;
    implied_clock = clock;
    clock_integral = 0;
    carrier_rate = carrier;
    clock_rate = clock;
    negative_records.delete();
    clear_wraps();
  endfunction

  function void hold();
    state = LOOP_HOLD;
    carrier_rate = carrier_integral;
    clock_rate = rate(longint'(implied_clock) + longint'(clock_integral));
  endfunction

  function string errors_text(bit used);
    return $sformatf(
        "S %0d N %0d theta_c %0d theta_t %0d eps %0d%s",
        sum,
        count,
        carrier_error,
        timing_error,
        clock_error,
        used ? "" : ", not used"
    );
  endfunction

  function string rates_text();
    return $sformatf(
        "I_c %0d F %0d I_t %0d R %0d rho %0d",
        carrier_integral,
        implied_clock,
        clock_integral,
        carrier_rate,
        clock_rate
    );
  endfunction

  function logic signed [31:0] loop_clock_rate();
    return rate(longint'(implied_clock) + longint'(clock_integral));
  endfunction

  function void add(int frame, longint phase, bit write, mnr_model_complex_t h[NUM_ANTENNAS][3]);
    if (write) begin
      sum   = phase;
      count = 1;
      recent.delete();
      recent_frames.delete();
    end else begin
      sum += phase;
      count++;
    end
    recent.push_back(phase);
    recent_frames.push_back(frame);
    if (recent.size() > RECENT_FRAMES) begin
      void'(recent.pop_front());
      void'(recent_frames.pop_front());
    end
    last_h = h;
  endfunction

  // Shift that brings every component into 16-bit signed
  static function int detector_shift(mnr_model_complex_t values[NUM_ANTENNAS][3]);
    longint combined = 0;
    int highest = -1;
    foreach (values[a, d]) begin
      combined |= (values[a][d].i < 0) ? ~values[a][d].i : values[a][d].i;
      combined |= (values[a][d].q < 0) ? ~values[a][d].q : values[a][d].q;
    end
    for (int b = 0; b < 63; b++) if (combined[b]) highest = b;
    return (highest >= DETECTOR_BITS - 1) ? highest - (DETECTOR_BITS - 2) : 0;
  endfunction

  static function longint real_part(mnr_model_complex_t u, mnr_model_complex_t v);
    return u.i * v.i + u.q * v.q;
  endfunction

  // Carrier phase of a record against H in turns, without the sign correction
  static function real record_turns(mnr_model_complex_t record_y[NUM_ANTENNAS][3],
                                    mnr_model_complex_t record_h[NUM_ANTENNAS][3]);
    int  y_shift = detector_shift(record_y);
    int  h_shift = detector_shift(record_h);
    real c_i = 0.0;
    real c_q = 0.0;
    foreach (record_y[a, d]) begin
      longint y_i = record_y[a][d].i >>> y_shift;
      longint y_q = record_y[a][d].q >>> y_shift;
      longint h_i = record_h[a][d].i >>> h_shift;
      longint h_q = record_h[a][d].q >>> h_shift;
      c_i += real'(y_i * h_i + y_q * h_q);
      c_q += real'(y_q * h_i - y_i * h_q);
    end
    return $atan2(c_q, c_i) / (2.0 * 3.14159265358979);
  endfunction

  // Sign-corrected carrier and timing angles of one record
  function void detect(mnr_model_complex_t record_y[NUM_ANTENNAS][3],
                       mnr_model_complex_t record_h[NUM_ANTENNAS][3]);
    mnr_model_complex_t y[NUM_ANTENNAS][3];
    mnr_model_complex_t h[NUM_ANTENNAS][3];
    int y_shift = detector_shift(record_y);
    int h_shift = detector_shift(record_h);
    longint c_i = 0;
    longint c_q = 0;
    longint early_late = 0;
    longint sign;

    // Scale the record into 16 bits
    foreach (y[a, d]) begin
      y[a][d].i = record_y[a][d].i >>> y_shift;
      y[a][d].q = record_y[a][d].q >>> y_shift;
      h[a][d].i = record_h[a][d].i >>> h_shift;
      h[a][d].q = record_h[a][d].q >>> h_shift;
    end

    // Sum over both antennas and the three taps
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int d = 0; d < 3; d++) begin
        c_i += real_part(y[a][d], h[a][d]);
        c_q += y[a][d].q * h[a][d].i - y[a][d].i * h[a][d].q;
      end
      early_late += real_part(y[a][1], h[a][0]) - real_part(y[a][1], h[a][2]);
      early_late += real_part(y[a][2], h[a][1]) - real_part(y[a][0], h[a][1]);
    end

    // Flip by the symbol decision
    in_phase = c_i;
    negative = (c_i < 0);
    sign = negative ? -1 : 1;
    carrier_error = int'(mnr_model_math::wrap(
                         mnr_model_math::cordic_angle(sign * c_i, sign * c_q, DETECTOR_WIDTH), 16));
    timing_error = int'(mnr_model_math::wrap(mnr_model_math::cordic_angle(
                                             sign * c_i, sign * early_late, DETECTOR_WIDTH), 16));
  endfunction

  // Carrier loop filter and the implied clock rate
  function void carrier_filter(mnr_cfg_t cfg, longint carrier_step, int kp_shift, int ki_shift);
    next_carrier_integral = rate(longint'(carrier_integral) + (carrier_step >>> ki_shift));
    next_implied_clock = implied(next_carrier_integral, cfg.clock_ratio);
    next_carrier_rate = rate(longint'(next_carrier_integral) + (carrier_step >>> kp_shift));
  endfunction

  function void update(mnr_model_complex_t y[NUM_ANTENNAS][3],
                       mnr_model_complex_t h[NUM_ANTENNAS][3], longint phase, mnr_cfg_t cfg,
                       int code_len);
    longint recip = mnr_model_detector::reciprocal(code_len);
    longint clock_step;
    detect(y, h);

    // Refer the early-late measure to the template's own phase
    template_phase = div(sum, longint'(count));
    clock_error = mnr_model_math::saturate_signed(
        template_phase - phase - ((SLOPE_NUMERATOR * longint'(timing_error)) >>> SLOPE_SHIFT),
        ERROR_BITS
    );

    // Run both second-order filters
    carrier_filter(cfg, (longint'(carrier_error) * recip) >>> RECIP_SHIFT, cfg.carrier_kp_shift,
                   cfg.carrier_ki_shift);
    clock_step = (clock_error * recip) >>> RECIP_SHIFT;
    next_clock_integral = rate(longint'(clock_integral) + (clock_step >>> cfg.clock_ki_shift));
    next_clock_rate = rate(longint'(next_implied_clock) + longint'(next_clock_integral) +
                           (clock_step >>> cfg.clock_kp_shift));
  endfunction

  // A sequence record refers to the middle of its block, 8,128 samples before its end phase, and
  // the last block of the sequence loads the integrators alone
  function void update_sequence(mnr_model_complex_t y[NUM_ANTENNAS][3], longint end_phase,
                                mnr_cfg_t cfg, bit last);
    longint middle_phase;
    longint clock_step;
    detect(y, last_h);
    template_phase = delimiter_phase;
    middle_phase = mnr_model_math::wrap(end_phase - ((SEQUENCE_MIDDLE * longint'(clock_rate)) >>>
                                                     SEQUENCE_MIDDLE_SHIFT), ERROR_BITS);
    clock_error = mnr_model_math::saturate_signed(
        template_phase - middle_phase - ((SLOPE_NUMERATOR * longint'(timing_error)) >>> SLOPE_SHIFT),
        ERROR_BITS
    );

    // Run both filters with the sequence shifts
    carrier_filter(cfg, SEQUENCE_GAIN * longint'(carrier_error), cfg.seq_carrier_kp_shift,
                   cfg.seq_carrier_ki_shift);
    clock_step = SEQUENCE_GAIN * clock_error;
    next_clock_integral = rate(longint'(clock_integral) + (clock_step >>> cfg.seq_clock_ki_shift));
    next_clock_rate = rate(longint'(next_implied_clock) + longint'(next_clock_integral) +
                           (clock_step >>> cfg.seq_clock_kp_shift));

    // Drop both proportional terms after the last block
    if (last) begin
      next_carrier_rate = next_carrier_integral;
      next_clock_rate   = rate(longint'(next_implied_clock) + longint'(next_clock_integral));
    end
  endfunction

  // A data record spans 1,024 samples and refers to its middle, 512 samples before its end phase.
  // Its template phase is the weighted mean of the confirmation, because H holds the delimiter
  // frames with their pattern signs.
  function void update_data(mnr_model_complex_t x[NUM_ANTENNAS][3], longint end_phase,
                            mnr_cfg_t cfg);
    longint middle_phase;
    longint clock_step;
    detect(x, last_h);
    template_phase = delimiter_phase;
    middle_phase = mnr_model_math::wrap(end_phase - (longint'(clock_rate) >>> DATA_HALF_SPAN_SHIFT),
                                        ERROR_BITS);
    clock_error = mnr_model_math::saturate_signed(
        template_phase - middle_phase - ((SLOPE_NUMERATOR * longint'(timing_error)) >>> SLOPE_SHIFT),
        ERROR_BITS
    );
    carrier_filter(cfg, DATA_GAIN * longint'(carrier_error), cfg.carrier_kp_shift,
                   cfg.carrier_ki_shift);
    clock_step = DATA_GAIN * clock_error;
    next_clock_integral = rate(longint'(clock_integral) + (clock_step >>> cfg.clock_ki_shift));
    next_clock_rate = rate(longint'(next_implied_clock) + longint'(next_clock_integral) +
                           (clock_step >>> cfg.clock_kp_shift));
  endfunction

  // Keep the decision sign of the last eight used preamble records
  function void note_record();
    negative_records.push_back(negative);
    if (negative_records.size() > LOCK_RECORDS) void'(negative_records.pop_front());
  endfunction

  function bit lock_lost();
    int count = 0;
    foreach (negative_records[n]) count += int'(negative_records[n]);
    return count >= LOCK_LIMIT;
  endfunction

  // Flag a used sequence record whose carrier error exceeds 3/16 turn or whose c_I is negative
  function void note_tracking_record();
    int magnitude = (carrier_error < 0) ? -carrier_error : carrier_error;
    tracking_flags.push_back(in_phase < 0 || magnitude > TRACKING_LOCK_ANGLE);
    if (tracking_flags.size() > LOCK_RECORDS) void'(tracking_flags.pop_front());
  endfunction

  function bit tracking_lock_lost();
    int count = 0;
    foreach (tracking_flags[n]) count += int'(tracking_flags[n]);
    return count >= TRACKING_LOCK_LIMIT;
  endfunction

  function void clear_wraps();
    data_error = 0;
    data_error_held = 0;
    data_wraps = 0;
    next_data_wraps = 0;
  endfunction

  // Count a wrap of a data record's error, which is read modulo half a turn, when it moves by more
  // than a quarter turn from the last data record that loaded. A change of exactly a quarter turn
  // is no wrap.
  function bit data_lock_lost();
    int change = carrier_error - data_error;
    next_data_wraps = data_wraps;
    if (data_error_held && change < -QUARTER_TURN) next_data_wraps++;
    if (data_error_held && change > QUARTER_TURN) next_data_wraps--;
    return next_data_wraps == WRAP_LIMIT || next_data_wraps == -WRAP_LIMIT;
  endfunction

  // Keep the error and the wrap count of a data record only with its update
  function void commit_data();
    commit();
    data_error = carrier_error;
    data_error_held = 1;
    data_wraps = next_data_wraps;
  endfunction

  function void commit();
    carrier_integral = next_carrier_integral;
    clock_integral = next_clock_integral;
    implied_clock = next_implied_clock;
    carrier_rate = next_carrier_rate;
    clock_rate = next_clock_rate;
    updates++;
  endfunction

  // Count the accumulated delimiter frames of sign -1 twice, so that they cancel
  function longint correction(longint boundary, int last_delimiter);
    longint weighted = sum;
    longint weight = count;
    longint mean;
    foreach (recent[n]) begin
      int index = recent_frames[n] - last_delimiter + DELIM_SYMBOLS - 1;
      if (index >= 0 && index < DELIM_SYMBOLS && MODEL_DELIM[index] < 0) begin
        weighted -= 2 * recent[n];
        weight -= 2;
      end
    end
    delimiter_phase = div(sum, longint'(count));
    if (weight < 1) return 0;
    mean = div(weighted, weight);
    delimiter_phase = mean;
    return mnr_model_math::wrap(
        (mean - boundary + (longint'(1) << (CORRECTION_SHIFT - 1))) >>> CORRECTION_SHIFT,
        CORRECTION_BITS
    );
  endfunction

endclass
