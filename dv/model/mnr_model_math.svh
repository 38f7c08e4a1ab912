// Fixed-point helpers

class mnr_model_math;

  // Limit to a symmetric range
  static function longint saturate(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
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

  // Angle in 2^-16 turn, rounded to nearest
  // The exact angle stands in for the CORDIC, so a design CORDIC can differ
  // in the last bits.
  static function int angle16(longint i, longint q);
    real turns;
    if (i == 0 && q == 0) return 0;
    turns = $atan2(real'(q), real'(i)) / (2.0 * 3.14159265358979323846);
    return int'(wrap(longint'(turns * 65536.0), 16));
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
