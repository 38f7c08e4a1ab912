// Adaptive notch model

typedef struct {
  longint i;
  longint q;
} mnr_model_notch_iq_t;

typedef enum int {
  MNR_NOTCH_SEARCH,
  MNR_NOTCH_TUNE,
  MNR_NOTCH_TRACK
} mnr_model_notch_state_e;

// One notch, record by record
class mnr_model_notch;

  localparam int TABLE_SIZE = 512;
  localparam int STEP_DELAY = 10;
  localparam int LOSE_DELAY = 15;
  localparam int TUNE_GROUPS = 4;
  localparam int TUNE_GROUP_RECORDS = 8;
  localparam int TUNE_RECORDS = TUNE_GROUPS * TUNE_GROUP_RECORDS;
  localparam int TRACK_DELAY = 72;
  localparam int SETTLE_RECORDS = 1024;
  localparam int TRACK_WINDOW_RECORDS = 256;
  localparam longint TRACK_POWER_MIN = 3072;
  localparam int BIN_SHIFT = 26;
  localparam int SAMPLE_LIMIT = 127;
  localparam int ANGLE_WIDTH = 16;
  localparam longint WORD_MASK = 64'hFFFF_FFFF;

  static int cosine_table[TABLE_SIZE];
  static int sine_table[TABLE_SIZE];
  static bit table_ready;

  int mu_shift;
  int freq_shift;
  int lose_level;
  bit enable;

  // NCO, estimate and state
  longint phase;
  longint frequency;
  longint estimate_i;
  longint estimate_q;
  mnr_model_notch_state_e state;
  bit took_searching;
  int record;
  int find_record;

  // Tuning from its first record, with the group sums of D
  int tune_first;
  int tune_bin;
  longint tuned_frequency;
  longint group_i[TUNE_GROUPS];
  longint group_q[TUNE_GROUPS];

  // Settling after a find under the freeze, as the first and last steering record
  int settle_first;
  int settle_last;
  bit settle_freeze;
  bit restart_request;

  // Tracking window
  int window_count;
  longint window_power;

  // Steps and loses in flight, by the record from which they act
  longint pending_steps[int];
  bit pending_lose[int];

  function new(int mu_shift = 6, int freq_shift = 8, int lose_level = 32, bit enable = 1);
    this.mu_shift = mu_shift;
    this.freq_shift = freq_shift;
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
    if (value < -SAMPLE_LIMIT) return -SAMPLE_LIMIT;
    return value;
  endfunction

  function void restart();
    phase = 0;
    frequency = 0;
    estimate_i = 0;
    estimate_q = 0;
    state = MNR_NOTCH_SEARCH;
    took_searching = 0;
    record = 0;
    find_record = -1;
    tune_first = -1;
    tune_bin = 0;
    tuned_frequency = 0;
    settle_first = -1;
    settle_last = -1;
    settle_freeze = 0;
    restart_request = 0;
    window_count = 0;
    window_power = 0;
    pending_steps.delete();
    pending_lose.delete();
  endfunction

  function bit found();
    return state == MNR_NOTCH_TRACK;
  endfunction

  function bit searching();
    return state == MNR_NOTCH_SEARCH;
  endfunction

  function bit settling();
    return settle_first >= 0 && record >= settle_first && record <= settle_last;
  endfunction

  // Upper 16 bits of F, as NOTCH_STATUS reports them
  function int frequency_units();
    return int'((frequency >> 16) & 16'hFFFF);
  endfunction

  // Tune to a bin of the search from a record of this notch on
  function void start_tune(int first, int bin);
    tune_first = first;
    tune_bin   = bin;
  endfunction

  // Apply the decisions due at this record
  function void apply_events();
    if (pending_steps.exists(record)) begin
      frequency = (frequency + pending_steps[record]) & WORD_MASK;
      pending_steps.delete(record);
    end
    if (pending_lose.exists(record)) begin
      state = MNR_NOTCH_SEARCH;
      settle_first = -1;
      settle_last = -1;
      pending_lose.delete(record);
    end
    if (record == tune_first) begin
      state = MNR_NOTCH_TUNE;
      frequency = longint'(tune_bin) << BIN_SHIFT;
      group_i = '{default: 0};
      group_q = '{default: 0};
    end
    if (state == MNR_NOTCH_TUNE && record == tune_first + TRACK_DELAY) begin
      state = MNR_NOTCH_TRACK;
      frequency = tuned_frequency;
      find_record = record;
      tune_first = -1;
      window_count = 0;
      window_power = 0;
    end
  endfunction

  // Angle of the lag sum of the group sums, and the tracking frequency it gives
  function void finish_tune();
    longint lag_i = 0;
    longint lag_q = 0;
    int shift;
    int angle;
    for (int group = 1; group < TUNE_GROUPS; group++) begin
      longint now_i = group_i[group] >>> 8;
      longint now_q = group_q[group] >>> 8;
      longint before_i = group_i[group-1] >>> 8;
      longint before_q = group_q[group-1] >>> 8;
      lag_i += now_i * before_i + now_q * before_q;
      lag_q += now_q * before_i - now_i * before_q;
    end
    shift = bit_length(folded(lag_i) | folded(lag_q)) - 15;
    if (shift < 0) shift = 0;
    angle = mnr_model_math::cordic_angle(lag_i >>> shift, lag_q >>> shift, ANGLE_WIDTH);
    if (angle >= 32768) angle -= 65536;
    tuned_frequency = ((longint'(tune_bin) << BIN_SHIFT) + ((longint'(10923) * angle) >>> 2)) &
        WORD_MASK;
  endfunction

  // Run one record
  function void run(input mnr_model_notch_iq_t x[NUM_LANES], input bit valid, input bit freeze,
                    output mnr_model_notch_iq_t y[NUM_LANES]);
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

    restart_request = 0;
    if (!enable) begin
      y = x;
      took_searching = 0;
      return;
    end
    apply_events();
    took_searching = searching();

    // Request a restart in the record after a settling that ended under the freeze
    if (settle_first >= 0 && record == settle_last + 1) begin
      restart_request = settle_freeze;
      settle_first = -1;
      settle_last = -1;
    end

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
    if (state == MNR_NOTCH_TRACK && valid && (!freeze || settling())) begin
      longint mixed10_i = mixed_i >>> 7;
      longint mixed10_q = mixed_q >>> 7;
      longint estimate10_i = estimate_i >>> 9;
      longint estimate10_q = estimate_q >>> 9;
      longint advance = mixed10_q * estimate10_i - mixed10_i * estimate10_q;
      int length = bit_length(folded(estimate10_i) | folded(estimate10_q));
      longint step = ((advance <<< 26) >>> (2 * length + freq_shift)) & WORD_MASK;
      int due = record + STEP_DELAY;
      if (pending_steps.exists(due)) pending_steps[due] = (pending_steps[due] + step) & WORD_MASK;
      else pending_steps[due] = step;
    end

    // Sum D over the tuning groups and measure the offset after the last one
    if (state == MNR_NOTCH_TUNE && record < tune_first + TUNE_RECORDS) begin
      int group = (record - tune_first) / TUNE_GROUP_RECORDS;
      if (valid) begin
        group_i[group] += mixed_i;
        group_q[group] += mixed_q;
      end
      if (record == tune_first + TUNE_RECORDS - 1) begin
        finish_tune();

        // A find under the freeze steers through it for a while
        if (freeze) begin
          settle_first = tune_first + TRACK_DELAY;
          settle_last  = tune_first + TRACK_DELAY + SETTLE_RECORDS - 1;
        end
      end
    end

    // Update the estimate
    if (state == MNR_NOTCH_TRACK) begin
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

    // Close a tracking window on the power of the estimate
    if (state == MNR_NOTCH_TRACK && valid) begin
      for (int lane = 0; lane < NUM_LANES; lane++)
      window_power += x[lane].i * x[lane].i + x[lane].q * x[lane].q;
      window_count++;
      if (window_count == TRACK_WINDOW_RECORDS) begin
        longint tone_i = estimate_i >>> 6;
        longint tone_q = estimate_q >>> 6;
        bit tone = window_power >= TRACK_POWER_MIN &&
            768 * (tone_i * tone_i + tone_q * tone_q) >= longint'(lose_level) * window_power;
        if (!tone && !freeze) pending_lose[record+LOSE_DELAY] = 1;
        window_count = 0;
        window_power = 0;
      end
    end

    phase = (phase + 3 * frequency) & WORD_MASK;
    record++;
  endfunction

