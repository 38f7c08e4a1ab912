// ADC port driver

typedef enum int {
  ADC_SILENT,
  ADC_FILE,
  ADC_LOOPBACK,
  ADC_PREAMBLE,
  ADC_CHANNEL
} mnr_tb_adc_mode_e;

class mnr_tb_adc_driver;
  virtual mnr_tb_radio_if vif;
  virtual mnr_tb_sys_if sys;
  mnr_tb_dac_monitor dac;
  mnr_tb_channel channel;

  mnr_tb_adc_mode_e mode = ADC_SILENT;

  // Loopback delay in samples and gain in 1/64
  longint delay = 0;
  int gain = 128;

  // Inverted loopback spans, as DAC stream indices
  longint flip_first[$];
  longint flip_last[$];

  // Carrier phase and frequency steps of the loopback over spans of DAC stream indices, in turns
  // and turns per sample from the first index of the span
  longint step_first[$];
  longint step_last[$];
  real step_turns[$];
  real step_rate[$];

  // Offset in ppm for loopback, applied to both carrier and sample clock
  real ppm = 0.0;
  real carrier_per_sample = 0.0;
  longint offset_origin = 0;

  // Endless preamble from a code
  int preamble_code[$];
  longint preamble_origin = 0;

  // Stimulus file played from a given clock
  mnr_model_pkg::mnr_model_adc_clock_t file_clocks[$];
  longint unsigned file_start_cycle;

  // Driven clocks kept for the model
  bit recording;
  mnr_model_pkg::mnr_model_adc_clock_t recorded[$];
  mnr_tb_env env;

  function new(virtual mnr_tb_radio_if vif, virtual mnr_tb_sys_if sys, mnr_tb_dac_monitor dac);
    this.vif = vif;
    this.sys = sys;
    this.dac = dac;
  endfunction

  // Loopback needs the DAC sample of the previous clock at the latest
  function void set_loopback(longint samples, int gain_64);
    if (samples < 2 * mnr_pkg::NUM_LANES) mnr_tb_log::fail("loopback delay below 6 samples");
    delay = samples;
    gain  = gain_64;
    mode  = ADC_LOOPBACK;
  endfunction

  // Take the carrier from CLOCK_RATIO, the sample rate over the carrier in 2^-16
  function void set_offset(real offset_ppm, int clock_ratio, longint origin);
    ppm = offset_ppm;
    carrier_per_sample = offset_ppm * 1.0e-6 * 65536.0 / real'(clock_ratio);
    offset_origin = origin;
  endfunction

  function void set_preamble(int code[$], longint origin, int gain_64);
    preamble_code = code;
    preamble_origin = origin;
    gain = gain_64;
    mode = ADC_PREAMBLE;
  endfunction

  function bit load_file(string path, longint unsigned start_cycle);
    mnr_model_pkg::mnr_model_adc_file reader = new();
    if (!reader.load(path)) begin
      mnr_tb_log::error("adc", $sformatf("stimulus %s: %s", path, reader.error));
      return 0;
    end
    file_clocks = reader.clocks;
    file_start_cycle = start_cycle;
    mode = ADC_FILE;
    mnr_tb_log::info("adc", $sformatf("%0d clocks from %s", file_clocks.size(), path));
    return 1;
  endfunction

  function void add_flip(longint first_index, longint last_index);
    flip_first.push_back(first_index);
    flip_last.push_back(last_index);
  endfunction

  function void add_phase_step(longint first_index, longint last_index, real turns,
                               real turns_per_sample = 0.0);
    step_first.push_back(first_index);
    step_last.push_back(last_index);
    step_turns.push_back(turns);
    step_rate.push_back(turns_per_sample);
  endfunction

  function void clear_spans();
    flip_first.delete();
    flip_last.delete();
    step_first.delete();
    step_last.delete();
    step_turns.delete();
    step_rate.delete();
  endfunction

  function logic signed [7:0] saturate(longint value);
    if (value > 127) return 8'sd127;
    if (value < -128) return -8'sd128;
    return 8'(value);
  endfunction

  // A fast transmitter clock shortens the received stream, so taps are skipped
  function mnr_pkg::mnr_iq8_t loopback_sample(longint index);
    longint elapsed = index - offset_origin;
    longint source = index - delay + longint'($floor(real'(elapsed) * ppm * 1.0e-6));
    real value = real'(dac.sample_at(source)) * real'(gain) / 64.0;
    real turns = real'(elapsed) * carrier_per_sample;
    for (int span = 0; span < flip_first.size(); span++)
    if (source >= flip_first[span] && source <= flip_last[span]) value = -value;
    for (int span = 0; span < step_first.size(); span++)
    if (source >= step_first[span] && source <= step_last[span])
      turns += step_turns[span] + real'(source - step_first[span]) * step_rate[span];
    turns = turns - $floor(turns);
    return {
      saturate(longint'($floor(value * $cos(2.0 * 3.14159265358979 * turns) + 0.5))),
      saturate(longint'($floor(value * $sin(2.0 * 3.14159265358979 * turns) + 0.5)))
    };
  endfunction

  function mnr_pkg::mnr_iq8_t preamble_sample(longint index);
    longint symbol;
    longint sum = 0;
    if (index < preamble_origin) return '0;
    symbol = longint'(mnr_pkg::SAMPLES_PER_ELEMENT) * preamble_code.size();
    for (int tap = 0; tap < mnr_pkg::PULSE_TAPS; tap++) begin
      longint position = (index - preamble_origin - longint'(tap)) % symbol;
      int element;
      int weight;
      if (position < 0 || position % longint'(mnr_pkg::SAMPLES_PER_ELEMENT) != 0) continue;
      element = int'(position / longint'(mnr_pkg::SAMPLES_PER_ELEMENT));
      weight  = mnr_model_pkg::MODEL_PULSE[tap];
      sum += weight * preamble_code[element];
    end
    return {saturate((sum * gain + 32) >>> 6), 8'sd0};
  endfunction

  task automatic run();
    forever begin
      @(posedge vif.clk);
      drive(sys.cycle + 1);
    end
  endtask

  // Choose the samples that stand at the port in the given clock
  function mnr_pkg::mnr_iq8_t [mnr_pkg::NUM_ANTENNAS-1:0][mnr_pkg::NUM_LANES-1:0] samples_at(
      longint unsigned cycle);
    mnr_pkg::mnr_iq8_t [mnr_pkg::NUM_ANTENNAS-1:0][mnr_pkg::NUM_LANES-1:0] next;
    next = '0;
    case (mode)
      ADC_LOOPBACK, ADC_PREAMBLE: begin
        for (int lane = 0; lane < mnr_pkg::NUM_LANES; lane++) begin
          longint index = 3 * longint'(cycle) + longint'(lane);
          mnr_pkg::mnr_iq8_t value = (mode == ADC_LOOPBACK) ? loopback_sample(
              index
          ) : preamble_sample(
              index
          );
          for (int antenna = 0; antenna < mnr_pkg::NUM_ANTENNAS; antenna++)
          next[antenna][lane] = value;
        end
      end
      ADC_CHANNEL: begin
        for (int lane = 0; lane < mnr_pkg::NUM_LANES; lane++) begin
          mnr_pkg::mnr_iq8_t value = channel.sample(3 * longint'(cycle) + longint'(lane));
          for (int antenna = 0; antenna < mnr_pkg::NUM_ANTENNAS; antenna++)
          next[antenna][lane] = value;
        end
      end
      ADC_FILE: begin
        if (cycle >= file_start_cycle && cycle - file_start_cycle < longint'(file_clocks.size()))
          next = file_clocks[cycle-file_start_cycle].sample;
      end
      default: ;
    endcase
    return next;
  endfunction

  task automatic drive(longint unsigned cycle);
    mnr_pkg::mnr_iq8_t [mnr_pkg::NUM_ANTENNAS-1:0][mnr_pkg::NUM_LANES-1:0] next;
    next = samples_at(cycle);
    if (recording) begin
      mnr_model_pkg::mnr_model_adc_clock_t entry;
      entry.time_base = env.time_at(cycle);
      entry.sample = next;
      recorded.push_back(entry);
    end
    vif.adc_sample <= next;
  endtask

endclass
