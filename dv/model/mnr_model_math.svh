// Fixed-point helpers

localparam int MODEL_CORDIC_STEPS = 16;
localparam int MODEL_CORDIC_PHASE_BITS = 20;

class mnr_model_math;

  // Limit to a symmetric range
  static function longint saturate(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // Limit to the two's complement range of a width
  static function longint saturate_signed(longint value, int bits);
    longint high = (longint'(1) << (bits - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  // Keep the low bits as a signed value
  static function longint wrap(longint value, int bits);
    longint span = longint'(1) << bits;
    longint low = value & (span - 1);
    if (low >= (span >>> 1)) low -= span;
    return low;
  endfunction

  // Shift right with round half up
  static function longint round_shift(longint value, int shift);
    if (shift == 0) return value;
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  // Magnitude approximation of the detector
  static function longint magnitude(longint i, longint q);
    longint a = (i < 0) ? -i : i;
    longint b = (q < 0) ? -q : q;
    return (a > b) ? a + (b >>> 1) : b + (a >>> 1);
  endfunction

  // Exact angle in 2^-16 turn, rounded to nearest, for tolerance checks
  static function int angle16(longint i, longint q);
    real turns;
    if (i == 0 && q == 0) return 0;
    turns = $atan2(real'(q), real'(i)) / (2.0 * 3.14159265358979323846);
    return int'(wrap(longint'($floor(turns * 65536.0 + 0.5)), 16));
  endfunction

  // Step angle of the vectoring CORDIC in 2^-20 turn
  static function longint cordic_step(int step);
    real turns = $atan(1.0 / real'(longint'(1) << step)) / (2.0 * 3.14159265358979323846);
    return longint'($floor(turns * real'(longint'(1) << MODEL_CORDIC_PHASE_BITS) + 0.5));
  endfunction

  // Vectoring CORDIC on a signed input of the given width
  // Keep every step exact, because the design's 16-bit angle differs from
  // angle16 by a unit or two and the rates inherit that difference.
  static function int cordic_angle(longint i, longint q, int width);
    longint phase_mask = (longint'(1) << MODEL_CORDIC_PHASE_BITS) - 1;
    longint magnitude_i = (i < 0) ? -i : i;
    longint magnitude_q = (q < 0) ? -q : q;
    longint combined = magnitude_i | magnitude_q;
    longint x;
    longint y;
    longint phase = 0;
    int shift = 0;

    if (i == 0 && q == 0) return 0;

    // Normalize by the leading zeros of the input width
    while (shift < width && combined[width-1-shift] == 1'b0) shift++;
    x = i <<< shift;
    y = q <<< shift;

    // Fold the left half-plane
    if (x < 0) begin
      x = -x;
      y = -y;
      phase = longint'(1) << (MODEL_CORDIC_PHASE_BITS - 1);
    end

    // Rotate towards the x axis
    for (int step = 0; step < MODEL_CORDIC_STEPS; step++) begin
      longint x_shifted = x >>> step;
      longint y_shifted = y >>> step;
      if (y >= 0) begin
        x += y_shifted;
        y -= x_shifted;
        phase += cordic_step(step);
      end else begin
        x -= y_shifted;
        y += x_shifted;
        phase -= cordic_step(step);
      end
      phase &= phase_mask;
    end
    return int'(((phase + 8) >> 4) & 16'hFFFF);
  endfunction

  // Add a signed offset to a time
  static function logic [TIME_WIDTH-1:0] time_add(logic [TIME_WIDTH-1:0] base, longint offset);
    return TIME_WIDTH'(longint'(base) + offset);
  endfunction

  // Signed difference of two times
  static function longint time_diff(logic [TIME_WIDTH-1:0] later, logic [TIME_WIDTH-1:0] earlier);
    return wrap(longint'(later) - longint'(earlier), TIME_WIDTH);
  endfunction

endclass
