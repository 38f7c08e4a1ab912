// First path, angle, RAKE weights and timestamp
//
// API
//   run(engines, cfg, rmarker)   search both estimates, set the fields below
//   power[t]                     p[t], limited to 2^32 - 1
//   peak, peak_tap, noise, leading_tap, tap, fraction, angle, exact_angle, timestamp
//   early_tap                    earliest window tap above the early level of the sequence check
//   peak_power, noise_power      register values
//   fp_power, fit_residual       quality figures of the fit
//   correction                   fractional-timing correction C, set before run
//   two_paths                    the fit took two paths
//   weight[a][w]                 RAKE weight w of antenna a, tap P_REF - 2 + w
//   capture_weights(engines, cfg)  weights alone, as run sets them
//   weight_shift                 shift K of the last weights
//   fraction_of(a, b, c)         signed fraction of the parabola through three powers
//   offset                       sub-grid offset o of the fit, in 1/64 sample

localparam longint MODEL_POWER_LIMIT = 64'hFFFF_FFFF;
localparam int MODEL_FRACTION_STEPS = 6;
localparam int MODEL_FRACTION_MAX = 31;
localparam int MODEL_FRACTION_MIN = -32;
localparam int MODEL_ANGLE_SCALE_BITS = 16;
localparam int MODEL_ANGLE_CORDIC_WIDTH = 2 * MODEL_ANGLE_SCALE_BITS + 1;
localparam int MODEL_RAKE_TAPS = 8;
localparam int MODEL_RAKE_BITS = 7;
localparam int MODEL_FIT_PHASES = 8;
localparam int MODEL_FIT_TEMPLATE_TAPS = 8;
localparam int MODEL_FIT_WINDOW = 15;
localparam int MODEL_FIT_GRID = 64;
localparam int MODEL_FIT_FIRST_LIMIT = 39;
localparam int MODEL_FIT_MIN_GAP = 4;
localparam int MODEL_FIT_SCALE_BITS = 15;
localparam int MODEL_FIT_GRID_START = 4;
localparam int MODEL_FIT_WINDOW_START = 7;

