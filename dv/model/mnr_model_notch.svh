// Adaptive notch model

typedef struct {
  longint i;
  longint q;
} mnr_model_notch_iq_t;

class mnr_model_notch;

  localparam int TABLE_SIZE = 512;
  localparam int WINDOW_RECORDS = 256;
  localparam int STEP_DELAY = 10;
  localparam int LOSE_DELAY = 15;
  localparam int FIND_DELAY = 35;
  localparam int DECISION_DELAY = 14;
  localparam int SETTLE_RECORDS = 1024;
  localparam int SEARCH_LANES = 3;
  localparam int SAMPLE_LIMIT = 255;
  localparam int ANGLE_WIDTH = 16;
  localparam longint WORD_MASK = 64'hFFFF_FFFF;

  static int cosine_table[TABLE_SIZE];
  static int sine_table[TABLE_SIZE];
  static bit table_ready;

  int mu_shift;
  int freq_shift;
  int find_level;
  int lose_level;
  bit enable;

  // NCO, estimate and state
  longint phase;
  longint frequency;
  longint estimate_i;
  longint estimate_q;
  bit tracking;
  bit was_tracking;
  int record;
  int find_record;

  // Settling after a find under the freeze, as the first and last steering record
  int settle_first;
  int settle_last;
  bit settle_freeze;
  bit restart_request;

  // Search window, with lane 2 of the last valid searching record
  int window_count;
  longint lag_i;
  longint lag_q;
  longint power;
  longint last_i;
  longint last_q;

  // Decisions in flight, by the record from which they act
  longint pending_steps[int];
  longint pending_find[int];
  bit pending_lose[int];

  function new(int mu_shift = 6, int freq_shift = 8, int find_level = 205, int lose_level = 192,
               bit enable = 1);
    this.mu_shift = mu_shift;
    this.freq_shift = freq_shift;
    this.find_level = find_level;
    this.lose_level = lose_level;
    this.enable = enable;
    if (!table_ready) fill_table();
    restart();
  endfunction

  // Round half away from zero
  static function int round_away(real value);
    return (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
  endfunction

  static function void fill_table();
    for (int index = 0; index < TABLE_SIZE; index++) begin
      real angle = 2.0 * 3.14159265358979323846 * real'(index) / real'(TABLE_SIZE);
      cosine_table[index] = round_away(64.0 * $cos(angle));
      sine_table[index]   = round_away(64.0 * $sin(angle));
    end
    table_ready = 1;
  endfunction

  // Count the significant bits of a non-negative value
  static function int bit_length(longint value);
    int length = 0;
    while (value != 0) begin
      value = value >> 1;
      length++;
    end
    return length;
  endfunction

  // Fold a negative value to -1 - z, as v(z) of the notch rules does
  static function longint folded(longint value);
    return (value < 0) ? -1 - value : value;
  endfunction

  static function longint saturate(longint value);
    if (value > SAMPLE_LIMIT) return SAMPLE_LIMIT;
    if (value < -SAMPLE_LIMIT - 1) return -SAMPLE_LIMIT - 1;
    return value;
  endfunction

  function void restart();
    phase = 0;
    frequency = 0;
    estimate_i = 0;
    estimate_q = 0;
    tracking = 0;
    was_tracking = 0;
    record = 0;
    find_record = -1;
    settle_first = -1;
    settle_last = -1;
    settle_freeze = 0;
    restart_request = 0;
    clear_window();
    pending_steps.delete();
    pending_find.delete();
    pending_lose.delete();
  endfunction

  function void clear_window();
    window_count = 0;
    lag_i = 0;
    lag_q = 0;
    power = 0;
    last_i = 0;
    last_q = 0;
  endfunction

  function bit found();
    return tracking;
  endfunction

  function bit settling();
    return settle_first >= 0 && record >= settle_first && record <= settle_last;
  endfunction

  // Upper 16 bits of F, as NOTCH_STATUS reports them
  function int frequency_units();
    return int'((frequency >> 16) & 16'hFFFF);
  endfunction

  // Run one record. find_allow is the level in the decision clock of a window that closes here.
  function void run(input mnr_model_notch_iq_t x[NUM_LANES], input bit valid, input bit freeze,
                    input bit find_allow, output mnr_model_notch_iq_t y[NUM_LANES]);
    longint mixed_i = 0;
    longint mixed_q = 0;
    longint next_i;
    longint next_q;
    longint reduced_i;
    longint reduced_q;
    longint mantissa_i;
    longint mantissa_q;
    int exponent;
    int cosine[NUM_LANES];
    int sine[NUM_LANES];

    if (!enable) begin
      y = x;
      return;
    end

    // Apply the decisions due at this record
    if (pending_steps.exists(record)) begin
      frequency = (frequency + pending_steps[record]) & WORD_MASK;
      pending_steps.delete(record);
    end
    if (pending_lose.exists(record)) begin
      tracking = 0;
      settle_first = -1;
      settle_last = -1;
      pending_lose.delete(record);
    end
    if (pending_find.exists(record)) begin
      tracking = 1;
      find_record = record;
      frequency = pending_find[record];
      pending_find.delete(record);
    end

    // Request a restart in the record after a settling that ended under the freeze
    restart_request = 0;
    if (settle_first >= 0 && record == settle_last + 1) begin
      restart_request = settle_freeze;
      settle_first = -1;
      settle_last = -1;
    end

    // A change between searching and tracking starts a new window with this record
    if (record > 0 && tracking != was_tracking) clear_window();
    was_tracking = tracking;

    // Look up the phasors and mix down
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      longint theta = (phase + longint'(lane) * frequency) & WORD_MASK;
      int index = int'(((theta + (longint'(1) << 22)) >> 23) % TABLE_SIZE);
      cosine[lane] = cosine_table[index];
      sine[lane]   = sine_table[index];
      mixed_i += x[lane].i * cosine[lane] + x[lane].q * sine[lane];
      mixed_q += x[lane].q * cosine[lane] - x[lane].i * sine[lane];
    end

    // Steer from the estimate before its update
    if (record == settle_last) settle_freeze = freeze;
    if (tracking && valid && (!freeze || settling())) begin
      longint mixed12_i = mixed_i >>> 6;
      longint mixed12_q = mixed_q >>> 6;
      longint estimate12_i = estimate_i >>> 8;
      longint estimate12_q = estimate_q >>> 8;
      longint advance = mixed12_q * estimate12_i - mixed12_i * estimate12_q;
      int length = bit_length(folded(estimate12_i) | folded(estimate12_q));
      longint step = ((advance <<< 26) >>> (2 * length + freq_shift)) & WORD_MASK;
      int due = record + STEP_DELAY;
      if (pending_steps.exists(due)) pending_steps[due] = (pending_steps[due] + step) & WORD_MASK;
      else pending_steps[due] = step;
    end

    // Update the estimate
    if (tracking) begin
      next_i = estimate_i + ((16 * mixed_i) >>> mu_shift) - ((3 * estimate_i) >>> mu_shift);
      next_q = estimate_q + ((16 * mixed_q) >>> mu_shift) - ((3 * estimate_q) >>> mu_shift);
    end else begin
      next_i = 0;
      next_q = 0;
    end

    // Split into mantissa and exponent
    reduced_i = next_i >>> 8;
    reduced_q = next_q >>> 8;
    exponent  = bit_length(folded(reduced_i) | folded(reduced_q)) - 8;
    if (exponent < 0) exponent = 0;
    mantissa_i = reduced_i >>> exponent;
    mantissa_q = reduced_q >>> exponent;

    // Mix the estimate back up and subtract
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      longint back_i = mantissa_i * cosine[lane] - mantissa_q * sine[lane];
      longint back_q = mantissa_i * sine[lane] + mantissa_q * cosine[lane];
      y[lane].i = saturate(x[lane].i - (((back_i <<< exponent) + 128) >>> 8));
      y[lane].q = saturate(x[lane].q - (((back_q <<< exponent) + 128) >>> 8));
    end
    estimate_i = next_i;
    estimate_q = next_q;

    // Sum the window, over all lane pairs while searching
    if (valid && !tracking) begin
      lag_i += x[0].i * last_i + x[0].q * last_q;
      lag_q += x[0].q * last_i - x[0].i * last_q;
      for (int lane = 1; lane < NUM_LANES; lane++) begin
        lag_i += x[lane].i * x[lane-1].i + x[lane].q * x[lane-1].q;
        lag_q += x[lane].q * x[lane-1].i - x[lane].i * x[lane-1].q;
      end
      for (int lane = 0; lane < NUM_LANES; lane++)
      power += x[lane].i * x[lane].i + x[lane].q * x[lane].q;
      last_i = x[NUM_LANES-1].i;
      last_q = x[NUM_LANES-1].q;
    end else if (valid) begin
      lag_i += x[1].i * x[0].i + x[1].q * x[0].q;
      lag_q += x[1].q * x[0].i - x[1].i * x[0].q;
      power += x[1].i * x[1].i + x[1].q * x[1].q;
    end
    if (tracking) begin
      last_i = 0;
      last_q = 0;
    end
    if (valid) begin
      longint last_power = x[NUM_LANES-1].i * x[NUM_LANES-1].i + x[NUM_LANES-1].q * x[NUM_LANES-1].q;
      window_count++;
      if (window_count == WINDOW_RECORDS) decide(freeze, find_allow, last_power);
    end

    phase = (phase + 3 * frequency) & WORD_MASK;
    record++;
  endfunction

  // Close the window at this record. A searching window carries the power of its last sample
  // into the next one, whose first lag product reaches back to it.
  function void decide(bit freeze, bit find_allow, longint last_power);
    longint larger = folded(lag_i);
    longint smaller = folded(lag_q);
    longint swap;
    bit tone;
    int level = tracking ? lose_level : find_level;
    int lanes = tracking ? 1 : SEARCH_LANES;

    if (smaller > larger) begin
      swap = larger;
      larger = smaller;
      smaller = swap;
    end
    tone = power >= 1024 * lanes && larger + (smaller >> 1) >= longint'(level) * (power >> 8);

    if (!tracking && tone && find_allow) begin
      int shift = bit_length(folded(lag_i) | folded(lag_q)) - 15;
      int angle;
      if (shift < 0) shift = 0;
      angle = mnr_model_math::cordic_angle(lag_i >>> shift, lag_q >>> shift, ANGLE_WIDTH);
      pending_find[record+FIND_DELAY] = longint'(angle) << 16;

      // A find under the freeze steers through it for a while
      if (freeze) begin
        settle_first = record + FIND_DELAY;
        settle_last  = record + FIND_DELAY + SETTLE_RECORDS - 1;
      end
    end else if (tracking && !tone && !freeze) pending_lose[record+LOSE_DELAY] = 1;

    window_count = 0;
    lag_i = 0;
    lag_q = 0;
    power = tracking ? 0 : last_power;
  endfunction

