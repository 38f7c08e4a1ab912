// Noiseless loopback prediction

localparam int MODEL_GAIN_SHIFT = 6;
localparam int MODEL_ADC_LOW = -128;
localparam int MODEL_ADC_HIGH = 127;
localparam int MODEL_RX_ENABLE_CLOCKS = 2;
localparam int MODEL_RX_DELAYED_MIN = 3;

class mnr_model_loopback;

  int detect_latency_clocks;
  mnr_model_tx tx;
  logic [TIME_WIDTH-1:0] launch;

  function new();
    detect_latency_clocks = MODEL_DETECT_LATENCY;
    tx = new();
  endfunction

  // seq_rx_enable rises one clock after the command, the front enable one clock later
  static function logic [TIME_WIDTH-1:0] rx_first_time(logic [TIME_WIDTH-1:0] command_time,
                                                       mnr_cfg_t cfg);
    longint ahead;
    longint wait_clocks;
    if (!cfg.rx_delayed)
      return mnr_model_math::time_add(command_time, UNITS_PER_CLOCK * MODEL_RX_ENABLE_CLOCKS);
    ahead = mnr_model_math::time_diff(cfg.rx_time, command_time);
    wait_clocks = (ahead <= 0) ? 0 : (ahead + UNITS_PER_CLOCK - 1) / UNITS_PER_CLOCK;
    if (wait_clocks < MODEL_RX_DELAYED_MIN) wait_clocks = MODEL_RX_DELAYED_MIN;
    return mnr_model_math::time_add(command_time, UNITS_PER_CLOCK * (wait_clocks + 1));
  endfunction

  function void prepare(mnr_model_frame frame, logic [TIME_WIDTH-1:0] tx_now);
    launch = tx.launch_time(frame, tx_now);
    tx.impulses(frame);
    tx.shape();
  endfunction

  // Scale with round half up and saturate, as the loopback driver does
  function mnr_model_adc_clock_t adc_clock(logic [TIME_WIDTH-1:0] time_base, longint delay,
                                           int gain_64);
    mnr_model_adc_clock_t adc;
    adc.time_base = time_base;
    adc.sample = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      longint index = mnr_model_math::time_diff(time_base, launch) / UNITS_PER_SAMPLE + l - delay;
      longint value = 0;
      if (index >= 0 && index < tx.shaped.size()) begin
        value = (longint'(tx.shaped[index]) * gain_64 + (1 << (MODEL_GAIN_SHIFT - 1))) >>>
            MODEL_GAIN_SHIFT;
        if (value > MODEL_ADC_HIGH) value = MODEL_ADC_HIGH;
        if (value < MODEL_ADC_LOW) value = MODEL_ADC_LOW;
      end
      for (int a = 0; a < NUM_ANTENNAS; a++) adc.sample[a][l].i = 8'(value);
    end
    return adc;
  endfunction

  // Give clocks up to the end of the frame, because finished() of the run
  // decides whether the header was seen.
  function mnr_model_rx_result predict(mnr_model_frame frame, logic [TIME_WIDTH-1:0] tx_now,
                                       longint delay, int gain_64, logic [TIME_WIDTH-1:0] rx_first,
                                       int clocks);
    mnr_model_rx rx = new(frame);
    rx.detect_latency_clocks = detect_latency_clocks;
    prepare(frame, tx_now);
    for (int k = 0; k < clocks && !rx.finished(); k++)
    rx.push_clock(adc_clock(
                  mnr_model_math::time_add(rx_first, longint'(UNITS_PER_CLOCK) * k), delay, gain_64
                  ));
    return rx.result;
  endfunction

  function longint expected_gap(mnr_model_frame frame, longint delay);
    return longint'(UNITS_PER_SAMPLE) * delay - longint'(frame.cfg.tx_ant_delay) -
        longint'(frame.cfg.rx_ant_delay);
  endfunction

endclass