endclass

// Search engine of one antenna: running spectra of 64-sample blocks of the input of notch 1
class mnr_model_notch_search;

  localparam int BINS = 64;
  localparam int BLOCK_STRIDE = 67;
  localparam int BLOCK_RECORDS = 22;
  localparam int FIRST_DECISION_BLOCK = 4;
  localparam int DECISION_DELAY = 160;
  localparam longint POWER_MIN = 2048;
  localparam int NONE = -1;

  typedef struct {
    int record;
    bit tone;
    int bin;
  } decision_t;

  int find_level;

  // Run from record start for its target, with the decisions that wait for their clocks
  bit active;
  int start;
  int target;
  decision_t decisions[$];
  longint bin_power[BINS];
  longint block_i[BINS];
  longint block_q[BINS];

  function new(int find_level = 80);
    this.find_level = find_level;
    restart();
  endfunction

  function void restart();
    active = 0;
    start  = 0;
    target = NONE;
    decisions.delete();
  endfunction

  static function int reverse6(int value);
    int result = 0;
    for (int position = 0; position < 6; position++)
    if (value[position]) result |= 1 << (5 - position);
    return result;
  endfunction

  // Transform one block in place and add its bin powers to the leaky sums
  function void transform_block();
    for (int stage = 0; stage < 6; stage++) begin
      int half = 32 >> stage;
      for (int group = 0; group < BINS; group += 2 * half)
      for (int t = 0; t < half; t++) begin
        int top = group + t;
        int bottom = group + t + half;
        int index = t << (stage + 3);
        longint cosine = longint'(mnr_model_notch::cosine_table[index]);
        longint sine = longint'(mnr_model_notch::sine_table[index]);
        longint difference_i = block_i[top] - block_i[bottom];
        longint difference_q = block_q[top] - block_q[bottom];
        longint turned_i = difference_i * cosine + difference_q * sine;
        longint turned_q = difference_q * cosine - difference_i * sine;
        block_i[top] = (block_i[top] + block_i[bottom] + 1) >>> 1;
        block_q[top] = (block_q[top] + block_q[bottom] + 1) >>> 1;
        block_i[bottom] = (turned_i + 64) >>> 7;
        block_q[bottom] = (turned_q + 64) >>> 7;
      end
    end
    for (int bin = 0; bin < BINS; bin++) begin
      int slot = reverse6(bin);
      bin_power[bin] = bin_power[bin] - (bin_power[bin] >> 3) + block_i[slot] * block_i[slot] +
          block_q[slot] * block_q[slot];
    end
  endfunction

  // Pick the strongest bin pair of the sums, for the decision at a later record
  function decision_t decide(int record);
    decision_t decision;
    longint total = 0;
    longint best = -1;
    int best_bin = 0;
    for (int bin = 0; bin < BINS; bin++) total += bin_power[bin];
    for (int bin = 0; bin < BINS; bin++) begin
      longint pair = bin_power[bin] + bin_power[(bin+1)%BINS];
      if (pair > best) begin
        best = pair;
        best_bin = bin;
      end
    end
    decision.record = record;
    decision.tone = total >= POWER_MIN && 256 * best >= longint'(find_level) * total;
    decision.bin = (bin_power[best_bin] >= bin_power[(best_bin+1)%BINS]) ? best_bin :
        (best_bin + 1) % BINS;
    return decision;
  endfunction

  function void end_run();
    active = 0;
    decisions.delete();
  endfunction

  // Take one record of notch 1. Returns the notch to tune from its next record, or NONE.
  function int run(input mnr_model_notch_iq_t x[NUM_LANES], input bit valid, input int record,
                   input int record_target, output int bin);
    int offset;
    int block;
    int place;
    bin = 0;

    // Decide in the clock of a decision record, before this record can end the run
    if (active && decisions.size() > 0 && decisions[0].record == record) begin
      decision_t decision = decisions.pop_front();
      if (decision.tone) begin
        int tuned = target;
        bin = decision.bin;
        end_run();
        return tuned;
      end
    end

    // End the run on a change of target, then start one on a valid record with a target
    if (active && record_target != target) end_run();
    if (!active) begin
      if (!valid || record_target == NONE) return NONE;
      active = 1;
      start = record;
      target = record_target;
      bin_power = '{default: 0};
    end

    // Collect the block samples, which must all be valid
    offset = record - start;
    block  = offset / BLOCK_STRIDE;
    place  = offset % BLOCK_STRIDE;
    if (place >= BLOCK_RECORDS) return NONE;
    if (!valid) begin
      end_run();
      return NONE;
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int sample = NUM_LANES * place + lane;
      if (sample < BINS) begin
        block_i[sample] = 8 * x[lane].i;
        block_q[sample] = 8 * x[lane].q;
      end
    end
    if (place == BLOCK_RECORDS - 1) begin
      transform_block();
      if (block >= FIRST_DECISION_BLOCK)
        decisions.push_back(decide(start + BLOCK_STRIDE * block + DECISION_DELAY));
    end
    return NONE;
  endfunction