endclass

// Two notches of one antenna in cascade
class mnr_model_notch_pair;

  localparam int ALLOW_CLOCKS = 512;

  mnr_model_notch first;
  mnr_model_notch second;
  int found_run;

  function new(int mu_shift, int freq_shift, int find_level, int lose_level, bit [1:0] enable);
    first = new(mu_shift, freq_shift, find_level, lose_level, enable[0]);
    second = new(mu_shift, freq_shift, find_level, lose_level, enable[1]);
    found_run = 0;
  endfunction

  // Notch 1 may find once notch 0 has tracked through the 512 clocks before its decision, which
  // falls 14 clocks after the record; the model takes notch 0's state of the record instead.
  function void run(input mnr_model_notch_iq_t x[NUM_LANES], input bit valid, input bit freeze,
                    output mnr_model_notch_iq_t y[NUM_LANES]);
    mnr_model_notch_iq_t middle[NUM_LANES];
    bit allow;
    first.run(x, valid, freeze, 1'b1, middle);
    found_run = first.found() ? found_run + 1 : 0;
    allow = !first.enable || found_run > ALLOW_CLOCKS;
    second.run(middle, valid, freeze, allow, y);
  endfunction

  function bit restart_request();
    return first.restart_request || second.restart_request;
  endfunction

endclass
