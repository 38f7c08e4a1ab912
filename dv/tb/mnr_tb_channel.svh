// Air channel between two instances

class mnr_tb_channel;
  localparam real NOMINAL_PERIOD_PS = 1.0e6 / 332.8;
  localparam real SAMPLE_RATE_HZ = 998.4e6;
  localparam int HALF_TAPS = 16;
  localparam real KAISER_BETA = 6.0;
  localparam int WINDOW_STEPS = 1024;

  // A position closer than this to a whole sample is taken as the sample itself, so that a
  // whole-sample delay between equal clocks copies the DAC stream bit for bit
  localparam real SNAP_SAMPLES = 1.0e-9;

  // Clock of each instance, set by the testbench top before the first edge
  static real period_ps[2] = '{NOMINAL_PERIOD_PS, NOMINAL_PERIOD_PS};
  static real phase_ps[2] = '{0.0, 0.0};
  static real offset_ppm[2] = '{0.0, 0.0};
  static real window[];

  mnr_tb_dac_monitor source;
  int source_index;
  int sink_index;
  real delay_ps;
  real gain;
  real carrier_hz;
  real carrier_turns;

  // Carrier steps over spans of source stream positions, in turns and turns per sample from the
  // first position of the span
  longint step_first[$];
  longint step_last[$];
  real step_turns[$];
  real step_rate[$];

  function new(mnr_tb_dac_monitor source, int source_index, int sink_index);
    this.source = source;
    this.source_index = source_index;
    this.sink_index = sink_index;
    delay_ps = 100.0 * NOMINAL_PERIOD_PS / 3.0;
    gain = 1.0;
    carrier_hz = 0.0;
    carrier_turns = 0.0;
    if (window.size() == 0) fill_window();
  endfunction

  // Give an instance its clock offset and the phase of its first edge
  static function void set_clock(int index, real ppm, real phase);
    offset_ppm[index] = ppm;
    period_ps[index]  = NOMINAL_PERIOD_PS / (1.0 + ppm * 1.0e-6);
    phase_ps[index]   = phase;
  endfunction

  // Change the offset of a running clock from its next edge on, and delay the edges after it by
  // skew. The next edge may already be scheduled, so it keeps its time and the clock never jumps.
  static function void retime(int index, real ppm, real skew, real now_ps);
    longint unsigned half = longint'($floor((now_ps - phase_ps[index]) / (period_ps[index] / 2.0)));
    real pending_ps;

    // Find the first edge after now
    if (half < 1) half = 1;
    while (real'(edge_ps(index, half)) <= now_ps) half++;
    while (half > 1 && real'(edge_ps(index, half - 1)) > now_ps) half--;
    pending_ps = real'(edge_ps(index, half));

    // Keep that edge and run the new period from it
    offset_ppm[index] = ppm;
    period_ps[index] = NOMINAL_PERIOD_PS / (1.0 + ppm * 1.0e-6);
    phase_ps[index] = pending_ps + skew - real'(half) * period_ps[index] / 2.0;
  endfunction

  // Time of clock edge h, counting both edges from 1. Rising edge 2c + 1 is clock c.
  static function longint unsigned edge_ps(int index, longint unsigned half);
    return longint'(phase_ps[index] + real'(half) * period_ps[index] / 2.0);
  endfunction

  // Time of stream sample n (3 x clock + lane)
  static function real sample_ps(int index, real sample);
    return phase_ps[index] + (sample / 3.0 + 0.5) * period_ps[index];
  endfunction

  static function real sample_at_ps(int index, real time_ps);
    return ((time_ps - phase_ps[index]) / period_ps[index] - 0.5) * 3.0;
  endfunction

  // Delay in nominal samples, gain in 1/64, carrier from CLOCK_RATIO and a start phase in turns
  function void configure(real samples, int gain_64, int clock_ratio, real turns);
    delay_ps = samples * NOMINAL_PERIOD_PS / 3.0;
    gain = real'(gain_64) / 64.0;
    carrier_hz = SAMPLE_RATE_HZ * 65536.0 / real'(clock_ratio);
    carrier_turns = turns;
  endfunction

  function void add_phase_step(longint first_index, longint last_index, real turns,
                               real turns_per_sample = 0.0);
    step_first.push_back(first_index);
    step_last.push_back(last_index);
    step_turns.push_back(turns);
    step_rate.push_back(turns_per_sample);
  endfunction

  function void clear_steps();
    step_first.delete();
    step_last.delete();
    step_turns.delete();
    step_rate.delete();
  endfunction

  // Modified Bessel function of order zero, by its series
  static function real bessel_i0(real x);
    real term = 1.0;
    real sum = 1.0;
    for (int k = 1; k < 40; k++) begin
      term = term * (x / (2.0 * real'(k))) * (x / (2.0 * real'(k)));
      sum += term;
    end
    return sum;
  endfunction

  // Tabulate the Kaiser window over half its length
  static function void fill_window();
    real scale = bessel_i0(KAISER_BETA);
    window = new[HALF_TAPS * WINDOW_STEPS + 2];
    foreach (window[step]) begin
      real ratio = real'(step) / real'(HALF_TAPS * WINDOW_STEPS);
      window[step] = (ratio >= 1.0) ? 0.0 :
          bessel_i0(KAISER_BETA * $sqrt(1.0 - ratio * ratio)) / scale;
    end
  endfunction

  static function real window_at(real distance);
    real position = ((distance < 0.0) ? -distance : distance) * real'(WINDOW_STEPS);
    int  step = int'($floor(position));
    real weight = position - real'(step);
    if (step >= HALF_TAPS * WINDOW_STEPS) return 0.0;
    return window[step] * (1.0 - weight) + window[step+1] * weight;
  endfunction

  function logic signed [7:0] saturate(real value);
    longint rounded = longint'($floor(value + 0.5));
    if (rounded > 127) return 8'sd127;
    if (rounded < -128) return -8'sd128;
    return 8'(rounded);
  endfunction

  // Band-limited value of the source DAC stream at a fractional stream position
  function real interpolate(real position);
    longint base = longint'($floor(position));
    real fraction = position - real'(base);
    real sine;
    real sum = 0.0;

    // The DAC samples around the position must have been recorded already
    if (base + longint'(HALF_TAPS) >= 3 * longint'(source.sys.cycle))
      mnr_tb_log::fail("channel delay too short for the interpolator");

    // Snap to a whole sample
    if (fraction < SNAP_SAMPLES) return real'(source.sample_at(base));
    if (fraction > 1.0 - SNAP_SAMPLES) return real'(source.sample_at(base + 1));

    // Sum the windowed sinc over the taps around the position
    sine = $sin(3.14159265358979 * fraction) / 3.14159265358979;
    for (int tap = -HALF_TAPS + 1; tap <= HALF_TAPS; tap++) begin
      logic signed [7:0] value = source.sample_at(base + longint'(tap));
      real distance = fraction - real'(tap);
      if (value == 0) continue;
      sum += real'(value) * ((tap % 2 == 0) ? sine : -sine) / distance * window_at(distance);
    end
    return sum;
  endfunction

  // ADC sample n of the sink: the source signal one flight earlier, turned by the carrier offset
  function mnr_pkg::mnr_iq8_t sample (longint index);
    real arrival_ps = sample_ps(sink_index, real'(index));
    real position = sample_at_ps(source_index, arrival_ps - delay_ps);
    real value = gain * interpolate(position);
    real turns = carrier_hz * (offset_ppm[source_index] - offset_ppm[sink_index]) * 1.0e-18 *
        arrival_ps + carrier_turns;
    foreach (step_first[span])
    if (position >= real'(step_first[span]) && position <= real'(step_last[span]))
      turns += step_turns[span] + (position - real'(step_first[span])) * step_rate[span];
    turns = turns - $floor(turns);
    return {
      saturate(value * $cos(2.0 * 3.14159265358979 * turns)),
      saturate(value * $sin(2.0 * 3.14159265358979 * turns))
    };
  endfunction
endclass
