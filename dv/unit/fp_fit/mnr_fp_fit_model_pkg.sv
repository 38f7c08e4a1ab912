// First-path fit model

package mnr_fp_fit_model_pkg;

  localparam int WINDOW_TAPS = 15;
  localparam int WINDOW_LEAD = 7;
  localparam int GRID_LEAD = 4;
  localparam int POINTS = 64;
  localparam int PAIR_FIRST_POINTS = 40;
  localparam int SPACING_MIN = 4;
  localparam int ANTENNAS = 2;
  localparam longint LIMIT32 = 64'hFFFF_FFFF;

  // Pulse templates as printed in the specification
  localparam int TEMPLATE[8][8] = '{
      '{-16, 0, 77, 127, 77, 0, -16, 0},
      '{-14, -6, 66, 126, 87, 7, -17, -1},
      '{-12, -11, 55, 123, 97, 15, -18, -3},
      '{-10, -14, 44, 119, 105, 24, -18, -5},
      '{-7, -16, 34, 113, 113, 34, -16, -7},
      '{-5, -18, 24, 105, 119, 44, -14, -10},
      '{-3, -18, 15, 97, 123, 55, -11, -12},
      '{-1, -17, 7, 87, 126, 66, -6, -14}
  };

  typedef struct {
    int scale;
    longint energy;
    longint single_best;
    int single_point;
    longint pair_best;
    int pair_first;
    int pair_second;
    bit two_paths;
    int point;
    int offset;
    longint residual;
  } fit_t;

  // Divide rounding toward minus infinity
  function automatic longint floor_div(longint a, longint b);
    longint q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
    return q;
  endfunction

  function automatic longint nearest(longint a, longint b);
    return floor_div(2 * a + b, 2 * b);
  endfunction

  function automatic longint template_energy(int f);
    longint e = 0;
    for (int m = 0; m < 8; m++) e += TEMPLATE[f][m] * TEMPLATE[f][m];
    return e;
  endfunction

  function automatic longint overlap(int f1, int d);
    int f2 = (f1 + d) % 8;
    int q = (f1 + d) / 8;
    longint r = 0;
    for (int m = 0; m < 8; m++) begin
      if (m - q >= 0 && m - q < 8) r += TEMPLATE[f1][m] * TEMPLATE[f2][m-q];
    end
    return r;
  endfunction

  // Energy of one grid point from its power
  function automatic longint single_energy(longint power[POINTS], int j);
    return nearest(longint'(1) << 26, template_energy(j % 8)) * power[j];
  endfunction

  // Energy of a pair of grid points from their correlations
  function automatic longint pair_energy(longint ci[POINTS][ANTENNAS], longint cq[POINTS][ANTENNAS],
                                         longint power[POINTS], int j1, int j2);
    int f1 = j1 % 8;
    int d = j2 - j1;
    longint e1 = template_energy(f1);
    longint e2 = template_energy((f1 + d) % 8);
    longint r = overlap(f1, d);
    longint det = e1 * e2 - r * r;
    longint mixed = 0;
    for (int a = 0; a < ANTENNAS; a++) begin
      mixed += ci[j1][a] * ci[j2][a] + cq[j1][a] * cq[j2][a];
    end
    mixed = mixed >>> 16;
    return nearest(e2 <<< 26, det) * power[j1] + nearest(e1 <<< 26, det) * power[j2] + nearest(-r <<< 27, det) * mixed;
  endfunction

  // Parabola vertex in 1/64 sample, rounded half away from zero
  function automatic int vertex(longint lower, longint center, longint upper);
    longint slope = upper - lower;
    longint curvature = 2 * center - lower - upper;
    longint magnitude = (slope < 0) ? -slope : slope;
    int rounded;
    if (curvature <= 0) return 0;
    rounded = int'((8 * magnitude / curvature + 1) / 2);
    return (slope < 0) ? -rounded : rounded;
  endfunction

  // Bit length of the OR of all magnitudes
  function automatic int spread_length(longint hi[WINDOW_TAPS][ANTENNAS], longint hq[WINDOW_TAPS][ANTENNAS]);
    longint spread = 0;
    int length = 0;
    for (int k = 0; k < WINDOW_TAPS; k++) begin
      for (int a = 0; a < ANTENNAS; a++) begin
        spread |= (hi[k][a] >= 0) ? hi[k][a] : -hi[k][a] - 1;
        spread |= (hq[k][a] >= 0) ? hq[k][a] : -hq[k][a] - 1;
      end
    end
    while (spread != 0) begin
      length++;
      spread = spread >> 1;
    end
    return length;
  endfunction

  function automatic longint scaled(longint x, int s);
    return (s >= 0) ? (x >>> s) : (x <<< (-s));
  endfunction

  // Fit of one window, following the specification step by step
  function automatic fit_t fit(longint hi[WINDOW_TAPS][ANTENNAS], longint hq[WINDOW_TAPS][ANTENNAS],
                               longint noise_floor, int fp_shift);
    fit_t result;
    longint yi[WINDOW_TAPS][ANTENNAS];
    longint yq[WINDOW_TAPS][ANTENNAS];
    longint ci[POINTS][ANTENNAS];
    longint cq[POINTS][ANTENNAS];
    longint power[POINTS];
    longint sum;
    longint gain;
    longint noise;
    longint chosen;
    longint leftover;
    int v;
    int u;

    // Scale the window
    result.scale = spread_length(hi, hq) - 15;
    sum = 0;
    for (int k = 0; k < WINDOW_TAPS; k++) begin
      for (int a = 0; a < ANTENNAS; a++) begin
        yi[k][a] = scaled(hi[k][a], result.scale);
        yq[k][a] = scaled(hq[k][a], result.scale);
        sum += yi[k][a] * yi[k][a] + yq[k][a] * yq[k][a];
      end
    end
    result.energy = sum >> 8;

    // Correlate every grid point
    for (int j = 0; j < POINTS; j++) begin
      power[j] = 0;
      for (int a = 0; a < ANTENNAS; a++) begin
        longint accumulate_i = 0;
        longint accumulate_q = 0;
        for (int m = 0; m < 8; m++) begin
          accumulate_i += TEMPLATE[j%8][m] * yi[j/8+m][a];
          accumulate_q += TEMPLATE[j%8][m] * yq[j/8+m][a];
        end
        ci[j][a] = accumulate_i >>> 9;
        cq[j][a] = accumulate_q >>> 9;
        power[j] += ci[j][a] * ci[j][a] + cq[j][a] * cq[j][a];
      end
      power[j] = power[j] >> 16;
    end

    // One path
    for (int j = 0; j < POINTS; j++) begin
      longint energy = single_energy(power, j);
      if (j == 0 || energy > result.single_best) begin
        result.single_best  = energy;
        result.single_point = j;
      end
    end

    // Two paths
    for (int j1 = 0; j1 < PAIR_FIRST_POINTS; j1++) begin
      for (int j2 = j1 + SPACING_MIN; j2 < POINTS; j2++) begin
        longint energy = pair_energy(ci, cq, power, j1, j2);
        if ((j1 == 0 && j2 == SPACING_MIN) || energy > result.pair_best) begin
          result.pair_best   = energy;
          result.pair_first  = j1;
          result.pair_second = j2;
        end
      end
    end

    // Decide and form the residual
    gain = result.pair_best - result.single_best;
    v = 2 * fp_shift - 2 * result.scale - 5;
    if (noise_floor == 0) noise = 0;
    else if (v > 30) noise = longint'(1) << 62;
    else if (v >= 0) noise = noise_floor << v;
    else noise = noise_floor >> (-v);
    result.two_paths = (gain > (result.pair_best >>> 7)) && (gain > noise);
    result.point = result.two_paths ? result.pair_first : result.single_point;

    // Refine the winner with its grid neighbours
    result.offset = 0;
    if (result.two_paths) begin
      if (result.pair_first > 0 && result.pair_first < PAIR_FIRST_POINTS - 1 &&
          result.pair_second - result.pair_first > SPACING_MIN)
        result.offset = vertex(
            pair_energy(
                ci, cq, power, result.pair_first - 1, result.pair_second
            ),
            result.pair_best,
            pair_energy(
                ci, cq, power, result.pair_first + 1, result.pair_second)
        );
    end else if (result.single_point > 0 && result.single_point < POINTS - 1) begin
      result.offset = vertex(
          single_energy(
              power, result.single_point - 1
          ),
          result.single_best,
          single_energy(
              power, result.single_point + 1)
      );
    end
    chosen   = result.two_paths ? result.pair_best : result.single_best;
    leftover = result.energy - chosen;
    if (leftover < 0) leftover = 0;
    u = 2 * result.scale + 8 - 2 * fp_shift;
    if (u >= 0) result.residual = leftover << u;
    else if (-u >= 63) result.residual = 0;
    else result.residual = leftover >> (-u);
    if (result.residual > LIMIT32) result.residual = LIMIT32;
    return result;
  endfunction

endpackage
