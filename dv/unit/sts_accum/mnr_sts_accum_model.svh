// Sequence estimate reference, from the specification

class mnr_sts_accum_model;

  typedef struct {
    longint i;
    longint q;
  } value_t;

  // Frame geometry and configuration
  int taps;
  int pulses;
  int p_ref;
  int s_pre;
  int sequence_frame;
  int polarity[];

  // Sequence estimate and the reference sums of every block
  value_t estimate[NUM_ANTENNAS][STS_TAPS];
  value_t block_sum[NUM_ANTENNAS][3];
  longint record_values[$];
  bit complete;

  // Search and check results
  longint power[STS_TAPS];
  longint peak;
  int peak_tap;
  longint floor_power;
  int first_tap;
  int early_tap;
  int frame_tap;
  int distance;
  int early_distance;
  int target_tap;
  int early_target_tap;
  longint target_power;
  bit late;
  bit early;
  bit low_power;

  function new(int code_length, int sts_pulses, int reference_tap, int offset, int last_frame,
               int bits[]);
    taps = 8 * code_length;
    pulses = sts_pulses;
    p_ref = reference_tap;
    s_pre = offset;
    sequence_frame = last_frame + 5;
    polarity = new[bits.size()];
    foreach (bits[p]) polarity[p] = bits[p] ? -1 : 1;
    foreach (estimate[a, u]) estimate[a][u] = '{i: 0, q: 0};
    foreach (block_sum[a, d]) block_sum[a][d] = '{i: 0, q: 0};
    complete = 0;
  endfunction

  // Window position of a label, with the frame difference taken modulo 2^16
  function longint position(int frame_number, int tap);
    int frames = int'(16'(frame_number - sequence_frame));
    if (frames >= 32768) frames -= 65536;
    return longint'(taps) * frames + tap - (p_ref - s_pre);
  endfunction

  // Take the reference sums when the block's last reference tap has passed
  function void close_block(longint k);
    int last_tap = (s_pre + 1 > STS_TAPS - 1) ? STS_TAPS - 1 : s_pre + 1;
    if (k % STS_TAPS == last_tap && (k / STS_TAPS) % STS_PULSES_PER_BLOCK == STS_PULSES_PER_BLOCK - 1)
    begin
      foreach (block_sum[a, d]) begin
        record_values.push_back(block_sum[a][d].i);
        record_values.push_back(block_sum[a][d].q);
      end
      foreach (block_sum[a, d]) block_sum[a][d] = '{i: 0, q: 0};
    end
  endfunction

  // A tap passed over by a skip
  function void push_skip(int frame_number, int tap);
    longint k = position(frame_number, tap);
    if (complete || k < 0 || k >= longint'(STS_TAPS) * pulses) return;
    if (k < STS_TAPS) foreach (estimate[a]) estimate[a][k] = '{i: 0, q: 0};
    close_block(k);
  endfunction

  // One lane of both antennas
  function void push_lane(mnr_label_t label, mnr_iq8_t x[NUM_ANTENNAS],
                          bit sample_valid[NUM_ANTENNAS]);
    longint k;
    int p;
    int u;
    if (complete || label.repeat_tap) return;
    k = position(label.frame, label.tap);
    if (k >= longint'(STS_TAPS) * pulses - 1) complete = 1;
    if (k < 0 || k >= longint'(STS_TAPS) * pulses) return;
    p = int'(k / STS_TAPS);
    u = int'(k % STS_TAPS);
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      bit usable = label.valid && sample_valid[a];
      longint xi = polarity[p] * int'(x[a].i);
      longint xq = polarity[p] * int'(x[a].q);
      if (p == 0) estimate[a][u] = usable ? '{i: xi, q: xq} : '{i: 0, q: 0};
      else if (usable) begin
        estimate[a][u].i += xi;
        estimate[a][u].q += xq;
      end
      for (int d = 0; d < 3; d++) begin
        if (usable && u == s_pre - 1 + d) begin
          block_sum[a][d].i += xi;
          block_sum[a][d].q += xq;
        end
      end
    end
    close_block(k);
  endfunction

  function longint modulo(longint value, longint base);
    longint result = value % base;
    return (result < 0) ? result + base : result;
  endfunction

  // Search the estimate and make the check
  function void check(mnr_cfg_t cfg, int code_weight, int frames, int fp_tap, int fp_early_tap,
                      longint fp_power);
    int count = 1 << cfg.fp_noise_log2;
    int window;
    longint sum = 0;
    longint copies;
    bit [255:0] left;
    bit [255:0] right;

    peak = -1;
    for (int u = 0; u < STS_TAPS; u++) begin
      power[u] = 0;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        longint h_i = estimate[a][u].i >>> STS_POWER_SHIFT;
        longint h_q = estimate[a][u].q >>> STS_POWER_SHIFT;
        power[u] += h_i * h_i + h_q * h_q;
      end
      if (power[u] > peak) begin
        peak = power[u];
        peak_tap = u;
      end
    end
    for (int u = 0; u < count; u++) sum += power[u];
    floor_power = sum >> cfg.fp_noise_log2;

    window = (int'(cfg.fp_window) < peak_tap + 1) ? int'(cfg.fp_window) : peak_tap + 1;
    first_tap = peak_tap;
    for (int u = peak_tap + 1 - window; u <= peak_tap; u++) begin
      if (16 * power[u] > longint'(cfg.fp_noise_factor) * floor_power &&
          256 * power[u] > longint'(cfg.fp_peak_fraction) * peak) begin
        first_tap = u;
        break;
      end
    end
    early_tap = peak_tap;
    for (int u = peak_tap + 1 - window; u <= peak_tap; u++) begin
      if (16 * power[u] > longint'(cfg.fp_noise_factor) * floor_power &&
          16 * power[u] > 192 * floor_power &&
          256 * power[u] > longint'(cfg.tamper_early_fraction) * peak) begin
        early_tap = u;
        break;
      end
    end
    frame_tap = int'(modulo(p_ref - s_pre + first_tap, taps));

    distance  = int'(modulo(frame_tap - fp_tap, taps));
    if (distance >= taps / 2) distance -= taps;
    late = distance > int'(cfg.tamper_late_taps);
    target_tap = int'(modulo(fp_tap - p_ref + s_pre, taps));
    early_target_tap = int'(modulo(fp_early_tap - p_ref + s_pre, taps));
    early_distance = int'(modulo(early_tap - early_target_tap, taps));
    if (early_distance >= taps / 2) early_distance -= taps;
    early = -early_distance > int'(cfg.tamper_early_taps);

    target_power = (target_tap < STS_TAPS) ? power[target_tap] : 0;
    copies = ((frames > DELIM_SYMBOLS) ? frames - DELIM_SYMBOLS : 0) * code_weight;
    left = (256'(target_power) * 256'(copies) * 256'(copies)) << 16;
    right = (256'(cfg.tamper_power_fraction) * 256'(fp_power) * 256'(pulses) * 256'(pulses))
        << (2 * int'(cfg.fp_shift));
    low_power = left < right;
  endfunction

  // Header origin: frame before the header frame and the origin tap
  function void header_origin(int last_frame, output int frame_before, output int origin);
    longint offset = 32 * (taps / 8) + longint'(STS_TAPS) * pulses + p_ref - 2;
    frame_before = int'((longint'(last_frame) + offset / taps) & 16'hFFFF);
    origin = int'(offset % taps);
  endfunction

endclass
