// Tracking loops, phase sums and timing correction
//
// API
//   add(phase, write)       reference phase tau16 of one estimator record, write in a writing frame
//   start(carrier, clock)   acquisition rate load, which starts tracking
//   update(y, weight, phase, cfg, code_len)   loop update on one record, sets carrier_rate, clock_rate
//   hold()                  delimiter candidate, rates drop to the integrators
//   state                   loop state of the specification
//   correction(boundary)    C at the confirmation, given the RMARKER frame's boundary phase
//   div(a, b)               quotient rounded half away from zero, b > 0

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
  localparam int SLOPE_NUMERATOR = 33;
  localparam int SLOPE_SHIFT = 2;
  localparam int ERROR_BITS = 16;
  localparam int RATE_BITS = 32;

  mnr_model_loop_e state;
  longint carrier_integral;
  longint clock_integral;
  logic signed [31:0] carrier_rate;
  logic signed [31:0] clock_rate;
  int carrier_error;
  int timing_error;

  longint sum;
  int count;
  longint recent[$];

  function new();
    state = LOOP_OFF;
    carrier_integral = 0;
    clock_integral = 0;
    sum = 0;
    count = 0;
    repeat (RECENT_FRAMES) recent.push_back(0);
  endfunction

  static function longint div(longint numerator, longint divisor);
    longint magnitude = (numerator < 0) ? -numerator : numerator;
    longint quotient = (magnitude + divisor / 2) / divisor;
    return (numerator < 0) ? -quotient : quotient;
  endfunction

  function void add(longint phase, bit write);
    if (write) begin
      sum   = phase;
      count = 1;
    end else begin
      sum += phase;
      count++;
    end
    recent.push_back(phase);
    void'(recent.pop_front());
  endfunction

  function void start(logic signed [31:0] carrier, logic signed [31:0] clock);
    state = LOOP_TRACK;
    carrier_integral = carrier;
    clock_integral = clock;
  endfunction

  function void hold();
    state = LOOP_HOLD;
    carrier_rate = 32'(carrier_integral);
    clock_rate = 32'(clock_integral);
  endfunction

  static function longint real_part(mnr_iq15_t y, mnr_model_complex_t weight);
    return longint'(y.i) * weight.i + longint'(y.q) * weight.q;
  endfunction

  // Sign-corrected detectors, then both second-order filters
  function void update(mnr_iq15_t y[NUM_ANTENNAS][3], mnr_model_complex_t weight[NUM_ANTENNAS][3],
                       longint phase, mnr_cfg_t cfg, int code_len);
    longint c_i = 0;
    longint c_q = 0;
    longint early_late = 0;
    longint sign;
    longint template_phase;
    longint error;
    longint recip = mnr_model_detector::reciprocal(code_len);
    longint carrier_step;
    longint clock_step;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int d = 0; d < 3; d++) begin
        c_i += real_part(y[a][d], weight[a][d]);
        c_q += longint'(y[a][d].q) * weight[a][d].i - longint'(y[a][d].i) * weight[a][d].q;
      end
      early_late += real_part(
          y[a][1], weight[a][0]
      ) - real_part(
          y[a][1], weight[a][2]
      ) + real_part(
          y[a][2], weight[a][1]
      ) - real_part(
          y[a][0], weight[a][1]
      );
    end
    sign = (c_i < 0) ? -1 : 1;
    carrier_error = int'(mnr_model_math::wrap(
                         mnr_model_math::cordic_angle(sign * c_i, sign * c_q, DETECTOR_WIDTH), 16));
    timing_error = int'(mnr_model_math::wrap(mnr_model_math::cordic_angle(
                                             sign * c_i, sign * early_late, DETECTOR_WIDTH), 16));

    // Refer the early-late measure to the template's own phase
    template_phase = div(sum, longint'(count));
    error = mnr_model_math::saturate_signed(
        template_phase - phase - ((SLOPE_NUMERATOR * longint'(timing_error)) >>> SLOPE_SHIFT),
        ERROR_BITS
    );

    carrier_step = (longint'(carrier_error) * recip) >>> 8;
    clock_step = (error * recip) >>> 8;
    carrier_integral =
        mnr_model_math::wrap(carrier_integral + (carrier_step >>> cfg.carrier_ki_shift), RATE_BITS);
    clock_integral =
        mnr_model_math::wrap(clock_integral + (clock_step >>> cfg.clock_ki_shift), RATE_BITS);
    carrier_rate = 32'(carrier_integral + (carrier_step >>> cfg.carrier_kp_shift));
    clock_rate = 32'(clock_integral + (clock_step >>> cfg.clock_kp_shift));
  endfunction

  // Take the delimiter frames of sign -1 out twice, so that they cancel.
  // Scale by 64 / 2^16, because tau16 is in 2^-16 sample and C in 1/64
  // sample, which keeps C within the specification's stated -64 to +64.
  function longint correction(longint boundary);
    longint weighted = sum - 2 * (recent[0] + recent[2] + recent[3] + recent[7]);
    int preamble = count - 8;
    longint mean = (preamble < 1) ? 0 : div(weighted, longint'(preamble));
    return (64 * (mean - boundary) + 32768) >>> 16;
  endfunction

endclass
