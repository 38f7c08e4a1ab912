// Receive prediction
//
// API
//   detected, detect_frame, acq_peak, acq_peak_tap, acq_total, acq_angle
//   carrier_rate, clock_rate     loaded at detection
//   jump_frame, estimate_first   frame of the re-phase, first estimator frame
//   frames                       accumulated frame count F
//   confirmed, last_delim_frame, rmarker
//   receive_timeout, delim_timeout
//   fp_tap, fp_fraction, peak_power, noise_power, angle, timestamp
//   estimate[a][t]               H of antenna a, tap t
//   decisions[frame], metrics[frame], reference
//   skips, repeats               slips seen by the labeller
//   registers()                  mnr_rx_result_t for the register file
//   dump_words(q)                estimate dump, 64-bit words in bus order

class mnr_model_rx_result;

  bit detected;
  int detect_frame;
  longint acq_peak;
  int acq_peak_tap;
  longint acq_total;
  int acq_angle;
  logic signed [31:0] carrier_rate;
  logic signed [31:0] clock_rate;
  int jump_frame;
  int estimate_first;
  int frames;
  bit confirmed;
  int last_delim_frame;
  logic [TIME_WIDTH-1:0] rmarker;
  bit receive_timeout;
  bit delim_timeout;
  int fp_tap;
  int fp_fraction;
  logic [31:0] peak_power;
  logic [31:0] noise_power;
  int angle;
  logic [TIME_WIDTH-1:0] timestamp;
  mnr_model_complex_t estimate[NUM_ANTENNAS][];
  longint decisions[int];
  longint metrics[int];
  longint reference;
  int skips;
  int repeats;

  function new();
    detected = 0;
    detect_frame = -1;
    jump_frame = -1;
    estimate_first = -1;
    frames = 0;
    confirmed = 0;
    last_delim_frame = -1;
    rmarker = '0;
    receive_timeout = 0;
    delim_timeout = 0;
    fp_tap = 0;
    fp_fraction = 0;
    peak_power = '0;
    noise_power = '0;
    angle = 0;
    timestamp = '0;
  endfunction

  function mnr_rx_result_t registers();
    mnr_rx_result_t value = '0;
    value.valid = confirmed;
    value.timestamp = timestamp;
    value.fp_tap = TAP_WIDTH'(fp_tap);
    value.fp_fraction = UNIT_FRACTION_WIDTH'(fp_fraction);
    value.peak_power = peak_power;
    value.noise_power = noise_power;
    value.frames = SYMBOL_COUNT_WIDTH'(frames);
    value.angle = 16'(angle);
    value.carrier_rate = carrier_rate;
    return value;
  endfunction

  function void dump_words(ref logic [AXI_DATA_WIDTH-1:0] words[$]);
    words.delete();
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      foreach (estimate[a][t]) words.push_back({32'(estimate[a][t].q), 32'(estimate[a][t].i)});
    end
    repeat (NUM_ANTENNAS * STS_PULSES_PER_BLOCK) words.push_back('0);
  endfunction

endclass
