// Acquisition detector and rate computation

localparam int MODEL_ACQ_CORDIC_WIDTH = ACQ_D_WIDTH + 1;

class mnr_model_detector;

  bit detect;
  longint peak;
  int peak_tap;
  longint total;
  longint refused_total;
  longint grid_total[SAMPLES_PER_ELEMENT];
  int entries;
  mnr_model_complex_t sum;
  int angle;
  logic signed [31:0] carrier_rate;
  logic signed [31:0] clock_rate;
  int jump_offset;

  // Constant table entry round(2^24 / (8L)), zero outside the code lengths
  static function longint reciprocal(int code_len);
    longint numerator = longint'(1) << 24;
    longint divisor = longint'(SAMPLES_PER_ELEMENT) * code_len;
    if (code_len < CODE_LEN_MIN || code_len > CODE_LEN_MAX) return 0;
    return (2 * numerator + divisor) / (2 * divisor);
  endfunction

  static function void rates(int code_len, logic signed [31:0] rate, int angle, logic [15:0] ratio,
                             ref logic signed [31:0] carrier_rate,
                             ref logic signed [31:0] clock_rate);
    longint step = (mnr_model_math::wrap(longint'(angle), 16) * reciprocal(code_len)) >>> 8;
    carrier_rate = 32'(longint'(rate) + step);
    clock_rate   = 32'((longint'(carrier_rate) * longint'(ratio)) >>> 16);
  endfunction

  function void open();
    peak = -1;
    peak_tap = 0;
    total = 0;
    refused_total = 0;
    foreach (grid_total[g]) grid_total[g] = 0;
    entries = 0;
    sum = '0;
  endfunction

  // The first entry in arrival order keeps a tie
  function void add(int tap, mnr_model_complex_t d);
    longint magnitude = mnr_model_math::magnitude(d.i, d.q);
    total += magnitude;
    grid_total[tap%SAMPLES_PER_ELEMENT] += magnitude;
    entries++;
    if (magnitude > peak) begin
      peak = magnitude;
      peak_tap = tap;
      sum = d;
    end
  endfunction

  function void decide(mnr_cfg_t cfg, logic signed [31:0] rate);
    int code_len = int'(cfg.code_len);
    int taps = SAMPLES_PER_ELEMENT * code_len;
    int grid = int'(cfg.p_ref) % SAMPLES_PER_ELEMENT;

    // Compare against both thresholds
    detect = (entries > 0) && (peak >= longint'(cfg.acq_threshold));
    if (cfg.cfar_enable && 128 * longint'(code_len) * peak < longint'(cfg.acq_alpha) * total)
      detect = 0;

    // Convert the peak angle into rates
    angle = mnr_model_math::cordic_angle(sum.i, sum.q, MODEL_ACQ_CORDIC_WIDTH);
    rates(code_len, rate, angle, cfg.clock_ratio, carrier_rate, clock_rate);
    jump_offset = ((int'(cfg.p_ref) - peak_tap) % taps + taps) % taps;

    // Sum the taps on the grid through P_REF and on either side of it
    refused_total = grid_total[grid] + grid_total[(grid + 1) % SAMPLES_PER_ELEMENT] +
        grid_total[(grid + SAMPLES_PER_ELEMENT - 1) % SAMPLES_PER_ELEMENT];
  endfunction

endclass
