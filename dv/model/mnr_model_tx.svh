// Transmitter model

class mnr_model_tx;

  mnr_model_keystream keystream;
  byte signed impulse[];
  byte signed shaped[];

  function new();
    keystream = new();
  endfunction

  // Section lengths in samples
  function longint sequence_start(mnr_model_frame frame);
    return longint'(frame.symbol_samples()) * (frame.pre_symbols() + DELIM_SYMBOLS + GUARD_SYMBOLS);
  endfunction

  function longint header_start(mnr_model_frame frame);
    return sequence_start(frame) + longint'(STS_PULSE_SPACING) * frame.sts_pulses();
  endfunction

  function longint payload_start(mnr_model_frame frame);
    return header_start(frame) + HEADER_BITS * HEADER_PERIODS_PER_BIT * DATA_PERIOD_SAMPLES;
  endfunction

  function longint frame_samples(mnr_model_frame frame);
    return payload_start(frame) +
        longint'(DATA_PERIOD_SAMPLES) * 2 * (8 * frame.payload_len() + 16 + TAIL_BITS);
  endfunction

  // Header with its CRC
  // The reserved field bits are sent as zero whatever TX_HEADER holds.
  function void header_bits(mnr_model_frame frame, ref bit bits[$]);
    logic [HEADER_FIELD_BITS-1:0] fields = {2'b00, frame.cfg.tx_header[13:0]};
    logic [15:0] crc = mnr_model_crc::header(fields);
    bits.delete();
    for (int b = 0; b < HEADER_FIELD_BITS; b++) bits.push_back(fields[b]);
    for (int b = 15; b >= 0; b--) bits.push_back(crc[b]);
  endfunction

  // Payload, frame check and tail through the encoder
  function void payload_bits(mnr_model_frame frame, ref bit coded[$]);
    byte unsigned bytes[$];
    bit plain[$];
    logic [15:0] crc;
    for (int n = 0; n < frame.payload_len(); n++) bytes.push_back(frame.payload[n]);
    crc = mnr_model_crc::payload(bytes);
    foreach (bytes[n]) for (int b = 0; b < 8; b++) plain.push_back(bytes[n][b]);
    for (int b = 15; b >= 0; b--) plain.push_back(crc[b]);
    repeat (TAIL_BITS) plain.push_back(1'b0);
    mnr_model_encoder::encode(plain, coded);
  endfunction

  // Place one spread data period
  function void place_period(longint start, bit value);
    for (int k = 0; k < DATA_PULSES; k++) begin
      int polarity = (value ? -1 : 1) * MODEL_SPREAD[k];
      impulse[start+SAMPLES_PER_ELEMENT*k] = byte'(polarity);
    end
  endfunction

  function void impulses(mnr_model_frame frame);
    int symbol = frame.symbol_samples();
    longint position;
    int polarity[$];
    bit bits[$];

    impulse = new[frame_samples(frame)];
    foreach (impulse[n]) impulse[n] = 0;

    // Preamble and delimiter
    for (int s = 0; s < frame.pre_symbols() + DELIM_SYMBOLS; s++) begin
      int sign = (s < frame.pre_symbols()) ? 1 : MODEL_DELIM[s-frame.pre_symbols()];
      for (int k = 0; k < frame.code_len(); k++) begin
        int polarity = sign * frame.code[k];
        longint n = longint'(symbol) * s + SAMPLES_PER_ELEMENT * k;
        impulse[n] = byte'(polarity);
      end
    end

    // Ranging sequence
    keystream.polarities(frame.key, frame.nonce, frame.counter, frame.sts_pulses(), polarity);
    position = sequence_start(frame);
    foreach (polarity[p]) begin
      impulse[position] = byte'(polarity[p]);
      position += STS_PULSE_SPACING;
    end

    // Header, eight periods a bit
    header_bits(frame, bits);
    position = header_start(frame);
    foreach (bits[b]) begin
      repeat (HEADER_PERIODS_PER_BIT) begin
        place_period(position, bits[b]);
        position += DATA_PERIOD_SAMPLES;
      end
    end

    // Coded payload, one period a bit
    payload_bits(frame, bits);
    foreach (bits[b]) begin
      place_period(position, bits[b]);
      position += DATA_PERIOD_SAMPLES;
    end
  endfunction

  function void shape();
    shaped = new[impulse.size()];
    foreach (shaped[n]) begin
      int sum = 0;
      for (int j = 0; j < PULSE_TAPS; j++) begin
        if (n - j >= 0) sum += MODEL_PULSE[j] * int'(impulse[n-j]);
      end
      shaped[n] = byte'(sum);
    end
  endfunction

  function logic [TIME_WIDTH-1:0] launch_time(mnr_model_frame frame, logic [TIME_WIDTH-1:0] now);
    if (frame.cfg.tx_delayed) return frame.cfg.tx_time;
    return mnr_model_math::time_add(now, UNITS_PER_CLOCK * (MODEL_LEAD_CLOCKS + MODEL_ARM_CLOCKS));
  endfunction

  function bit is_late(logic [TIME_WIDTH-1:0] now, logic [TIME_WIDTH-1:0] launch);
    return mnr_model_math::time_diff(launch, now) <
        UNITS_PER_CLOCK * (MODEL_LEAD_CLOCKS + MODEL_ARM_CLOCKS);
  endfunction

  function logic [TIME_WIDTH-1:0] tx_timestamp(mnr_model_frame frame,
                                               logic [TIME_WIDTH-1:0] launch);
    longint offset = longint'(UNITS_PER_SAMPLE) * frame.symbol_samples() * (frame.pre_symbols() + DELIM_SYMBOLS);
    return mnr_model_math::time_add(
        launch, offset + PULSE_GROUP_DELAY_UNITS + frame.cfg.tx_ant_delay
    );
  endfunction

  // DAC clocks of a frame commanded in the clock with time base now
  // The lane comes from the launch time relative to a real clock, because 2^40
  // is not a multiple of 192 and the lane of a time shifts at every wrap.
  function void predict_tx_samples(mnr_model_frame frame, logic [TIME_WIDTH-1:0] now,
                                   ref mnr_model_dac_clock_t clocks[$]);
    logic [TIME_WIDTH-1:0] launch = launch_time(frame, now);
    longint ahead = mnr_model_math::time_diff(launch, now);
    int lane = int'((ahead % UNITS_PER_CLOCK) / UNITS_PER_SAMPLE);
    logic [TIME_WIDTH-1:0] first_clock;
    longint total;

    clocks.delete();
    if (is_late(now, launch)) return;
    impulses(frame);
    shape();
    total = shaped.size();
    first_clock = mnr_model_math::time_add(launch, -longint'(UNITS_PER_SAMPLE) * lane);

    for (longint c = 0; 3 * c - lane < total; c++) begin
      mnr_model_dac_clock_t entry;
      entry.time_base = mnr_model_math::time_add(first_clock, UNITS_PER_CLOCK * c);
      entry.enable = 1'b1;
      for (int l = 0; l < NUM_LANES; l++) begin
        longint n = 3 * c + l - lane;
        entry.sample[l].i = (n >= 0 && n < total) ? shaped[n] : 8'sd0;
        entry.sample[l].q = 8'sd0;
      end
      clocks.push_back(entry);
    end
  endfunction

endclass
