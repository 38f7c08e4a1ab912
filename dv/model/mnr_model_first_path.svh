// First path, angle, RAKE weights and timestamp
//
// API
//   run(engines, cfg, rmarker)   search both estimates, set the fields below
//   power[t]                     p[t], limited to 2^32 - 1
//   peak, peak_tap, noise, tap, fraction, angle, exact_angle, timestamp
//   peak_power, noise_power      register values
//   weight[a][w]                 RAKE weight w of antenna a, tap P_REF - 2 + w
//   fraction_of(a, b, c)         signed fraction of the parabola through three powers

localparam longint MODEL_POWER_LIMIT = 64'hFFFF_FFFF;
localparam int MODEL_FRACTION_STEPS = 6;
localparam int MODEL_FRACTION_MAX = 31;
localparam int MODEL_FRACTION_MIN = -32;
localparam int MODEL_ANGLE_SCALE_BITS = 16;
localparam int MODEL_ANGLE_CORDIC_WIDTH = 2 * MODEL_ANGLE_SCALE_BITS + 1;
localparam int MODEL_RAKE_TAPS = 8;
localparam int MODEL_RAKE_LIMIT = 127;

class mnr_model_first_path;

  longint power[];
  longint peak;
  int peak_tap;
  longint noise;
  int tap;
  int fraction;
  int angle;
  int exact_angle;
  logic [TIME_WIDTH-1:0] timestamp;
  logic [31:0] peak_power;
  logic [31:0] noise_power;
  mnr_model_complex_t weight[NUM_ANTENNAS][MODEL_RAKE_TAPS];

  // Quotient of the six-step restoring division, floor(64 numerator / divisor)
  static function int divide(longint numerator, longint divisor);
    longint remainder = numerator;
    int quotient = 0;
    for (int step = 0; step < MODEL_FRACTION_STEPS; step++) begin
      remainder = 2 * remainder;
      quotient  = 2 * quotient;
      if (remainder >= divisor) begin
        remainder -= divisor;
        quotient++;
      end
    end
    return quotient;
  endfunction

  static function int fraction_of(longint a, longint b, longint c);
    longint numerator = c - a;
    longint divisor = 2 * (2 * b - a - c);
    longint magnitude = (numerator < 0) ? -numerator : numerator;
    int quotient;
    if (numerator == 0) return 0;
    if (divisor <= 0 || magnitude >= divisor) quotient = 63;
    else quotient = divide(magnitude, divisor);
    if (numerator > 0) return (quotient > MODEL_FRACTION_MAX) ? MODEL_FRACTION_MAX : quotient;
    return (quotient > -MODEL_FRACTION_MIN) ? MODEL_FRACTION_MIN : -quotient;
  endfunction

  // Smallest shift that fits both components into 16-bit signed
  static function mnr_model_complex_t scale16(mnr_model_complex_t h);
    longint high = (longint'(1) << (MODEL_ANGLE_SCALE_BITS - 1)) - 1;
    int shift = 0;
    mnr_model_complex_t scaled = h;
    while (scaled.i > high || scaled.i < -high - 1 || scaled.q > high || scaled.q < -high - 1) begin
      shift++;
      scaled.i = h.i >>> shift;
      scaled.q = h.q >>> shift;
    end
    return scaled;
  endfunction

  function void run(mnr_model_engine engines[NUM_ANTENNAS], mnr_cfg_t cfg,
                    logic [TIME_WIDTH-1:0] rmarker);
    int taps = engines[0].taps;
    int shift = int'(cfg.fp_shift);
    int count = 1 << cfg.fp_noise_log2;
    int window = (int'(cfg.fp_window) < taps) ? int'(cfg.fp_window) : taps;
    int window_start;
    int tap_before;
    int tap_after;
    longint sum = 0;
    mnr_model_complex_t a;
    mnr_model_complex_t b;
    mnr_model_complex_t product;

    // Form the limited combined power
    power = new[taps];
    peak  = -1;
    for (int t = 0; t < taps; t++) begin
      longint value = 0;
      for (int n = 0; n < NUM_ANTENNAS; n++) begin
        mnr_model_complex_t h = engines[n].h(t);
        longint h_i = h.i >>> shift;
        longint h_q = h.q >>> shift;
        value += h_i * h_i + h_q * h_q;
      end
      power[t] = (value > MODEL_POWER_LIMIT) ? MODEL_POWER_LIMIT : value;
      if (power[t] > peak) begin
        peak = power[t];
        peak_tap = t;
      end
    end

    // Average the noise span after the peak
    for (int n = 0; n < count; n++) begin
      int t = (peak_tap + int'(cfg.fp_noise_offset) + n) % taps;
      sum += power[t];
    end
    noise = sum >>> cfg.fp_noise_log2;

    // Search the window from its start
    tap = peak_tap;
    window_start = ((peak_tap + 1 - window) % taps + taps) % taps;
    for (int n = 0; n < window; n++) begin
      int t = (window_start + n) % taps;
      if (16 * power[t] > longint'(cfg.fp_noise_factor) * noise &&
          256 * power[t] > longint'(cfg.fp_peak_fraction) * peak) begin
        tap = t;
        break;
      end
    end

    // Interpolate between the neighbours
    tap_before = (tap + taps - 1) % taps;
    tap_after = (tap + 1) % taps;
    fraction = fraction_of(power[tap_before], power[tap], power[tap_after]);

    // Phase difference from the scaled estimates
    a = scale16(engines[0].h(tap));
    b = scale16(engines[1].h(tap));
    product.i = a.i * b.i + a.q * b.q;
    product.q = a.q * b.i - a.i * b.q;
    angle = int'(mnr_model_math::wrap(
        mnr_model_math::cordic_angle(
            product.i, product.q, MODEL_ANGLE_CORDIC_WIDTH
        ) - longint'(cfg.angle_offset),
        16
    )) & 16'hFFFF;
    a = engines[0].h(tap);
    b = engines[1].h(tap);
    exact_angle = int'(mnr_model_math::wrap(
        mnr_model_math::angle16(
            a.i * b.i + a.q * b.q, a.q * b.i - a.i * b.q
        ) - longint'(cfg.angle_offset),
        16
    )) & 16'hFFFF;

    timestamp = mnr_model_math::time_add(
        rmarker, longint'(UNITS_PER_SAMPLE) * tap + fraction - longint'(cfg.rx_ant_delay));
    peak_power = 32'(peak);
    noise_power = 32'(noise);

    // Capture the RAKE weights
    for (int n = 0; n < NUM_ANTENNAS; n++) begin
      for (int w = 0; w < MODEL_RAKE_TAPS; w++) begin
        mnr_model_complex_t h = engines[n].h(((int'(cfg.p_ref) - 2 + w) % taps + taps) % taps);
        weight[n][w].i = mnr_model_math::saturate(h.i >>> cfg.rake_shift, MODEL_RAKE_LIMIT);
        weight[n][w].q = mnr_model_math::saturate(h.q >>> cfg.rake_shift, MODEL_RAKE_LIMIT);
      end
    end
  endfunction

endclass
