// Clock-level model of one notch

typedef struct {
  longint i;
  longint q;
} model_iq_t;

class notch_model;
  localparam int WINDOW_RECORDS = 256;
  localparam longint POWER_MIN = 1024;
  localparam int STEP_CLOCKS = 10;
  localparam int DECIDE_CLOCKS = 14;
  localparam int LOSE_CLOCKS = 15;
  localparam int FIND_CLOCKS = 35;
  localparam int SETTLE_RECORDS = 1024;
  localparam longint MASK32 = 64'hFFFF_FFFF;
  localparam int EVENT_RING = 64;

  // Configuration
  bit enable;
  int mu_shift;
  int freq_shift;
  longint find_level;
  longint lose_level;

  // Registers as seen during the current clock
  longint phase;
  longint frequency;
  bit track;
  longint estimate_i, estimate_q;

  // Settling after a find under freeze
  bit settle;
  int settle_count;
  bit restart_request;
  bit last_freeze;
  bit last_run;

  // Search window, the kind of the last record and lane 2 of the last searching record
  int count;
  longint lag_i, lag_q, power;
  bit last_kind;
  model_iq_t previous;

  // Events by clock: steps, loads, losses and deferred window decisions
  longint clock;
  bit step_due[EVENT_RING];
  longint step_value[EVENT_RING];
  bit load_due[EVENT_RING];
  longint load_value[EVENT_RING];
  bit load_frozen[EVENT_RING];
  bit lose_due[EVENT_RING];
  bit decide_due[EVENT_RING];
  bit decide_tone[EVENT_RING];
  bit decide_freeze[EVENT_RING];
  longint decide_lag_i[EVENT_RING], decide_lag_q[EVENT_RING];

  // Status registers of this clock
  bit status_track;
  longint status_frequency;
  bit status_restart;

  // Per-record values for the floating-point replay
  int last_index[3];
  bit last_track;

  static longint cos_table[512];
  static longint sin_table[512];
  static bit table_ready;

  function new();
    if (!table_ready) begin
      for (int index = 0; index < 512; index++) begin
        cos_table[index] = round_away(64.0 * $cos(2.0 * 3.14159265358979323846 * index / 512.0));
        sin_table[index] = round_away(64.0 * $sin(2.0 * 3.14159265358979323846 * index / 512.0));
      end
      table_ready = 1;
    end
    clock = 0;
    restart();
  endfunction

  static function longint round_away(real value);
    if (value >= 0.0) return longint'($floor(value + 0.5));
    return -longint'($floor(-value + 0.5));
  endfunction

  static function int bit_length(longint value);
    int length = 0;
    while (value > 0) begin
      length++;
      value = value >> 1;
    end
    return length;
  endfunction

  static function longint ones(longint value);
    return value < 0 ? -1 - value : value;
  endfunction

  static function longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  // Vectoring CORDIC of the receive control guide
  static function longint cordic_angle(longint in_i, longint in_q, int width);
    longint x, y, phase_sum, next_x, next_y, step_angle;
    longint top;
    int shift;
    if (in_i == 0 && in_q == 0) return 0;
    top = magnitude(in_i) | magnitude(in_q);
    shift = width - bit_length(top);
    x = in_i <<< shift;
    y = in_q <<< shift;
    phase_sum = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      phase_sum = 64'd1 << 19;
    end
    for (int step = 0; step < 16; step++) begin
      step_angle = round_away(1048576.0 * $atan(1.0 / real'(64'd1 << step)) /
                              (2.0 * 3.14159265358979323846));
      if (y >= 0) begin
        next_x = x + (y >>> step);
        next_y = y - (x >>> step);
        phase_sum += step_angle;
      end else begin
        next_x = x - (y >>> step);
        next_y = y + (x >>> step);
        phase_sum -= step_angle;
      end
      x = next_x;
      y = next_y;
      phase_sum &= (64'd1 << 20) - 1;
    end
    return ((phase_sum + 8) >> 4) & 16'hFFFF;
  endfunction

  function void restart();
    phase = 0;
    frequency = 0;
    track = 0;
    estimate_i = 0;
    estimate_q = 0;
    count = 0;
    lag_i = 0;
    lag_q = 0;
    power = 0;
    last_kind = 0;
    previous = '{0, 0};
    settle = 0;
    settle_count = 0;
    for (int slot = 0; slot < EVENT_RING; slot++) begin
      step_due[slot] = 0;
      load_due[slot] = 0;
      lose_due[slot] = 0;
      decide_due[slot] = 0;
    end
  endfunction

  // Register values at the start of this clock
  function void begin_clock();
    int slot = int'(clock % EVENT_RING);
    restart_request = last_run && last_freeze && settle && settle_count == SETTLE_RECORDS - 1 &&
        !lose_due[slot];
    if (load_due[slot]) begin
      frequency = load_value[slot];
      track = 1;
      settle = load_frozen[slot];
      settle_count = 0;
    end else begin
      if (lose_due[slot]) begin
        track = 0;
        settle = 0;
        settle_count = 0;
      end else if (settle) begin
        settle = settle_count != SETTLE_RECORDS - 1;
        settle_count++;
      end
      if (step_due[slot]) frequency = (frequency + step_value[slot]) & MASK32;
    end
    step_due[slot] = 0;
    load_due[slot] = 0;
    lose_due[slot] = 0;
    status_track = track;
    status_frequency = frequency >> 16;
    status_restart = restart_request;
  endfunction

  function void schedule_step(longint value);
    int slot = int'((clock + STEP_CLOCKS) % EVENT_RING);
    step_due[slot] = 1;
    step_value[slot] = value;
  endfunction

  // Run one clock, returning the output samples of the record that enters
  function void run_clock(bit enable_in, bit all_valid, bit freeze, bit find_allow,
                          model_iq_t samples[3], output model_iq_t outputs[3]);
    int slot;
    longint sum_i, sum_q;
    begin_clock();
    slot = int'(clock % EVENT_RING);

    // Decide a window that closed seven clocks ago
    if (decide_due[slot]) begin
      decide_due[slot] = 0;
      if (enable_in && enable) begin
        if (!track && decide_tone[slot] && find_allow) begin
          longint shifted_i, shifted_q, angle;
          int shift = bit_length(ones(decide_lag_i[slot]) | ones(decide_lag_q[slot])) - 15;
          if (shift < 0) shift = 0;
          shifted_i = decide_lag_i[slot] >>> shift;
          shifted_q = decide_lag_q[slot] >>> shift;
          angle = cordic_angle(shifted_i, shifted_q, 16);
          load_due[int'((clock + FIND_CLOCKS - DECIDE_CLOCKS) % EVENT_RING)] = 1;
          load_value[int'((clock + FIND_CLOCKS - DECIDE_CLOCKS) % EVENT_RING)] = angle << 16;
          load_frozen[int'((clock + FIND_CLOCKS - DECIDE_CLOCKS) % EVENT_RING)] = decide_freeze[slot];
        end else if (track && !decide_tone[slot] && !decide_freeze[slot]) begin
          lose_due[int'((clock + LOSE_CLOCKS - DECIDE_CLOCKS) % EVENT_RING)] = 1;
        end
      end
    end

    last_freeze = freeze;
    last_run = enable_in && enable;
    if (!(enable_in && enable)) begin
      outputs = samples;
      last_track = 0;
      restart();
      clock++;
      return;
    end

    // Phasors and mixing
    sum_i = 0;
    sum_q = 0;
    for (int lane = 0; lane < 3; lane++) begin
      longint theta = (phase + lane * frequency) & MASK32;
      int index = int'((((theta + (64'd1 << 22)) & MASK32) >> 23) & 511);
      last_index[lane] = index;
      sum_i += samples[lane].i * cos_table[index] + samples[lane].q * sin_table[index];
      sum_q += samples[lane].q * cos_table[index] - samples[lane].i * sin_table[index];
    end

    // Steer from the estimate before its update
    if (track && all_valid && (!freeze || settle)) begin
      longint sum16_i = sum_i >>> 7, sum16_q = sum_q >>> 7;
      longint est16_i = estimate_i >>> 9, est16_q = estimate_q >>> 9;
      longint detector = sum16_q * est16_i - sum16_i * est16_q;
      int length = bit_length(ones(est16_i) | ones(est16_q));
      schedule_step(((detector <<< 26) >>> (2 * length + freq_shift)) & MASK32);
    end

    // Estimate and subtraction
    if (track) begin
      estimate_i = estimate_i + ((16 * sum_i) >>> mu_shift) - ((3 * estimate_i) >>> mu_shift);
      estimate_q = estimate_q + ((16 * sum_q) >>> mu_shift) - ((3 * estimate_q) >>> mu_shift);
    end else begin
      estimate_i = 0;
      estimate_q = 0;
    end
    last_track = track;
    begin
      longint remod_i = estimate_i >>> 8, remod_q = estimate_q >>> 8;
      int exponent = bit_length(ones(remod_i) | ones(remod_q)) - 8;
      if (exponent < 0) exponent = 0;
      for (int lane = 0; lane < 3; lane++) begin
        longint c = cos_table[last_index[lane]], s = sin_table[last_index[lane]];
        longint mantissa_i = remod_i >>> exponent, mantissa_q = remod_q >>> exponent;
        longint value_i = samples[lane].i -
            ((((mantissa_i * c - mantissa_q * s) <<< exponent) + 128) >>> 8);
        longint value_q = samples[lane].q -
            ((((mantissa_i * s + mantissa_q * c) <<< exponent) + 128) >>> 8);
        outputs[lane].i = value_i > 127 ? 127 : value_i < -127 ? -127 : value_i;
        outputs[lane].q = value_q > 127 ? 127 : value_q < -127 ? -127 : value_q;
      end
    end

    // Window sums, over all lane pairs while searching and over lanes 1 and 0 while tracking
    if (track != last_kind) begin
      count = 0;
      lag_i = 0;
      lag_q = 0;
      power = 0;
    end
    last_kind = track;
    if (all_valid) begin
      longint closing_power = 0;
      if (track) begin
        lag_i += samples[1].i * samples[0].i + samples[1].q * samples[0].q;
        lag_q += samples[1].q * samples[0].i - samples[1].i * samples[0].q;
        power += samples[1].i * samples[1].i + samples[1].q * samples[1].q;
      end else begin
        model_iq_t earlier = previous;
        for (int lane = 0; lane < 3; lane++) begin
          lag_i += samples[lane].i * earlier.i + samples[lane].q * earlier.q;
          lag_q += samples[lane].q * earlier.i - samples[lane].i * earlier.q;
          power += samples[lane].i * samples[lane].i + samples[lane].q * samples[lane].q;
          earlier = samples[lane];
        end
        previous = samples[2];
        closing_power = samples[2].i * samples[2].i + samples[2].q * samples[2].q;
      end
      count++;
      if (count == WINDOW_RECORDS) begin
        longint larger = ones(lag_i) > ones(lag_q) ? ones(lag_i) : ones(lag_q);
        longint smaller = ones(lag_i) > ones(lag_q) ? ones(lag_q) : ones(lag_i);
        longint level = track ? lose_level : find_level;
        longint least = track ? POWER_MIN : 3 * POWER_MIN;
        int decide_slot = int'((clock + DECIDE_CLOCKS) % EVENT_RING);
        decide_due[decide_slot] = 1;
        decide_tone[decide_slot] = power >= least &&
            (larger + (smaller >> 1)) >= level * (power >> 8);
        decide_freeze[decide_slot] = freeze;

        decide_lag_i[decide_slot] = lag_i;
        decide_lag_q[decide_slot] = lag_q;
        count = 0;
        lag_i = 0;
        lag_q = 0;
        power = closing_power;
      end
    end
    if (track) previous = '{0, 0};

    // Advance the phase for the next clock
    phase = (phase + 3 * frequency) & MASK32;
    clock++;
  endfunction

endclass
