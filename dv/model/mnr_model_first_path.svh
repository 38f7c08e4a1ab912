// First path, angle and timestamp
//
// API
//   run(engines, cfg, rmarker)   search both estimates, set the fields below
//   power[t]                     p[t] in full precision
//   peak, peak_tap, noise, tap, fraction, angle, timestamp
//   peak_power, noise_power      register values, limited to 32 bits

class mnr_model_first_path;

  localparam longint REGISTER_LIMIT = 64'hFFFF_FFFF;

  longint power[];
  longint peak;
  int peak_tap;
  longint noise;
  int tap;
  int fraction;
  int angle;
  logic [TIME_WIDTH-1:0] timestamp;
  logic [31:0] peak_power;
  logic [31:0] noise_power;

  function void run(mnr_model_engine engines[NUM_ANTENNAS], mnr_cfg_t cfg,
                    logic [TIME_WIDTH-1:0] rmarker);
    int taps = engines[0].taps;
    int shift = int'(cfg.fp_shift);
    int count = 1 << cfg.fp_noise_log2;
    int window = int'(cfg.fp_window);
    longint sum = 0;
    mnr_model_complex_t a;
    mnr_model_complex_t b;

    // Form the combined power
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
      power[t] = value;
      if (value > peak) begin
        peak = value;
        peak_tap = t;
      end
    end

    // Average the noise window after the peak
    for (int n = 0; n < count; n++) begin
      int t = (peak_tap + int'(cfg.fp_noise_offset) + n) % taps;
      sum += power[t];
    end
    noise = sum >>> cfg.fp_noise_log2;

    // Search forward from the start of the window
    tap   = peak_tap;
    for (int n = window - 1; n >= 0; n--) begin
      int t = ((peak_tap - n) % taps + taps) % taps;
      if (16 * power[t] > longint'(cfg.fp_noise_factor) * noise &&
          256 * power[t] > longint'(cfg.fp_peak_fraction) * peak) begin
        tap = t;
        break;
      end
    end

    // Leave the fraction at zero without interpolation
    fraction = 0;

    a = engines[0].h(tap);
    b = engines[1].h(tap);
    angle = int'(mnr_model_math::wrap(
        mnr_model_math::angle16(
            a.i * b.i + a.q * b.q, a.q * b.i - a.i * b.q
        ) - longint'(cfg.angle_offset),
        16
    ));
    timestamp = mnr_model_math::time_add(
        rmarker, longint'(UNITS_PER_SAMPLE) * tap + fraction - longint'(cfg.rx_ant_delay));
    peak_power = 32'((peak > REGISTER_LIMIT) ? REGISTER_LIMIT : peak);
    noise_power = 32'((noise > REGISTER_LIMIT) ? REGISTER_LIMIT : noise);
  endfunction

endclass
