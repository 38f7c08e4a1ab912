// Air format tables

localparam int MODEL_DELIM[DELIM_SYMBOLS] = '{-1, 1, -1, -1, 1, 1, 1, -1};
localparam int MODEL_SPREAD[DATA_PULSES] = '{
    1,
    1,
    1,
    -1,
    1,
    1,
    -1,
    -1,
    1,
    -1,
    1,
    -1,
    -1,
    -1,
    -1,
    1
};
localparam int MODEL_PULSE[PULSE_TAPS] = '{-8, 0, 38, 63, 38, 0, -8};
localparam int MODEL_PULSE_PEAK = 3;
localparam int MODEL_LEAD_CLOCKS = 12;
localparam int MODEL_ARM_CLOCKS = 2;
localparam int MODEL_SEQUENCE_STEP = 32;

class mnr_model_air;

  // Delimiter metric over a decision history
  static function longint delimiter_metric(longint decisions[$], int last);
    longint metric = 0;
    for (int i = 0; i < DELIM_SYMBOLS; i++) begin
      int index = last - (DELIM_SYMBOLS - 1) + i;
      if (index >= 0 && index < decisions.size()) metric += MODEL_DELIM[i] * decisions[index];
    end
    return metric;
  endfunction

  // Samples in a symbol
  static function int symbol_samples(int code_len);
    return SAMPLES_PER_ELEMENT * code_len;
  endfunction

endclass