class mnr_model_first_path;

  longint power[];
  longint peak;
  int peak_tap;
  longint noise;
  int leading_tap;
  int early_tap;
  int tap;
  int fraction;
  int angle;
  int exact_angle;
  logic [TIME_WIDTH-1:0] timestamp;
  logic [31:0] peak_power;
  logic [31:0] noise_power;
  logic [31:0] fp_power;
  logic [31:0] fit_residual;
  longint correction;
  bit two_paths;
  int offset;
  mnr_model_complex_t weight[NUM_ANTENNAS][MODEL_RAKE_TAPS];
  int weight_shift;

  // Fit tables
  longint template[MODEL_FIT_PHASES][MODEL_FIT_TEMPLATE_TAPS];
  longint energy[MODEL_FIT_PHASES];
  longint one_weight[MODEL_FIT_PHASES];
  longint pair_weight[MODEL_FIT_PHASES][MODEL_FIT_GRID][3];

  function new();
    correction = 0;
    build_tables();
  endfunction

  // Template table of the specification, the shaped pulse delayed by f/8 sample
  localparam longint TEMPLATE_TABLE[MODEL_FIT_PHASES][MODEL_FIT_TEMPLATE_TAPS] = '{
      '{-16, 0, 77, 127, 77, 0, -16, 0},
      '{-14, -6, 66, 126, 87, 7, -17, -1},
      '{-12, -11, 55, 123, 97, 15, -18, -3},
      '{-10, -14, 44, 119, 105, 24, -18, -5},
      '{-7, -16, 34, 113, 113, 34, -16, -7},
      '{-5, -18, 24, 105, 119, 44, -14, -10},
      '{-3, -18, 15, 97, 123, 55, -11, -12},
      '{-1, -17, 7, 87, 126, 66, -6, -14}
  };

  static function longint floor_div(longint numerator, longint divisor);
    longint quotient = numerator / divisor;
    if ((numerator % divisor != 0) && ((numerator < 0) != (divisor < 0))) quotient--;
    return quotient;
  endfunction

  static function longint nearest(longint numerator, longint divisor);
    return floor_div(2 * numerator + divisor, 2 * divisor);
  endfunction

  // Take the templates from the table, then build the inverse Gram weights
  function void build_tables();
    for (int f = 0; f < MODEL_FIT_PHASES; f++) begin
      energy[f] = 0;
      for (int m = 0; m < MODEL_FIT_TEMPLATE_TAPS; m++) begin
        template[f][m] = TEMPLATE_TABLE[f][m];
        energy[f] += template[f][m] * template[f][m];
      end
      one_weight[f] = nearest(longint'(1) << 26, energy[f]);
    end
    for (int f1 = 0; f1 < MODEL_FIT_PHASES; f1++) begin
      for (int d = MODEL_FIT_MIN_GAP; d < MODEL_FIT_GRID; d++) begin
        int f2 = (f1 + d) % MODEL_FIT_PHASES;
        int shift = (f1 + d) / MODEL_FIT_PHASES;
        longint overlap = 0;
        longint determinant;
        for (int m = 0; m < MODEL_FIT_TEMPLATE_TAPS; m++)
        if (m - shift >= 0) overlap += template[f1][m] * template[f2][m-shift];
        determinant = energy[f1] * energy[f2] - overlap * overlap;
        pair_weight[f1][d][0] = nearest((longint'(1) << 26) * energy[f2], determinant);
        pair_weight[f1][d][1] = nearest((longint'(1) << 26) * energy[f1], determinant);
        pair_weight[f1][d][2] = nearest(-(longint'(1) << 27) * overlap, determinant);
      end
    end
  endfunction

  static function int bit_length(longint value);
    int length = 0;
    while (value > 0) begin
      length++;
      value >>= 1;
    end
    return length;
  endfunction

  // Rounded vertex of the parabola through three energies, 4 (c - a) / D in 1/64 sample
  static function int vertex(longint a, longint b, longint c);
    longint divisor = 2 * b - a - c;
    longint magnitude = (c > a) ? c - a : a - c;
    int rounded;
    if (divisor == 0) return 0;
    rounded = int'((floor_div(8 * magnitude, divisor) + 1) >>> 1);
    return (c < a) ? -rounded : rounded;
  endfunction

  // Least-squares fit of one and two pulses around the leading edge
  function void fit(mnr_model_engine engines[NUM_ANTENNAS], mnr_cfg_t cfg);
    int taps = engines[0].taps;
    longint window[NUM_ANTENNAS][MODEL_FIT_WINDOW][2];
    longint correlation[NUM_ANTENNAS][MODEL_FIT_GRID][2];
    longint power_of[MODEL_FIT_GRID];
    longint joined = 0;
    longint total = 0;
    longint best_one = 0;
    longint best_two = 0;
    longint best;
    longint gain;
    longint floor_level;
    longint residual;
    int scale;
    int exponent;
    int one_at = 0;
    int first_at = 0;
    int second_at = 0;
    int point;
    int position;
    bit any_two = 0;

    // Read the window and scale it to fill 16 bits
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int k = 0; k < MODEL_FIT_WINDOW; k++) begin
        mnr_model_complex_t h = engines[a].h(
            ((leading_tap - MODEL_FIT_WINDOW_START + k) % taps + taps) % taps
        );
        window[a][k][0] = h.i;
        window[a][k][1] = h.q;
        for (int c = 0; c < 2; c++)
        joined |= (window[a][k][c] < 0) ? -window[a][k][c] - 1 : window[a][k][c];
      end
    end
    scale = bit_length(joined) - MODEL_FIT_SCALE_BITS;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int k = 0; k < MODEL_FIT_WINDOW; k++) begin
        for (int c = 0; c < 2; c++) begin
          window[a][k][c] = (scale >= 0) ? window[a][k][c] >>> scale : window[a][k][c] <<< -scale;
          total += window[a][k][c] * window[a][k][c];
        end
      end
    end
    total = total >> 8;

    // Correlate every grid point with its template
    for (int j = 0; j < MODEL_FIT_GRID; j++) begin
      longint sum_power = 0;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        for (int c = 0; c < 2; c++) begin
          longint sum = 0;
          for (int m = 0; m < MODEL_FIT_TEMPLATE_TAPS; m++)
          sum += template[j%MODEL_FIT_PHASES][m] * window[a][j/MODEL_FIT_PHASES+m][c];
          correlation[a][j][c] = sum >>> 9;
          sum_power += correlation[a][j][c] * correlation[a][j][c];
        end
      end
      power_of[j] = sum_power >> 16;
    end

    // Take the best single path
    for (int j = 0; j < MODEL_FIT_GRID; j++) begin
      longint value = one_weight[j%MODEL_FIT_PHASES] * power_of[j];
      if (j == 0 || value > best_one) begin
        best_one = value;
        one_at   = j;
      end
    end

    // Take the best pair, the earliest first point and then second point on a tie
    for (int j1 = 0; j1 <= MODEL_FIT_FIRST_LIMIT; j1++) begin
      for (int j2 = j1 + MODEL_FIT_MIN_GAP; j2 < MODEL_FIT_GRID; j2++) begin
        longint value = pair_energy(correlation, power_of, j1, j2);
        if (!any_two || value > best_two) begin
          best_two  = value;
          first_at  = j1;
          second_at = j2;
          any_two   = 1;
        end
      end
    end

    // Keep the second path only when it explains more than 1/128 and eight taps of noise
    gain = best_two - best_one;
    exponent = 2 * int'(cfg.fp_shift) - 2 * scale - 5;
    floor_level = (exponent >= 0) ? noise <<< exponent : noise >>> -exponent;
    two_paths = gain > (best_two >>> 7) && gain > floor_level;
    point = two_paths ? first_at : one_at;
    best = two_paths ? best_two : best_one;

    // Refine the point with its neighbours, where both are candidates of the search
    offset = 0;
    if (!two_paths && one_at > 0 && one_at < MODEL_FIT_GRID - 1)
      offset = vertex(
          one_weight[(one_at-1)%MODEL_FIT_PHASES] * power_of[one_at-1],
          best_one,
          one_weight[(one_at+1)%MODEL_FIT_PHASES] * power_of[one_at+1]
      );
    if (two_paths && first_at > 0 && first_at < MODEL_FIT_FIRST_LIMIT &&
        second_at - first_at > MODEL_FIT_MIN_GAP) begin
      longint below = pair_energy(correlation, power_of, first_at - 1, second_at);
      longint above = pair_energy(correlation, power_of, first_at + 1, second_at);
      offset = vertex(below, best_two, above);
    end

    // Report the tap, the fraction and the residual
    position = MODEL_FIT_PHASES * point + offset + 32;
    tap = ((leading_tap - MODEL_FIT_GRID_START + position / 64) % taps + taps) % taps;
    fraction = position % 64 - 32;
    fp_power = 32'(power[tap]);
    residual = (total > best) ? total - best : 0;
    exponent = 2 * scale + 8 - 2 * int'(cfg.fp_shift);
    residual = (exponent >= 0) ? residual <<< exponent : residual >>> -exponent;
    fit_residual = (residual > MODEL_POWER_LIMIT) ? 32'hFFFF_FFFF : 32'(residual);
  endfunction

  // Two-path energy of grid points j1 < j2
  function longint pair_energy(const ref longint correlation[NUM_ANTENNAS][MODEL_FIT_GRID][2],
                               const ref longint power_of[MODEL_FIT_GRID], input int j1,
                               input int j2);
    longint overlap_sum = 0;
    int f1 = j1 % MODEL_FIT_PHASES;
    for (int a = 0; a < NUM_ANTENNAS; a++)
    for (int c = 0; c < 2; c++) overlap_sum += correlation[a][j1][c] * correlation[a][j2][c];
    overlap_sum = overlap_sum >>> 16;
    return pair_weight[f1][j2-j1][0] * power_of[j1] + pair_weight[f1][j2-j1][1] * power_of[j2] +
        pair_weight[f1][j2-j1][2] * overlap_sum;
  endfunction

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
    int distance;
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
    leading_tap = peak_tap;
    window_start = ((peak_tap + 1 - window) % taps + taps) % taps;
    for (int n = 0; n < window; n++) begin
      int t = (window_start + n) % taps;
      if (16 * power[t] > longint'(cfg.fp_noise_factor) * noise &&
          256 * power[t] > longint'(cfg.fp_peak_fraction) * peak) begin
        leading_tap = t;
        break;
      end
    end

    // Search the same window at the early level
    early_tap = peak_tap;
    for (int n = 0; n < window; n++) begin
      int t = (window_start + n) % taps;
      if (16 * power[t] > longint'(cfg.fp_noise_factor) * noise &&
          256 * power[t] > longint'(cfg.tamper_early_fraction) * peak) begin
        early_tap = t;
        break;
      end
    end
    fit(engines, cfg);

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

    // Count the first path from P_REF, within half a frame of it
    distance = ((tap - int'(cfg.p_ref)) % taps + taps) % taps;
    if (distance >= taps / 2) distance -= taps;
    timestamp = mnr_model_math::time_add(
        rmarker,
        longint'(UNITS_PER_SAMPLE) * (int'(cfg.p_ref) + distance) + fraction + correction -
            longint'(cfg.rx_ant_delay)
    );
    peak_power = 32'(peak);
    noise_power = 32'(noise);

    capture_weights(engines, cfg);
  endfunction

  static function longint magnitude_of(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // Shift toward zero, so that h and -h give weights of equal magnitude
  static function longint truncate_shift(longint value, int shift);
    return (value < 0) ? -((-value) >>> shift) : value >>> shift;
  endfunction

  // Scale the RAKE weights from the largest component at the eight taps
  function void capture_weights(mnr_model_engine engines[NUM_ANTENNAS], mnr_cfg_t cfg);
    int taps = engines[0].taps;
    longint largest = 0;
    int highest = 0;
    mnr_model_complex_t h[NUM_ANTENNAS][MODEL_RAKE_TAPS];

    // Find the largest magnitude and its leading one
    for (int n = 0; n < NUM_ANTENNAS; n++) begin
      for (int w = 0; w < MODEL_RAKE_TAPS; w++) begin
        h[n][w] = engines[n].h(((int'(cfg.p_ref) - 2 + w) % taps + taps) % taps);
        if (magnitude_of(h[n][w].i) > largest) largest = magnitude_of(h[n][w].i);
        if (magnitude_of(h[n][w].q) > largest) largest = magnitude_of(h[n][w].q);
      end
    end
    for (int b = 0; b < 63; b++) if (largest[b]) highest = b;
    weight_shift = ((highest > MODEL_RAKE_BITS - 1) ? highest - (MODEL_RAKE_BITS - 1) : 0) +
        int'(cfg.rake_shift);

    // Shift every component
    for (int n = 0; n < NUM_ANTENNAS; n++) begin
      for (int w = 0; w < MODEL_RAKE_TAPS; w++) begin
        weight[n][w].i = truncate_shift(h[n][w].i, weight_shift);
        weight[n][w].q = truncate_shift(h[n][w].q, weight_shift);
      end
    end
  endfunction

endclass
