// Receive prediction

class mnr_model_rx_result;
  // Flags of record word 1, counted from bit 8
  localparam int RECORD_VALID = 0;
  localparam int RECORD_HEADER_OK = 2;
  localparam int RECORD_PAYLOAD_OK = 3;
  localparam int RECORD_STS_CHECKED = 4;
  localparam int RECORD_TAMPER = 5;
  localparam int RECORD_UNVERIFIED = 6;
  localparam int RECORD_LOCK_LOST = 7;

  bit detected;
  int detect_frame;
  longint acq_peak;
  int acq_peak_tap;
  longint acq_total;
  int acq_angle;
  logic signed [31:0] carrier_rate;
  logic signed [31:0] clock_rate;
  int jump_offset;
  int load_clock;
  int decisions_made;
  int detections;
  int armings;
  int refusal_ends;
  int armed_frame;
  bit confirmed_own;
  bit joint_angle;
  int jump_frame;
  int estimate_first;
  int frames;
  int agc_restarts;
  int candidates;
  int rejects;
  int delim_timeouts;
  int header_errors;
  int header_returns;
  int lock_losses;
  longint candidate_clock;
  longint confirm_clock;
  bit confirmed;
  int last_delim_frame;
  logic [TIME_WIDTH-1:0] rmarker;
  bit receive_timeout;
  bit delim_timeout;
  int fp_tap;
  int fp_fraction;
  int fp_peak_tap;
  int fp_early_tap;
  logic [31:0] peak_power;
  logic [31:0] noise_power;
  int angle;
  int exact_angle;
  logic [TIME_WIDTH-1:0] timestamp;
  logic [31:0] fp_power;
  logic [31:0] fit_residual;
  longint timing_correction;
  longint clock_integral;
  int loop_updates;
  int sequence_records;
  int data_records;
  int header_frame;
  bit header_done;
  bit header_late;
  logic [HEADER_FIELD_BITS-1:0] header_fields;
  bit crc_ok;
  bit header_ok;
  longint header_soft[HEADER_BITS];
  longint header_quadrature[HEADER_BITS];
  mnr_model_complex_t estimate[NUM_ANTENNAS][];
  bit sts_checked;
  bit tamper;
  bit unverified;
  bit ts_valid;
  bit lock_lost;
  int lock_lost_count;
  longint lock_report_clock;
  int lock_waited_clock;
  int notch_requests;
  int notch_marks;
  bit sts_early;
  bit sts_late;
  bit sts_low_power;
  int sts_tap;
  int sts_peak_tap;
  int sts_skips;
  int sts_repeats;
  string sts_slips;
  longint sts_power;
  real sts_power_ratio;
  mnr_model_complex_t sts_estimate[NUM_ANTENNAS][];
  longint decisions[int];
  longint metrics[int];
  longint references[int];
  int acq_phases[int];
  bit dead_frames[int];
  int skips;
  int repeats;

  // Rate loads presented to the front, by the model's own clock count
  longint load_clocks[$];
  logic signed [31:0] load_carrier_rates[$];
  logic signed [31:0] load_clock_rates[$];
  string load_kinds[$];

  // Phase of every sequence block record against H, in turns
  real sequence_turns[$];

  // Clocks in which each loss of lock is reported, by the model's own clock count
  longint lock_loss_clocks[$];

  function new();
    detected = 0;
    detect_frame = -1;
    jump_offset = 0;
    load_clock = -1;
    decisions_made = 0;
    detections = 0;
    armings = 0;
    refusal_ends = 0;
    armed_frame = -1;
    confirmed_own = 0;
    joint_angle = 0;
    jump_frame = -1;
    estimate_first = -1;
    frames = 0;
    agc_restarts = 0;
    candidates = 0;
    rejects = 0;
    delim_timeouts = 0;
    header_errors = 0;
    header_returns = 0;
    lock_losses = 0;
    candidate_clock = -1;
    confirm_clock = -1;
    confirmed = 0;
    last_delim_frame = -1;
    rmarker = '0;
    receive_timeout = 0;
    delim_timeout = 0;
    fp_tap = 0;
    fp_fraction = 0;
    fp_peak_tap = 0;
    fp_early_tap = 0;
    peak_power = '0;
    noise_power = '0;
    angle = 0;
    exact_angle = 0;
    timestamp = '0;
    fp_power = '0;
    fit_residual = '0;
    timing_correction = 0;
    clock_integral = 0;
    loop_updates = 0;
    sequence_records = 0;
    data_records = 0;
    header_frame = -1;
    header_done = 0;
    header_late = 0;
    header_fields = '0;
    crc_ok = 0;
    header_ok = 0;
    foreach (header_soft[j]) header_soft[j] = 0;
    foreach (header_quadrature[j]) header_quadrature[j] = 0;
    skips = 0;
    repeats = 0;
    sts_checked = 0;
    tamper = 0;
    unverified = 0;
    ts_valid = 0;
    lock_lost = 0;
    lock_lost_count = 0;
    lock_report_clock = -1;
    lock_waited_clock = -1;
    notch_requests = 0;
    notch_marks = 0;
    sts_early = 0;
    sts_late = 0;
    sts_low_power = 0;
    sts_tap = 0;
    sts_peak_tap = 0;
    sts_skips = 0;
    sts_repeats = 0;
    sts_power = 0;
    sts_power_ratio = 0.0;
  endfunction

  // Clear the results of a frame abandoned after its header, and keep the counts
  function void clear_frame();
    confirmed = 0;
    last_delim_frame = -1;
    rmarker = '0;
    estimate_first = -1;
    frames = 0;
    carrier_rate = '0;
    fp_tap = 0;
    fp_fraction = 0;
    fp_peak_tap = 0;
    fp_early_tap = 0;
    peak_power = '0;
    noise_power = '0;
    angle = 0;
    exact_angle = 0;
    timestamp = '0;
    fp_power = '0;
    fit_residual = '0;
    timing_correction = 0;
    clock_integral = 0;
    header_frame = -1;
    header_done = 0;
    header_late = 0;
    header_fields = '0;
    crc_ok = 0;
    header_ok = 0;
    foreach (header_soft[j]) header_soft[j] = 0;
    foreach (header_quadrature[j]) header_quadrature[j] = 0;
    foreach (estimate[a]) estimate[a].delete();
    foreach (sts_estimate[a]) sts_estimate[a].delete();
    sts_checked = 0;
    tamper = 0;
    unverified = 0;
    ts_valid = 0;
    lock_lost = 0;
    notch_marks = 0;
    sts_early = 0;
    sts_late = 0;
    sts_low_power = 0;
    sts_tap = 0;
    sts_peak_tap = 0;
    sts_power = 0;
    sts_power_ratio = 0.0;
  endfunction

  // PAYLOAD_OK is not predicted and stays zero. UNVERIFIED covers the notch requests alone,
  // because forced gain steps are not modelled.
  function mnr_rx_result_t registers();
    mnr_rx_result_t value = '0;
    value.valid = confirmed;
    value.header_ok = header_ok;
    value.timestamp = timestamp;
    value.header = header_fields;
    value.fp_tap = TAP_WIDTH'(fp_tap);
    value.fp_fraction = UNIT_FRACTION_WIDTH'(fp_fraction);
    value.peak_power = peak_power;
    value.noise_power = noise_power;
    value.fp_power = fp_power;
    value.fit_residual = fit_residual;
    value.timing_correction = 16'(timing_correction);
    value.clock_rate = 32'(clock_integral);
    value.frames = SYMBOL_COUNT_WIDTH'(frames);
    value.angle = 16'(angle);
    value.carrier_rate = carrier_rate;
    value.sts_checked = sts_checked;
    value.tamper = tamper;
    value.unverified = unverified;
    value.ts_valid = ts_valid;
    value.lock_lost = lock_lost;
    value.sts_tap = TAP_WIDTH'(sts_tap);
    value.sts_power = 32'(sts_power);
    return value;
  endfunction

  // Bits 15:8 of record word 1 for a received round message. The model stops at the header
  // result, so PAYLOAD_OK stands for a payload that decodes, and a loss of lock in the payload is
  // given by the caller.
  function logic [7:0] record_flags(bit payload_loss = 0);
    logic [7:0] flags = '0;
    bit lost = lock_lost || (payload_loss && header_ok);
    flags[RECORD_VALID] = confirmed && header_ok;
    flags[RECORD_HEADER_OK] = header_ok;
    flags[RECORD_PAYLOAD_OK] = header_ok && !lost;
    flags[RECORD_STS_CHECKED] = sts_checked;
    flags[RECORD_TAMPER] = tamper;
    flags[RECORD_UNVERIFIED] = unverified;
    flags[RECORD_LOCK_LOST] = lost;
    return flags;
  endfunction

  function void dump_words(ref logic [AXI_DATA_WIDTH-1:0] words[$]);
    words.delete();
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      foreach (estimate[a][t]) words.push_back({32'(estimate[a][t].q), 32'(estimate[a][t].i)});
    end
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int u = 0; u < STS_TAPS; u++) begin
        if (sts_checked) words.push_back({32'(sts_estimate[a][u].q), 32'(sts_estimate[a][u].i)});
        else words.push_back('0);
      end
    end
  endfunction

  function void note_load(longint clock, logic signed [31:0] carrier,
                          logic signed [31:0] clock_rate, string kind);
    load_clocks.push_back(clock);
    load_carrier_rates.push_back(carrier);
    load_clock_rates.push_back(clock_rate);
    load_kinds.push_back(kind);
  endfunction

endclass