endclass

// Both notches of one antenna and their search, one clock at a time. Notch 1 takes the output
// that notch 0 gave LATENCY clocks earlier, so run returns the final output of that record.
class mnr_model_notch_pair;

  localparam int ALLOW_CLOCKS = 256;
  localparam int LATENCY = 7;
  localparam int NONE = -1;

  mnr_model_notch first;
  mnr_model_notch second;
  mnr_model_notch_search search;
  int held;

  // Outputs of notch 0 on their way to notch 1
  mnr_model_notch_iq_t delayed[LATENCY][NUM_LANES];
  bit delayed_valid[LATENCY];
  bit delayed_searched[LATENCY];
  bit delayed_ready[LATENCY];
  int clock;

  // Output of notch 0 in the last clock
  mnr_model_notch_iq_t first_output[NUM_LANES];

  function new(int mu_shift, int freq_shift, int find_level, int lose_level, bit [1:0] enable);
    first = new(mu_shift, freq_shift, lose_level, enable[0]);
    second = new(mu_shift, freq_shift, lose_level, enable[1]);
    search = new(find_level);
    held = 0;
    clock = 0;
    delayed_ready = '{default: 0};
  endfunction

  // Run one clock: notch 0 takes x, notch 1 and the search take the record of LATENCY clocks ago
  function void run(input mnr_model_notch_iq_t x[NUM_LANES], input bit valid, input bit freeze,
                    output mnr_model_notch_iq_t y[NUM_LANES]);
    int slot = clock % LATENCY;
    int held_before = held;
    mnr_model_notch_iq_t middle[NUM_LANES];
    bit middle_valid = delayed_valid[slot];
    bit middle_searched = delayed_searched[slot];
    bit middle_ready = delayed_ready[slot];
    int target = NONE;
    int tuned;
    int bin;

    middle = delayed[slot];
    first.run(x, valid, freeze, first_output);
    delayed[slot] = first_output;
    delayed_valid[slot] = valid;
    delayed_searched[slot] = first.enable && first.took_searching;
    delayed_ready[slot] = 1;

    y = middle;
    if (middle_ready) begin
      second.run(middle, middle_valid, freeze, y);

      // Serve notch 0 while it searches, else notch 1 once notch 0 has held its tone
      if (middle_searched) target = 0;
      else if (second.enable && second.took_searching &&
               (held_before >= ALLOW_CLOCKS || !first.enable))
        target = 1;
      tuned = search.run(middle, middle_valid, clock - LATENCY, target, bin);
      if (tuned == 0) first.start_tune(first.record, bin);
      else if (tuned == 1) second.start_tune(second.record, bin);
    end

    held = first.found() ? ((held >= ALLOW_CLOCKS) ? ALLOW_CLOCKS : held + 1) : 0;
    clock++;
  endfunction

  function bit restart_request();
    return first.restart_request || second.restart_request;
  endfunction

endclass
