// AGC loop reference model and radio stand-in

  // Radio stand-in
  int ready_delay_min = 0;
  int ready_delay_max = 6;
  int ready_wait = 0;
  int ready_delay = 0;
  int applied_gain = 0;
  int settle_left = 0;
  bit settle_garbage = 0;
  bit radio_stall = 0;
  real channel_db = 0.0;
  int sample_i[NUM_ANTENNAS][NUM_LANES];
  int sample_q[NUM_ANTENNAS][NUM_LANES];

  // Model state
  model_state_t m_state = M_IDLE;
  int m_gain = 0;
  bit m_frozen = 0;
  int m_run = 0;
  longint m_request_clock = -1;
  int m_request_gain = 0;
  bit m_outstanding = 0;
  bit m_outstanding_forced = 0;
  bit m_unverified = 0;
  int m_wait = 0;
  step_event_t m_steps[$];
  window_t m_collect[$];
  window_t m_decide[$];
  bit busy_history[$];
  longint m_enable_clock = 0;
  int win_clocks = 0;
  longint win_power[NUM_ANTENNAS];
  int win_clip[NUM_ANTENNAS];
  bit win_clean = 1;
  bit win_settle = 0;

  // Results for the scenarios
  step_record_t steps_log[$];
  int windows_used = 0;
  int windows_ignored = 0;
  int step_events = 0;
  int forced_events = 0;
  bit last_over = 0;
  bit last_under = 0;
  bit last_clipped = 0;
  longint first_in_band = -1;

  function automatic int bit_length(longint value);
    int length = 0;
    for (int bit_index = 0; bit_index < 63; bit_index++) begin
      if (value[bit_index]) length = bit_index + 1;
    end
    return length;
  endfunction

  function automatic int settle_bound();
    return int'(cfg.bus_timeout) + int'(cfg.rf_settle) + StatsLatency + 8;
  endfunction

  function automatic int clamp(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic void gauss_pair(output real first, output real second);
    real u1, u2, radius;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    radius = $sqrt(-2.0 * $ln(u1));
    first = radius * $cos(6.283185307179586 * u2);
    second = radius * $sin(6.283185307179586 * u2);
  endfunction

  function automatic int quantize(real value);
    return clamp(int'(value), -128, 127);
  endfunction

  function automatic void model_reset();
    m_state = M_IDLE;
    m_gain = 0;
    m_frozen = 0;
    m_run = 0;
    m_request_clock = -1;
    m_outstanding = 0;
    m_outstanding_forced = 0;
    m_unverified = 0;
    m_wait = 0;
    m_steps.delete();
    m_collect.delete();
    m_decide.delete();
    busy_history.delete();
    win_clocks = 0;
    applied_gain = 0;
    settle_left = 0;
  endfunction

  function automatic void start_window();
    win_clocks = 0;
    win_clean  = 1;
    win_settle = 0;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      win_power[antenna] = 0;
      win_clip[antenna]  = 0;
    end
  endfunction

  // Compare the outputs of the clock that just ended
  function automatic bit check_outputs(longint now);
    bit step_expected;
    bit forced_expected;

    if (agc_request !== (m_request_clock == now))
      mnr_tb_log::error("model", $sformatf("request %0b, model expects %0b", agc_request,
                                           m_request_clock == now));
    if (agc_request && agc_gain != RF_GAIN_WIDTH'(m_request_gain))
      mnr_tb_log::error("model", $sformatf("request gain %0d, model %0d", agc_gain, m_request_gain));
    if (m_state != M_IDLE && agc_gain != RF_GAIN_WIDTH'(m_gain))
      mnr_tb_log::error("model", $sformatf("gain %0d, model %0d", agc_gain, m_gain));

    step_expected = m_steps.size() > 0 && m_steps[0].clock == now;
    forced_expected = step_expected && m_steps[0].forced;
    if (step_expected) void'(m_steps.pop_front());
    if (agc_step !== step_expected || agc_forced !== forced_expected)
      mnr_tb_log::error("model", $sformatf("step %0b forced %0b, model %0b %0b", agc_step,
                                           agc_forced, step_expected, forced_expected));
    if (agc_unverified !== m_unverified)
      mnr_tb_log::error("model", $sformatf("unverified %0b, model %0b", agc_unverified,
                                           m_unverified));
    if (agc_step) step_events++;
    if (agc_forced) forced_events++;

    // Window statistics of the front end against the model's own sums
    if (m_collect.size() > 0 && m_collect[0].done_clock < now)
      mnr_tb_log::error("model", "statistics window ended without a done pulse");
    if (window_done[0] || window_done[1]) begin
      if (window_done != '1) mnr_tb_log::error("model", "antenna done pulses differ");
      if (m_collect.size() == 0 || m_collect[0].done_clock != now) begin
        mnr_tb_log::error("model", "done pulse the model does not expect");
      end else begin
        for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
          if (window_power[antenna] != 32'(m_collect[0].power[antenna]) ||
              window_clip[antenna] != 17'(m_collect[0].clip[antenna]))
            mnr_tb_log::error("model", $sformatf(
                              "antenna %0d window power %0d clip %0d, model %0d %0d", antenna,
                              window_power[antenna], window_clip[antenna],
                              m_collect[0].power[antenna], m_collect[0].clip[antenna]));
        end
        if (window_settle[0] != m_collect[0].settle)
          mnr_tb_log::error("model", "window settle bit differs from the settle level");
      end
    end
    return forced_expected;
  endfunction

  // Decide on one window by the rule of the unit guide
  function automatic void decide(window_t window, bit frozen_now, longint now);
    longint power, high_window, low_window;
    int clip, window_log, power_class, clip_class, samples, step, gain_next;
    bit clipped, over, under, down, up, run_full, forced, wanted;

    power = window.power[0];
    clip  = window.clip[0];
    for (int antenna = 1; antenna < NUM_ANTENNAS; antenna++) begin
      if (window.power[antenna] > power) power = window.power[antenna];
      if (window.clip[antenna] > clip) clip = window.clip[antenna];
    end
    window_log = int'(cfg.agc_window);
    high_window = (3 * longint'(agc_high)) << window_log;
    low_window = (3 * longint'(agc_low)) << window_log;
    clipped = longint'(clip) * 256 > (longint'(agc_clip_level) << window_log);
    over = power > high_window;
    under = power < low_window;
    down = over || clipped;
    up = under && !clipped;
    samples = NUM_LANES << window_log;
    if (!clipped) clip_class = 0;
    else if (clip >= samples - samples / 8) clip_class = 7;
    else if (clip >= samples / 2) clip_class = 4;
    else if (clip >= samples / 4) clip_class = 3;
    else if (clip >= samples / 16) clip_class = 2;
    else clip_class = 1;
    if (down) begin
      power_class = clamp(bit_length(power) - bit_length(high_window), 0, NumClasses - 1);
      if (clip_class > power_class) power_class = clip_class;
    end else begin
      power_class = clamp(bit_length(low_window) - bit_length(power), 0, NumClasses - 1);
    end
    step = StepTable[power_class];
    gain_next = down ? clamp(m_gain - step, 0, GainMax) : clamp(m_gain + step, 0, GainMax);
    run_full = agc_clip_run != 0 && m_run + 1 >= int'(agc_clip_run);
    forced = frozen_now && clipped && run_full;
    wanted = frozen_now ? forced : (down || up);
    m_run = (!frozen_now || !clipped || run_full) ? 0 : m_run + 1;
    last_over = over;
    last_under = under;
    last_clipped = clipped;
    windows_used++;
    if (!down && !up && first_in_band < 0) first_in_band = now;

    if (wanted && cfg.agc_enable && gain_next != m_gain) begin
      step_record_t record;
      record.clock = now + 1;
      record.gain_before = m_gain;
      record.gain_after = gain_next;
      record.forced = frozen_now;
      steps_log.push_back(record);
      m_request_clock = now + 1;
      m_request_gain = gain_next;
      m_gain = gain_next;
      m_state = M_SETTLE;
      m_decide.delete();
      m_outstanding = 1;
      m_outstanding_forced = frozen_now;
    end
  endfunction

  // Advance the model by the clock that just ended
  function automatic void update_model(longint now, bit forced_now);
    model_state_t state_now;
    bit busy_now, frozen_now, quiet;

    busy_now = agc_request || rf_pending || rf_accept || rf_settle;
    busy_history.push_back(busy_now);
    if (busy_history.size() > SettleQuiet) void'(busy_history.pop_front());
    state_now  = m_state;
    frozen_now = (m_frozen || detect) && !reacquire;

    // Step events follow the accept of an own request
    if (enable && rf_accept && m_outstanding)
      m_steps.push_back('{clock: now + longint'(StepDelay), forced: m_outstanding_forced});
    if (rf_accept || !enable) m_outstanding = 0;
    if (!enable) begin
      while (m_steps.size() > 0 && m_steps[$].clock > now) void'(m_steps.pop_back());
    end

    // Clear the mark at enable and at a return to acquisition
    if ((state_now == M_IDLE && enable) || reacquire) m_unverified = 0;
    else if (forced_now && stopped) m_unverified = 1;

    if (!enable) begin
      m_state = M_IDLE;
      m_decide.delete();
      m_frozen = 0;
      m_run = 0;
      m_gain = int'(cfg.rf_gain);
      start_window();
    end else begin
      if (state_now == M_IDLE) begin
        m_state = M_TRACK;
        m_gain = int'(cfg.rf_gain);
        m_enable_clock = now;
        start_window();
      end

      // Window sums of this ADC clock
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          int value_i = clamp(sample_i[antenna][lane], -127, 127);
          int value_q = clamp(sample_q[antenna][lane], -127, 127);
          win_power[antenna] += value_i * value_i + value_q * value_q;
          if (sample_i[antenna][lane] == -128 || sample_i[antenna][lane] == 127 ||
              sample_q[antenna][lane] == -128 || sample_q[antenna][lane] == 127)
            win_clip[antenna]++;
        end
      end
      win_clean  = win_clean && !busy_now;
      win_settle = win_settle || rf_settle;
      win_clocks++;
      if (win_clocks == (1 << cfg.agc_window)) begin
        window_t window;
        window.done_clock = now + longint'(StatsLatency);
        window.decide_clock = 0;
        window.power = win_power;
        window.clip = win_clip;
        window.clean = win_clean;
        window.settle = win_settle;
        m_collect.push_back(window);
        start_window();
      end
    end

    // Windows whose done pulse comes now
    if (m_collect.size() > 0 && m_collect[0].done_clock == now) begin
      window_t window = m_collect.pop_front();
      if (state_now == M_TRACK && enable) begin
        window.decide_clock = now + longint'(DecideDelay);
        m_decide.push_back(window);
      end else begin
        windows_ignored++;
      end
    end

    // Decision
    if (m_decide.size() > 0 && m_decide[0].decide_clock == now) begin
      window_t window = m_decide.pop_front();
      if (state_now == M_TRACK && enable && window.clean) decide(window, frozen_now, now);
      else windows_ignored++;
    end
    if (!frozen_now) m_run = 0;

    // Leave the settle wait after eight quiet clocks, or at its bound
    if (state_now == M_SETTLE && enable) begin
      quiet = 1;
      foreach (busy_history[index]) if (busy_history[index]) quiet = 0;
      if ((quiet && busy_history.size() == SettleQuiet) || m_wait >= settle_bound())
        m_state = M_TRACK;
    end
    m_wait = state_now == M_SETTLE ? m_wait + 1 : 0;

    if (state_now == M_IDLE || !enable) m_frozen = 0;
    else if (detect || reacquire) m_frozen = frozen_now;
  endfunction

  // Radio: ready after a random delay, new gain from the clock after the accept
  function automatic void radio_step();
    if (rf_valid && rf_ready) begin
      applied_gain = int'(rf_gain);
      settle_left = int'(cfg.rf_settle);
      ready_wait = 0;
      ready_delay = $urandom_range(ready_delay_max, ready_delay_min);
      rf_ready <= 1'b0;
    end else if (rf_valid && !radio_stall) begin
      if (ready_wait >= ready_delay) rf_ready <= 1'b1;
      ready_wait++;
    end
  endfunction

  // Samples of the next clock
  function automatic void next_samples();
    real sigma, first, second;
    bit garbage;
    garbage = settle_left > 0 && settle_garbage;
    if (settle_left > 0) settle_left--;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      sigma = ReferenceSigma *
          (10.0 ** ((real'(applied_gain - ReferenceGain) + channel_db + AntennaOffsetDb[antenna])
                    / 20.0));
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        gauss_pair(first, second);
        if (garbage) begin
          sample_i[antenna][lane] = ($urandom_range(1) == 1) ? 127 : -128;
          sample_q[antenna][lane] = ($urandom_range(1) == 1) ? 127 : -128;
        end else begin
          sample_i[antenna][lane] = quantize(first * sigma);
          sample_q[antenna][lane] = quantize(second * sigma);
        end
        adc_sample[antenna][lane].i <= 8'(sample_i[antenna][lane]);
        adc_sample[antenna][lane].q <= 8'(sample_q[antenna][lane]);
      end
    end
  endfunction

  always @(posedge clk) begin
    longint now;
    bit forced_now;
    now = longint'(cycle);
    if (!rst_n) begin
      model_reset();
      rf_ready <= 1'b0;
      ready_wait = 0;
      ready_delay = $urandom_range(ready_delay_max, ready_delay_min);
    end else begin
      forced_now = check_outputs(now);
      update_model(now, forced_now);
      radio_step();
    end
    next_samples();
  end
