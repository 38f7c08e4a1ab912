// Sequence estimate and consistency check

localparam int MODEL_STS_POWER_SHIFT = 4;

class mnr_model_sts;

  int taps;
  int pulses;
  int window_start;
  int sequence_frame;
  int code_weight;
  int polarity[$];
  bit armed;
  bit complete;
  int skips;
  int repeats;
  string slips;
  mnr_model_complex_t estimate[NUM_ANTENNAS][STS_TAPS];

  longint power[STS_TAPS];
  longint peak;
  int peak_tap;
  longint noise;
  longint sequence_power;
  int tap;
  int early_tap;
  int frame_tap;
  bit early;
  bit late;
  bit low_power;
  bit tamper;
  real power_ratio;

  function new(mnr_model_frame frame);
    mnr_model_keystream keystream = new();
    taps = frame.symbol_samples();
    pulses = frame.sts_pulses();
    window_start = int'(frame.cfg.p_ref) - int'(frame.cfg.sts_offset);
    code_weight = 0;
    foreach (frame.code[k]) if (frame.code[k] != 0) code_weight++;
    keystream.polarities(frame.key, frame.nonce, frame.counter, pulses, polarity);
    foreach (estimate[a, u]) estimate[a][u] = '0;
    armed = 0;
    complete = (pulses == 0);
    skips = 0;
    repeats = 0;
    slips = "";
    tamper = 0;
    power_ratio = 0.0;
  endfunction

  // The sequence starts on the boundary four guard frames after RMARKER
  function void start(int last_frame);
    sequence_frame = last_frame + 1 + GUARD_SYMBOLS;
    armed = (pulses != 0);
  endfunction

  // Position of a tap counted from the first sample of the window of pulse 0
  function longint position(int frame_number, int frame_tap_number);
    return longint'(taps) * (frame_number - sequence_frame) + frame_tap_number - window_start;
  endfunction

  // Write or add one lane, or zero a tap that the first pulse period cannot fill
  function void put(longint k, mnr_iq8_t x[NUM_ANTENNAS], bit present);
    int pulse = int'(k / STS_PULSE_SPACING);
    int u = int'(k % STS_PULSE_SPACING);
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      mnr_model_complex_t value = (pulse == 0) ? '0 : estimate[a][u];
      if (present) begin
        value.i += polarity[pulse] * int'(x[a].i);
        value.q += polarity[pulse] * int'(x[a].q);
      end
      estimate[a][u].i = mnr_model_math::wrap(value.i, STS_EST_WIDTH);
      estimate[a][u].q = mnr_model_math::wrap(value.q, STS_EST_WIDTH);
    end
  endfunction

  function void push(mnr_model_label_t label, mnr_iq8_t x[NUM_ANTENNAS], bit sample_valid);
    longint   k;
    mnr_iq8_t none[NUM_ANTENNAS];
    if (!armed || complete) return;
    foreach (none[a]) none[a] = '0;

    // Zero a skipped tap of the first pulse period
    if (label.skip) begin
      k = position(label.skip_frame, label.skip_tap);
      if (k >= 0 && k < STS_PULSE_SPACING) put(k, none, 0);
      if (k >= 0) begin
        skips++;
        slips = {
          slips, $sformatf(" skip k %0d (frame %0d tap %0d)", k, label.skip_frame, label.skip_tap)
        };
      end
    end
    if (label.repeat_tap) begin
      if (position(label.frame, label.tap) >= 0) begin
        repeats++;
        slips = {
          slips,
          $sformatf(
              " repeat k %0d (frame %0d tap %0d)",
              position(
                  label.frame, label.tap
              ),
              label.frame,
              label.tap
          )
        };
      end
      return;
    end

    k = position(label.frame, label.tap);
    if (k >= longint'(STS_PULSE_SPACING) * pulses) begin
      complete = 1;
      return;
    end
    if (k < 0) return;
    if (!label.valid || !sample_valid) begin
      if (k < STS_PULSE_SPACING) put(k, none, 0);
      return;
    end
    put(k, x, 1);
  endfunction

  // Search the sequence estimate by the preamble's leading-edge rules, without wrapping
  function void search(mnr_cfg_t cfg);
    int count = 1 << cfg.fp_noise_log2;
    int first;
    longint sum = 0;

    peak = -1;
    for (int u = 0; u < STS_TAPS; u++) begin
      power[u] = 0;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        longint h_i = estimate[a][u].i >>> MODEL_STS_POWER_SHIFT;
        longint h_q = estimate[a][u].q >>> MODEL_STS_POWER_SHIFT;
        power[u] += h_i * h_i + h_q * h_q;
      end
      if (power[u] > peak) begin
        peak = power[u];
        peak_tap = u;
      end
    end

    // Take the floor from the taps furthest ahead of P_REF
    for (int u = 0; u < count; u++) sum += power[u];
    noise = sum >>> cfg.fp_noise_log2;

    tap   = peak_tap;
    first = peak_tap + 1 - int'(cfg.fp_window);
    if (first < 0) first = 0;
    for (int u = first; u <= peak_tap; u++) begin
      if (16 * power[u] > longint'(cfg.fp_noise_factor) * noise &&
          256 * power[u] > longint'(cfg.fp_peak_fraction) * peak) begin
        tap = u;
        break;
      end
    end

    // Search the same window again at the early level
    early_tap = peak_tap;
    for (int u = first; u <= peak_tap; u++) begin
      if (16 * power[u] > longint'(cfg.fp_noise_factor) * noise &&
          16 * power[u] > 192 * noise &&
          256 * power[u] > longint'(cfg.tamper_early_fraction) * peak) begin
        early_tap = u;
        break;
      end
    end
    frame_tap = ((window_start + tap) % taps + taps) % taps;
  endfunction

  // Compare the first paths and the power per pulse at the preamble's first path
  function void check(mnr_cfg_t cfg, int frames, int fp_tap, int fp_early_tap, longint fp_power);
    int offset = ((fp_tap - window_start) % taps + taps) % taps;
    int early_offset = ((fp_early_tap - window_start) % taps + taps) % taps;
    int difference;
    int early_difference;
    logic [127:0] copies = 128'(frames - DELIM_SYMBOLS) * 128'(code_weight);
    logic [127:0] sequence_side;
    logic [127:0] preamble_side;

    search(cfg);

    // Distance of t_s after t_p on the circular frame
    difference = ((frame_tap - fp_tap) % taps + taps) % taps;
    if (difference >= taps / 2) difference -= taps;
    late = difference > int'(cfg.tamper_late_taps);

    // Distance of the early tap from the preamble's early tap
    early_difference = ((early_tap - early_offset) % taps + taps) % taps;
    if (early_difference >= taps / 2) early_difference -= taps;
    early = -early_difference > int'(cfg.tamper_early_taps);

    // Weigh both powers per coherent pulse copy, wide enough to stay exact
    sequence_power = (offset < STS_TAPS) ? power[offset] : 0;
    sequence_side = (128'(1) << 16) * 128'(sequence_power) * copies * copies;
    preamble_side = 128'(cfg.tamper_power_fraction) * 128'(fp_power) * 128'(pulses) *
        128'(pulses) * (128'(1) << (2 * int'(cfg.fp_shift)));
    low_power = sequence_side < preamble_side;
    power_ratio = (preamble_side == 0) ? 0.0 :
        real'(cfg.tamper_power_fraction) / 256.0 * real'(sequence_side) / real'(preamble_side);
    tamper = early || late || low_power;
  endfunction

endclass
