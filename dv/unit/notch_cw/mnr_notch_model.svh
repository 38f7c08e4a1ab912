// Clock-level model of the notch pair

typedef struct {
  longint i;
  longint q;
} model_iq_t;

typedef class notch_pair_model;

// One notch. A clock starts with begin_clock, which applies the decisions due at the record that
// enters in it, and then either take_record or restart.
class notch_core;
  localparam int STEP_RECORDS = 10;
  localparam int LOSE_RECORDS = 15;
  localparam int GROUPS = 4;
  localparam int GROUP_RECORDS = 8;
  localparam int TRACK_RECORDS = 72;
  localparam int SETTLE_RECORDS = 1024;
  localparam int WINDOW_RECORDS = 256;
  localparam longint WINDOW_POWER_MIN = 3072;
  localparam longint MASK32 = 64'hFFFF_FFFF;

  int mu_shift;
  int freq_shift;
  longint lose_level;

  // State of the record that enters in this clock
  int record;
  longint phase;
  longint frequency;
  int mode;
  longint estimate_i, estimate_q;
  bit took_searching;

  // Tuning
  int tune_first;
  int tune_bin;
  longint tuned_frequency;
  longint group_i[GROUPS], group_q[GROUPS];

  // Settling under the freeze
  int settle_first;
  int settle_last;
  bit settle_freeze;
  bit restart_request;

  // Tracking window
  int window_count;
  longint window_power;

  // Steps and loses by the record from which they act
  longint step_due[int];
  bit lose_due[int];

  int last_index[3];
  bit last_track;

  localparam int SEARCH = 0;
  localparam int TUNE = 1;
  localparam int TRACK = 2;

  function new();
    restart();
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

  function void restart();
    record = 0;
    phase = 0;
    frequency = 0;
    mode = SEARCH;
    estimate_i = 0;
    estimate_q = 0;
    took_searching = 0;
    tune_first = -1;
    tune_bin = 0;
    tuned_frequency = 0;
    settle_first = -1;
    settle_last = -1;
    settle_freeze = 0;
    window_count = 0;
    window_power = 0;
    step_due.delete();
    lose_due.delete();
  endfunction

  function bit settling();
    return settle_first >= 0 && record >= settle_first && record <= settle_last;
  endfunction

  function void start_tune(int first, int bin);
    tune_first = first;
    tune_bin   = bin;
  endfunction

  // Apply what is due at the entering record and raise the restart request
  function void begin_clock();
    if (step_due.exists(record)) begin
      frequency = (frequency + step_due[record]) & MASK32;
      step_due.delete(record);
    end
    if (lose_due.exists(record)) begin
      mode = SEARCH;
      settle_first = -1;
      settle_last = -1;
      lose_due.delete(record);
    end
    if (record == tune_first) begin
      mode = TUNE;
      frequency = longint'(tune_bin) << 26;
      group_i = '{default: 0};
      group_q = '{default: 0};
    end
    if (mode == TUNE && record == tune_first + TRACK_RECORDS) begin
      mode = TRACK;
      frequency = tuned_frequency;
      tune_first = -1;
      window_count = 0;
      window_power = 0;
    end
    restart_request = 0;
    if (settle_first >= 0 && record == settle_last + 1) begin
      restart_request = settle_freeze;
      settle_first = -1;
      settle_last = -1;
    end
    took_searching = mode == SEARCH;
  endfunction

  function void finish_tune();
    longint lag_i = 0, lag_q = 0, angle;
    int shift;
    for (int group = 1; group < GROUPS; group++) begin
      longint now_i = group_i[group] >>> 8, now_q = group_q[group] >>> 8;
      longint before_i = group_i[group-1] >>> 8, before_q = group_q[group-1] >>> 8;
      lag_i += now_i * before_i + now_q * before_q;
      lag_q += now_q * before_i - now_i * before_q;
    end
    shift = bit_length(ones(lag_i) | ones(lag_q)) - 15;
    if (shift < 0) shift = 0;
    angle = notch_pair_model::cordic_angle(lag_i >>> shift, lag_q >>> shift, 16);
    if (angle >= 32768) angle -= 65536;
    tuned_frequency = ((longint'(tune_bin) << 26) + ((10923 * angle) >>> 2)) & MASK32;
  endfunction

  // Filter the record that enters in this clock
  function void take_record(bit valid, bit freeze, model_iq_t samples[3],
                            output model_iq_t outputs[3]);
    longint sum_i = 0, sum_q = 0;

    // Phasors and mixing
    for (int lane = 0; lane < 3; lane++) begin
      longint theta = (phase + lane * frequency) & MASK32;
      int index = int'((((theta + (64'd1 << 22)) & MASK32) >> 23) & 511);
      last_index[lane] = index;
      sum_i += samples[lane].i * notch_pair_model::cos_table[index] +
          samples[lane].q * notch_pair_model::sin_table[index];
      sum_q += samples[lane].q * notch_pair_model::cos_table[index] -
          samples[lane].i * notch_pair_model::sin_table[index];
    end

    // Steer from the estimate before its update
    if (record == settle_last) settle_freeze = freeze;
    if (mode == TRACK && valid && (!freeze || settling())) begin
      longint sum10_i = sum_i >>> 7, sum10_q = sum_q >>> 7;
      longint est10_i = estimate_i >>> 9, est10_q = estimate_q >>> 9;
      longint detector = sum10_q * est10_i - sum10_i * est10_q;
      int length = bit_length(ones(est10_i) | ones(est10_q));
      longint step = ((detector <<< 26) >>> (2 * length + freq_shift)) & MASK32;
      int due = record + STEP_RECORDS;
      step_due[due] = step_due.exists(due) ? (step_due[due] + step) & MASK32 : step;
    end

    // Tuning groups
    if (mode == TUNE && record < tune_first + GROUPS * GROUP_RECORDS) begin
      if (valid) begin
        group_i[(record-tune_first)/GROUP_RECORDS] += sum_i;
        group_q[(record-tune_first)/GROUP_RECORDS] += sum_q;
      end
      if (record == tune_first + GROUPS * GROUP_RECORDS - 1) begin
        finish_tune();
        if (freeze) begin
          settle_first = tune_first + TRACK_RECORDS;
          settle_last  = tune_first + TRACK_RECORDS + SETTLE_RECORDS - 1;
        end
      end
    end

    // Estimate and subtraction
    if (mode == TRACK) begin
      estimate_i = estimate_i + ((16 * sum_i) >>> mu_shift) - ((3 * estimate_i) >>> mu_shift);
      estimate_q = estimate_q + ((16 * sum_q) >>> mu_shift) - ((3 * estimate_q) >>> mu_shift);
    end else begin
      estimate_i = 0;
      estimate_q = 0;
    end
    last_track = mode == TRACK;
    begin
      longint remod_i = estimate_i >>> 8, remod_q = estimate_q >>> 8;
      int exponent = bit_length(ones(remod_i) | ones(remod_q)) - 8;
      if (exponent < 0) exponent = 0;
      for (int lane = 0; lane < 3; lane++) begin
        longint c = notch_pair_model::cos_table[last_index[lane]];
        longint s = notch_pair_model::sin_table[last_index[lane]];
        longint mantissa_i = remod_i >>> exponent, mantissa_q = remod_q >>> exponent;
        longint value_i = samples[lane].i -
            ((((mantissa_i * c - mantissa_q * s) <<< exponent) + 128) >>> 8);
        longint value_q = samples[lane].q -
            ((((mantissa_i * s + mantissa_q * c) <<< exponent) + 128) >>> 8);
        outputs[lane].i = value_i > 127 ? 127 : value_i < -127 ? -127 : value_i;
        outputs[lane].q = value_q > 127 ? 127 : value_q < -127 ? -127 : value_q;
      end
    end

    // Tracking window on the power of the estimate
    if (mode == TRACK && valid) begin
      for (int lane = 0; lane < 3; lane++)
      window_power += samples[lane].i * samples[lane].i + samples[lane].q * samples[lane].q;
      window_count++;
      if (window_count == WINDOW_RECORDS) begin
        longint tone_i = estimate_i >>> 6, tone_q = estimate_q >>> 6;
        bit tone = window_power >= WINDOW_POWER_MIN &&
            768 * (tone_i * tone_i + tone_q * tone_q) >= lose_level * window_power;
        if (!tone && !freeze) lose_due[record+LOSE_RECORDS] = 1;
        window_count = 0;
        window_power = 0;
      end
    end

    phase = (phase + 3 * frequency) & MASK32;
    record++;
  endfunction

