// Acquisition detector and rate computation
//
// API
//   evaluate(engines, cfg)  scan D_A + D_B of all taps, set the fields below
//   detect, peak, peak_tap, total, sum
//   angle, carrier_rate, clock_rate   from the sum at the peak tap

class mnr_model_detector;

  bit detect;
  longint peak;
  int peak_tap;
  longint total;
  mnr_model_complex_t sum;
  int angle;
  logic signed [31:0] carrier_rate;
  logic signed [31:0] clock_rate;

  // Constant table entry for 1 / (8L)
  static function longint reciprocal(int code_len);
    return longint'(real'(1 << 24) / real'(SAMPLES_PER_ELEMENT * code_len) + 0.5);
  endfunction

  function void evaluate(mnr_model_engine engines[NUM_ANTENNAS], mnr_cfg_t cfg);
    int taps = engines[0].taps;
    peak = -1;
    peak_tap = 0;
    total = 0;

    // Scan all taps
    for (int t = 0; t < taps; t++) begin
      mnr_model_complex_t a = engines[0].d(t);
      mnr_model_complex_t b = engines[1].d(t);
      longint magnitude = mnr_model_math::magnitude(a.i + b.i, a.q + b.q);
      total += magnitude;
      if (magnitude > peak) begin
        peak = magnitude;
        peak_tap = t;
        sum.i = a.i + b.i;
        sum.q = a.q + b.q;
      end
    end

    // Compare against both thresholds
    detect = (peak >= longint'(cfg.acq_threshold));
    if (cfg.cfar_enable && 16 * longint'(taps) * peak < longint'(cfg.acq_alpha) * total) detect = 0;

    // Convert the peak angle into rates
    angle = mnr_model_math::angle16(sum.i, sum.q);
    carrier_rate = 32'((longint'(angle) * reciprocal(taps / SAMPLES_PER_ELEMENT)) >>> 8);
    clock_rate = 32'((longint'(carrier_rate) * longint'(cfg.clock_ratio)) >>> 16);
  endfunction

endclass
