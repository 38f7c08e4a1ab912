// Notch reference model

typedef struct {
  longint i;
  longint q;
} model_iq_t;

typedef struct {
  model_iq_t zero;
  model_iq_t pole;
  model_iq_t pole2;
  model_iq_t pole3;
  model_iq_t pole6;
} model_coef_t;

typedef struct {
  bit enable;
  bit valid;
  longint gradient;
  longint lag_i;
  longint lag_q;
  longint residual_power;
  longint input_power;
} model_record_t;

class notch_model;
  localparam int HISTORY = 1024;
  localparam int COEF_DELAY = 10;
  localparam int RECORD_DELAY = 15;
  localparam int SEARCH_ZERO_LEAD = 3;
  localparam int START_X = 159188;
  localparam int ATAN[16] = '{
      131072,
      77376,
      40884,
      20753,
      10417,
      5213,
      2607,
      1304,
      652,
      326,
      163,
      81,
      41,
      20,
      10,
      5
  };

  mnr_notch_cfg_t cfg;

  // Per-clock history, indexed by clock modulo HISTORY
  longint unsigned phase[HISTORY];
  bit track[HISTORY];
  model_record_t records[HISTORY];
  model_coef_t coef_used[HISTORY];

  // Sample histories, zero after a disabled clock
  model_iq_t last_input, last_residual;
  model_iq_t zeroed[NUM_LANES];
  model_iq_t triple_before[NUM_LANES];
  model_iq_t sum_before[2][NUM_LANES];

  // Adaptation state
  longint unsigned input_average, residual_average;
  int count;
  bit found_out;
  longint clock_index;

  // Expected outputs of the clock just run
  model_iq_t out_sample[NUM_LANES];
  bit [NUM_LANES-1:0] out_valid;
  model_iq_t filter_sample[NUM_LANES];

  function new();
    reset();
  endfunction

  function void reset();
    clock_index = 0;
    phase[0] = 0;
    track[0] = 1'b0;
    clear_history();
    clear_history();
    input_average = 0;
    residual_average = 0;
    count = 0;
    found_out = 1'b0;
  endfunction

  // The recursion reaches two clocks back, so a disabled clock shifts a zero into it
  function void clear_history();
    last_input = '{0, 0};
    last_residual = '{0, 0};
    foreach (zeroed[lane]) begin
      zeroed[lane] = '{0, 0};
      triple_before[lane] = '{0, 0};
      sum_before[1][lane] = sum_before[0][lane];
      sum_before[0][lane] = '{0, 0};
    end
  endfunction

  static function longint clamp(longint value, longint low, longint high);
    return value < low ? low : value > high ? high : value;
  endfunction

  static function longint wrap(longint value, int width);
    longint modulus = longint'(1) << width;
    longint reduced = value & (modulus - 1);
    return reduced >= modulus / 2 ? reduced - modulus : reduced;
  endfunction

  static function int leading_one(longint value);
    int position = 0;
    for (int bit_index = 0; bit_index < 62; bit_index++) begin
      if (value[bit_index]) position = bit_index;
    end
    return position;
  endfunction

  static function model_iq_t combine(model_iq_t a, model_iq_t b);
    model_iq_t result;
    result.i = wrap((a.i * b.i - a.q * b.q + 8192) >>> 14, 16);
    result.q = wrap((a.i * b.q + a.q * b.i + 8192) >>> 14, 16);
    return result;
  endfunction

  // Rotation CORDIC and the pole powers
  static function model_iq_t rotate(longint unsigned phase_word);
    longint angle = longint'(phase_word >> 12) & 20'hFFFFF;
    bit folded = angle[19] ^ angle[18];
    longint z, x, y, next_x;
    model_iq_t result;
    z = folded ? angle ^ (1 << 19) : angle;
    z = wrap(z, 20);
    x = START_X;
    y = 0;
    for (int step = 0; step < 16; step++) begin
      if (z >= 0) begin
        next_x = x - (y >>> step);
        y = y + (x >>> step);
        z = z - ATAN[step];
      end else begin
        next_x = x + (y >>> step);
        y = y - (x >>> step);
        z = z + ATAN[step];
      end
      x = next_x;
    end
    result.i = (x + 8) >>> 4;
    result.q = (y + 8) >>> 4;
    if (folded) begin
      result.i = -result.i;
      result.q = -result.q;
    end
    return result;
  endfunction

  static function longint shrink(longint value, int shift);
    return value - ((value + (longint'(1) << (shift - 1))) >>> shift);
  endfunction

  static function model_coef_t coefficients(longint unsigned phase_word, int shift);
    model_coef_t result;
    result.zero = rotate(phase_word);
    result.pole.i = shrink(result.zero.i, shift);
    result.pole.q = shrink(result.zero.q, shift);
    result.pole2 = combine(result.pole, result.pole);
    result.pole3 = combine(result.pole2, result.pole);
    result.pole6 = combine(result.pole3, result.pole3);
    return result;
  endfunction

  function int pole_shift_at(longint clock);
    return track[clock % HISTORY] ? int'(cfg.pole_shift) : int'(cfg.search_pole_shift);
  endfunction

  // Product of a coefficient and a sample, rounded half up from 14 fraction bits
  static function model_iq_t product_round(model_iq_t coef, model_iq_t value);
    model_iq_t result;
    result.i = (coef.i * value.i - coef.q * value.q + 8192) >>> 14;
    result.q = (coef.i * value.q + coef.q * value.i + 8192) >>> 14;
    return result;
  endfunction

  // One clock of three samples in time order
  function void step(bit enable, bit [NUM_LANES-1:0] valid, model_iq_t samples[NUM_LANES]);
    longint now = clock_index;
    model_coef_t coef;
    model_record_t record;
    model_iq_t sum_now[NUM_LANES];
    model_iq_t triple_now[NUM_LANES];

    // Coefficients of this clock
    if (now >= COEF_DELAY) begin
      coef = coefficients(phase[(now-COEF_DELAY)%HISTORY], pole_shift_at(now - COEF_DELAY));
    end else begin
      coef = '{default: '{0, 0}};
    end
    coef_used[now%HISTORY] = coef;

    record = '{default: 0};
    record.enable = enable;
    record.valid = enable && (&valid);

    if (!enable) begin
      clear_history();
      foreach (out_sample[lane]) begin
        out_sample[lane] = '{0, 0};
        filter_sample[lane] = '{0, 0};
      end
      out_valid = '0;
    end else begin
      model_iq_t zeroed_now[NUM_LANES];
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        model_iq_t x = samples[lane];
        model_iq_t last = lane == 0 ? last_input : samples[lane-1];
        model_iq_t g, g1, g2, earlier3, y6, ys, filt, residual, residual_last;
        longint real_sum, imag_sum;

        // Zero
        g.i = wrap(((x.i <<< 14) - (coef.zero.i * last.i - coef.zero.q * last.q) + 256) >>> 9, 16);
        g.q = wrap(((x.q <<< 14) - (coef.zero.i * last.q + coef.zero.q * last.i) + 256) >>> 9, 16);
        zeroed_now[lane] = g;

        // Three-sample look-ahead term
        g1 = lane == 0 ? zeroed[2] : zeroed_now[lane-1];
        g2 = lane == 0 ? zeroed[1] : lane == 1 ? zeroed[2] : zeroed_now[0];
        real_sum = (g.i <<< 14) + 8192 + coef.pole.i * g1.i - coef.pole.q * g1.q +
            coef.pole2.i * g2.i - coef.pole2.q * g2.q;
        imag_sum = (g.q <<< 14) + 8192 + coef.pole.i * g1.q + coef.pole.q * g1.i +
            coef.pole2.i * g2.q + coef.pole2.q * g2.i;
        triple_now[lane].i = clamp(real_sum >>> 14, -32768, 32767);
        triple_now[lane].q = clamp(imag_sum >>> 14, -32768, 32767);

        // Six-sample look-ahead term and the recursion
        earlier3 = triple_before[lane];
        begin
          model_iq_t cube = product_round(coef.pole3, earlier3);
          model_iq_t six;
          six.i = triple_now[lane].i + cube.i;
          six.q = triple_now[lane].q + cube.q;
          y6 = sum_before[1][lane];
          ys.i = clamp(y6.i, -32768, 32767);
          ys.q = clamp(y6.q, -32768, 32767);
          sum_now[lane].i = wrap(((coef.pole6.i * ys.i - coef.pole6.q * ys.q) + (six.i <<< 14) + 8192)
                                 >>> 14, 18);
          sum_now[lane].q = wrap(((coef.pole6.i * ys.q + coef.pole6.q * ys.i) + (six.q <<< 14) + 8192)
                                 >>> 14, 18);
        end

        // Output
        filt.i = clamp((sum_now[lane].i + 16) >>> 5, -256, 255);
        filt.q = clamp((sum_now[lane].q + 16) >>> 5, -256, 255);
        filter_sample[lane] = filt;
        out_sample[lane] = cfg.bypass ? x : filt;

        // Adaptation record
        ys.i = clamp(sum_now[lane].i, -32768, 32767);
        ys.q = clamp(sum_now[lane].q, -32768, 32767);
        record.gradient += ys.q * x.i - ys.i * x.q;
        residual.i = x.i - filt.i;
        residual.q = x.q - filt.q;
        residual_last = last_residual;
        record.lag_i += residual.i * residual_last.i + residual.q * residual_last.q;
        record.lag_q += residual.q * residual_last.i - residual.i * residual_last.q;
        record.residual_power += residual.i * residual.i + residual.q * residual.q;
        record.input_power += x.i * x.i + x.q * x.q;
        last_residual = residual;
      end
      out_valid = valid;
      last_input = samples[NUM_LANES-1];
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        zeroed[lane] = zeroed_now[lane];
        triple_before[lane] = triple_now[lane];
        sum_before[1][lane] = sum_before[0][lane];
        sum_before[0][lane] = sum_now[lane];
      end
    end
    records[now%HISTORY] = record;

    adapt(now);
    clock_index++;
  endfunction

  // Process the record of clock now - 15 and set the phase of the next clock
  function void adapt(longint now);
    model_record_t record;
    longint unsigned next_phase = phase[now%HISTORY];
    bit next_track = track[now%HISTORY];
    bit found;
    if (now < RECORD_DELAY) begin
      record = '{default: 0};
    end else begin
      record = records[(now-RECORD_DELAY)%HISTORY];
    end

    if (!record.enable) begin
      input_average = 0;
      residual_average = 0;
      next_phase = longint'(cfg.start_frequency) << 16;
      next_track = !cfg.adapt;
      count = 0;
      found_out = 1'b0;
    end else begin
      longint unsigned search_last = (longint'(1) << cfg.search_log2) - 1;
      longint unsigned track_last = (longint'(1) << (cfg.search_log2 + 2)) - 1;
      longint search_step, gradient_step;
      model_iq_t lag, zero;
      longint shifted;
      if (record.valid) begin
        input_average = input_average - (input_average >> cfg.power_shift) +
            (record.input_power << (12 - cfg.power_shift));
        residual_average = residual_average - (residual_average >> cfg.power_shift) +
            (record.residual_power << (12 - cfg.power_shift));
      end
      found = (residual_average << cfg.detect_shift) >= input_average;

      // Search step from the residual lag product, rotated by the newest zero
      shifted = (record.lag_i <<< 14) >>> leading_one(record.residual_power);
      lag.i = clamp(shifted, -32768, 32767);
      shifted = (record.lag_q <<< 14) >>> leading_one(record.residual_power);
      lag.q = clamp(shifted, -32768, 32767);
      zero = (now - RECORD_DELAY + SEARCH_ZERO_LEAD >= 0) ?
          rotate(phase[(now-RECORD_DELAY+SEARCH_ZERO_LEAD)%HISTORY]) : '{0, 0};
      search_step = wrap((lag.q * zero.i - lag.i * zero.q) >>> cfg.search_gain, 32);

      // Track step from the gradient
      gradient_step = wrap((record.gradient <<< 20) >>> (leading_one(record.input_power) +
                                                         cfg.track_gain), 32);

      found_out = track[now%HISTORY] && found;
      if (record.valid && cfg.adapt) begin
        if (!track[now%HISTORY]) begin
          if (record.residual_power != 0) next_phase = next_phase + longint'(search_step);
          if (count == search_last) begin
            next_track = 1'b1;
            count = 0;
          end else begin
            count++;
          end
        end else begin
          if (record.input_power != 0) next_phase = next_phase + longint'(gradient_step);
          if (found) begin
            count = 0;
          end else if (count == track_last) begin
            next_track = 1'b0;
            count = 0;
          end else begin
            count++;
          end
        end
      end
    end
    phase[(now+1)%HISTORY] = next_phase & 32'hFFFF_FFFF;
    track[(now+1)%HISTORY] = next_track;
  endfunction

  // Frequency word of a clock and the found flag of the clock after the last step
  function longint unsigned frequency(longint clock);
    return phase[clock%HISTORY] >> 16;
  endfunction

endclass