endclass

// Both notches, the search engine and the hold count of notch 0
class notch_pair_model;
  localparam int LATENCY = 7;
  localparam int HOLD_CLOCKS = 256;
  localparam int STRIDE = 67;
  localparam int BLOCK_RECORDS = 22;
  localparam int FIRST_DECISION = 4;
  localparam int DECISION_RECORDS = 160;
  localparam longint SEARCH_POWER_MIN = 2048;

  // Configuration
  bit enable[2];
  int mu_shift;
  int freq_shift;
  longint find_level;
  longint lose_level;

  // Results of the clock
  model_iq_t out[2][3];
  bit [2:0] out_valid[2];
  bit second_enable;
  bit status_track[2];
  longint status_frequency[2];
  bit status_restart[2];
  int last_index[2][3];
  bit last_track[2];
  int find_target;
  bit find_dropped;

  notch_core notches[2];
  int held;
  int first_enabled_clocks;

  // Finds of notch 0 dropped since the model was made
  int dropped_finds;

  // Notch 0 outputs on their way to notch 1
  int clock;
  model_iq_t ring_samples[LATENCY][3];
  bit [2:0] ring_valid[LATENCY];
  bit ring_enable[LATENCY];
  bit ring_searched[LATENCY];

  // Search engine, with the decisions of a run by record
  int search_record;
  bit run_open;
  int run_start;
  int run_target;
  int decision_record[$];
  bit decision_tone[$];
  int decision_bin[$];
  longint bin_power[64];
  longint block_i[64], block_q[64];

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
    enable = '{1'b1, 1'b1};
    mu_shift = 6;
    freq_shift = 8;
    find_level = 80;
    lose_level = 32;
    notches[0] = new();
    notches[1] = new();
    held = 0;
    first_enabled_clocks = 0;
    dropped_finds = 0;
    clock = 0;
    for (int slot = 0; slot < LATENCY; slot++) begin
      ring_samples[slot] = '{default: '{0, 0}};
      ring_valid[slot] = '0;
      ring_enable[slot] = 0;
      ring_searched[slot] = 0;
    end
    search_restart();
    out = '{default: '{default: '{0, 0}}};
    out_valid = '{default: '0};
    second_enable = 0;
    status_track = '{0, 0};
    status_frequency = '{0, 0};
    status_restart = '{0, 0};
    last_index = '{default: '{default: 0}};
    last_track = '{0, 0};
    find_target = -1;
    find_dropped = 0;
  endfunction

  static function longint round_away(real value);
    if (value >= 0.0) return longint'($floor(value + 0.5));
    return -longint'($floor(-value + 0.5));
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
    shift = width - notch_core::bit_length(top);
    x = in_i <<< shift;
    y = in_q <<< shift;
    phase_sum = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      phase_sum = 64'd1 << 19;
    end
    for (int step = 0; step < 16; step++) begin
      step_angle = round_away(
          1048576.0 * $atan(1.0 / real'(64'd1 << step)) / (2.0 * 3.14159265358979323846));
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

  static function int reverse6(int value);
    int result = 0;
    for (int position = 0; position < 6; position++)
    if (value[position]) result |= 1 << (5 - position);
    return result;
  endfunction

  function void search_restart();
    search_record = 0;
    end_run();
    run_start  = 0;
    run_target = -1;
  endfunction

  function void end_run();
    run_open = 0;
    decision_record.delete();
    decision_tone.delete();
    decision_bin.delete();
  endfunction

  // Six stages of the decimation-in-frequency FFT, then the bin powers of the block
  function void transform_block();
    for (int stage = 0; stage < 6; stage++) begin
      int half = 32 >> stage;
      for (int group = 0; group < 64; group += 2 * half) begin
        for (int t = 0; t < half; t++) begin
          int top = group + t, bottom = group + t + half;
          int index = t << (stage + 3);
          longint z_i = block_i[top] - block_i[bottom], z_q = block_q[top] - block_q[bottom];
          longint u_i = z_i * cos_table[index] + z_q * sin_table[index];
          longint u_q = z_q * cos_table[index] - z_i * sin_table[index];
          block_i[top] = (block_i[top] + block_i[bottom] + 1) >>> 1;
          block_q[top] = (block_q[top] + block_q[bottom] + 1) >>> 1;
          block_i[bottom] = (u_i + 64) >>> 7;
          block_q[bottom] = (u_q + 64) >>> 7;
        end
      end
    end
    for (int bin = 0; bin < 64; bin++)
    bin_power[bin] = bin_power[bin] - (bin_power[bin] >> 3) + block_i[reverse6(bin)] ** 2 +
        block_q[reverse6(bin)] ** 2;
  endfunction

  // Queue the decision on the sums after a block for its record
  function void decide_block(int record);
    longint total = 0, best = -1;
    int best_bin = 0;
    for (int bin = 0; bin < 64; bin++) total += bin_power[bin];
    for (int bin = 0; bin < 64; bin++) begin
      if (bin_power[bin] + bin_power[(bin+1)%64] > best) begin
        best = bin_power[bin] + bin_power[(bin+1)%64];
        best_bin = bin;
      end
    end
    decision_record.push_back(record);
    decision_tone.push_back(total >= SEARCH_POWER_MIN && 256 * best >= find_level * total);
    decision_bin.push_back(
        bin_power[best_bin] >= bin_power[(best_bin+1)%64] ? best_bin : (best_bin + 1) % 64);
  endfunction

  // Take the record that enters notch 1, and tune the target at a decision with a tone
  function void search_clock(model_iq_t samples[3], bit valid, int target);
    int record = search_record;
    int offset, place;
    search_record++;

    // Decide before this record can end the run. A tone ends it, and this record starts none.
    if (run_open && decision_record.size() > 0 && decision_record[0] == record) begin
      bit tone = decision_tone.pop_front();
      int bin = decision_bin.pop_front();
      void'(decision_record.pop_front());
      if (tone) begin
        // The engine sees the enable LATENCY clocks after notch 0, so a find made within that
        // time of a low enable at notch 0 comes from the previous reception. Notch 0 drops it.
        find_target  = run_target;
        find_dropped = run_target == 0 && first_enabled_clocks < LATENCY;
        if (run_target == 1) notches[1].start_tune(notches[1].record, bin);
        else if (!find_dropped) notches[0].start_tune(notches[0].record, bin);
        if (find_dropped) dropped_finds++;
        end_run();
        return;
      end
    end

    // End on a change of target, and start on a valid record with a target
    if (run_open && target != run_target) end_run();
    if (!run_open) begin
      if (!valid || target < 0) return;
      run_open   = 1;
      run_start  = record;
      run_target = target;
      bin_power  = '{default: 0};
    end

    // Blocks of 22 records every 67, whose records must all be valid
    offset = record - run_start;
    place  = offset % STRIDE;
    if (place >= BLOCK_RECORDS) return;
    if (!valid) begin
      end_run();
      return;
    end
    for (int lane = 0; lane < 3; lane++) begin
      if (3 * place + lane < 64) begin
        block_i[3*place+lane] = 8 * samples[lane].i;
        block_q[3*place+lane] = 8 * samples[lane].q;
      end
    end
    if (place == BLOCK_RECORDS - 1) begin
      transform_block();
      if (offset / STRIDE >= FIRST_DECISION)
        decide_block(run_start + STRIDE * (offset / STRIDE) + DECISION_RECORDS);
    end
  endfunction

  // One clock: notch 0 takes lanes, notch 1 and the search take notch 0's output of LATENCY
  // clocks before
  function void run_clock(bit enable_in, bit [2:0] valid, bit freeze, model_iq_t lanes[3]);
    int slot = clock % LATENCY;
    model_iq_t middle[3] = ring_samples[slot];
    bit [2:0] middle_valid = ring_valid[slot];
    bit middle_searched = ring_searched[slot];
    int held_before = held;
    int target = -1;
    bit run_first = enable_in && enable[0];
    bit run_second;

    foreach (notches[n]) begin
      notches[n].mu_shift   = mu_shift;
      notches[n].freq_shift = freq_shift;
      notches[n].lose_level = lose_level;
    end
    second_enable = ring_enable[slot];
    run_second = second_enable && enable[1];
    find_target = -1;
    find_dropped = 0;

    // Count the clocks since notch 0 last saw the enable low
    if (!enable_in) first_enabled_clocks = 0;
    else if (first_enabled_clocks < LATENCY) first_enabled_clocks++;

    // Notch 0
    notches[0].begin_clock();
    status_track[0] = notches[0].mode == notch_core::TRACK;
    status_frequency[0] = notches[0].frequency >> 16;
    status_restart[0] = notches[0].restart_request;
    if (run_first) begin
      notches[0].take_record(&valid, freeze, lanes, out[0]);
      last_index[0] = notches[0].last_index;
      last_track[0] = notches[0].last_track;
    end else begin
      notches[0].restart();
      out[0] = enable_in ? lanes : '{default: '{0, 0}};
      last_track[0] = 0;
    end
    out_valid[0] = enable_in ? valid : '0;
    ring_samples[slot] = out[0];
    ring_valid[slot] = out_valid[0];
    ring_enable[slot] = enable_in;
    ring_searched[slot] = run_first && notches[0].took_searching;

    // Notch 1
    notches[1].begin_clock();
    status_track[1] = notches[1].mode == notch_core::TRACK;
    status_frequency[1] = notches[1].frequency >> 16;
    status_restart[1] = notches[1].restart_request;
    if (run_second) begin
      notches[1].take_record(&middle_valid, freeze, middle, out[1]);
      last_index[1] = notches[1].last_index;
      last_track[1] = notches[1].last_track;
    end else begin
      notches[1].restart();
      out[1] = second_enable ? middle : '{default: '{0, 0}};
      last_track[1] = 0;
    end
    out_valid[1] = second_enable ? middle_valid : '0;

    // Search on the record that entered notch 1
    if (!second_enable) search_restart();
    else begin
      if (middle_searched) target = 0;
      else if (run_second && notches[1].took_searching && (held_before >= HOLD_CLOCKS || !enable[0]))
        target = 1;
      search_clock(middle, &middle_valid, target);
    end

    held = status_track[0] ? (held >= HOLD_CLOCKS ? HOLD_CLOCKS : held + 1) : 0;
    clock++;
  endfunction

endclass
