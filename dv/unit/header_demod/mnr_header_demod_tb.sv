// Header demodulator testbench

module mnr_header_demod_tb;
  import mnr_pkg::*;
  import mnr_rx_header_pkg::*;

  localparam int MAX_CLOCKS = 400_000;
  localparam int HEADER_CLOCK_LIMIT = 20_000;
  localparam int DONE_LATENCY = 25;
  localparam int FRAME_COUNTS[3] = '{16, 64, 4096};
  localparam int WEIGHT_LEAD = 6;

  typedef enum int {
    SLIP_NONE,
    SLIP_SKIP,
    SLIP_REPEAT
  } slip_t;

  typedef struct {
    int channel_i[NUM_ANTENNAS][RAKE_TAPS];
    int channel_q[NUM_ANTENNAS][RAKE_TAPS];
  } channel_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mnr_cfg_t cfg;
  logic start;
  logic [FRAME_WIDTH-1:0] last_frame;
  logic abort;
  mnr_lanes_t [NUM_ANTENNAS-1:0] lanes;
  mnr_label_bundle_t label;
  logic weight_load;
  rake_weights_t [NUM_ANTENNAS-1:0] weight;
  logic busy;
  mnr_header_result_t result;
  logic fault;
  logic soft_valid;
  logic signed [SOFT_WIDTH-1:0] soft_value;
  logic [WEIGHT_LOG2_WIDTH-1:0] soft_scale;
  logic [31:0] phase;
  mnr_data_ref_t [NUM_ANTENNAS-1:0] record;
  logic signed [TRACK_PHASE_WIDTH-1:0] record_phase;

  mnr_rx_header u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .ctl_hdr_start     (start),
      .ctl_hdr_last_frame(last_frame),
      .ctl_hdr_offset    ('0),
      .ctl_hdr_abort     (abort),
      .front_hdr_lanes_p0(lanes),
      .front_hdr_label_p0(label),
      .front_hdr_phase_p0(phase),
      .fp_hdr_weight_load(weight_load),
      .fp_hdr_weight     (weight),
      .hdr_ctl_busy      (busy),
      .hdr_ctl_result    (result),
      .hdr_ctl_fault     (fault),
      .hdr_ctl_soft_valid(soft_valid),
      .hdr_ctl_soft      (soft_value),
      .hdr_pay_soft_valid(),
      .hdr_pay_soft      (),
      .hdr_pay_soft_scale(soft_scale),
      .hdr_pay_fault     (),
      .hdr_trk_ref       (record),
      .hdr_trk_phase     (record_phase)
  );

  always #1 clk = ~clk;

  // Generator and model state
  int taps;
  longint position;
  int first_frame;
  longint header_origin;
  int clock_index;
  bit generating = 0;
  bit transmitted[HEADER_BITS];
  channel_t channel;
  int noise_amplitude;
  int settle_begin;
  int settle_end;
  int lane_drop_percent;
  slip_t slip_at[int];
  longint expected_soft[HEADER_BITS];
  longint expected_ref[HEADER_BITS][NUM_ANTENNAS][3][2];
  int bit_start_clock[HEADER_BITS+1];
  int records_seen = 0;
  int skips_in_header;
  int repeats_in_header;
  bit weights_cleared;
  int weight_log2;

  int errors = 0;
  int cycle = 0;
  int soft_seen = 0;
  int end_cycle = -1;
  int done_latency = -1;
  int dones = 0;
  int faults = 0;

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $display("[header] clock %0d: %s", cycle, message);
  endfunction

  // CRC-16 0x1021, one bit at a time, no reflection
  function automatic logic [15:0] crc_step(logic [15:0] crc, bit value);
    bit feedback = crc[15] ^ value;
    crc = {crc[14:0], 1'b0};
    if (feedback) crc ^= CRC_POLY;
    return crc;
  endfunction

  function automatic logic [15:0] crc_bits(bit bits[HEADER_BITS], int count);
    logic [15:0] crc = HEADER_CRC_INIT;
    for (int k = 0; k < count; k++) crc = crc_step(crc, bits[k]);
    return crc;
  endfunction

  function automatic int spread(int k);
    return SPREAD_NEGATIVE[k] ? -1 : 1;
  endfunction

  function automatic int clip(int value);
    if (value > 127) return 127;
    if (value < -127) return -127;
    return value;
  endfunction

  // Sample of one antenna at a label position
  function automatic mnr_iq8_t sample_at(longint at, int antenna);
    longint offset = at - header_origin - (longint'(cfg.p_ref) - RAKE_LEAD);
    int value_i = int'($urandom_range(2 * noise_amplitude)) - noise_amplitude;
    int value_q = int'($urandom_range(2 * noise_amplitude)) - noise_amplitude;
    mnr_iq8_t sample;
    if (offset >= 0 && offset < HEADER_SAMPLES) begin
      int pulse = int'(offset / SAMPLES_PER_ELEMENT);
      int index = int'(offset % SAMPLES_PER_ELEMENT);
      int bit_index = pulse / (DATA_PULSES * HEADER_PERIODS_PER_BIT);
      int polarity = (transmitted[bit_index] ? -1 : 1) * spread(pulse % DATA_PULSES);
      value_i += polarity * channel.channel_i[antenna][index];
      value_q += polarity * channel.channel_q[antenna][index];
    end else if (offset >= HEADER_SAMPLES) begin
      value_i += int'($urandom_range(120)) - 60;
      value_q += int'($urandom_range(120)) - 60;
    end
    sample.i = SAMPLE_WIDTH'(clip(value_i));
    sample.q = SAMPLE_WIDTH'(clip(value_q));
    return sample;
  endfunction

  // Add one usable sample to the expected soft values
  function automatic void model_sample(longint at, int antenna, mnr_iq8_t sample);
    longint offset = at - header_origin - (longint'(cfg.p_ref) - RAKE_LEAD);
    int pulse;
    int index;
    if (offset < 0 || offset >= HEADER_SAMPLES) return;
    pulse = int'(offset / SAMPLES_PER_ELEMENT);
    index = int'(offset % SAMPLES_PER_ELEMENT);
    expected_soft[pulse/(DATA_PULSES*HEADER_PERIODS_PER_BIT)] +=
        longint'(spread(pulse % DATA_PULSES)) *
        (longint'(weight[antenna][index].i) * longint'(sample.i) +
         longint'(weight[antenna][index].q) * longint'(sample.q));

    // Sum the reference taps for the tracking record
    if (index >= RAKE_LEAD - 1 && index <= RAKE_LEAD + 1) begin
      int bit_index = pulse / (DATA_PULSES * HEADER_PERIODS_PER_BIT);
      expected_ref[bit_index][antenna][index-RAKE_LEAD+1][1] +=
          longint'(spread(pulse % DATA_PULSES)) * longint'(sample.i);
      expected_ref[bit_index][antenna][index-RAKE_LEAD+1][0] +=
          longint'(spread(pulse % DATA_PULSES)) * longint'(sample.q);
    end
  endfunction

  function automatic mnr_label_t label_at(longint at);
    mnr_label_t result_label;
    result_label.valid = 1'b1;
    result_label.repeat_tap = 1'b0;
    result_label.frame = FRAME_WIDTH'(first_frame + int'(at / taps));
    result_label.tap = TAP_WIDTH'(at % taps);
    return result_label;
  endfunction

  function automatic bit in_header(longint at);
    longint offset = at - header_origin - (longint'(cfg.p_ref) - RAKE_LEAD);
    return offset >= 0 && offset < HEADER_SAMPLES;
  endfunction

  // Drive three labelled lanes per clock, slipping where scheduled
  // The first 20 clocks of the settle gap clear only the label valid bits, so
  // that both valid bits are seen to gate a sample.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (generating) begin
      slip_t slip;
      longint at[NUM_LANES];
      mnr_lanes_t [NUM_ANTENNAS-1:0] next_lanes;
      mnr_label_bundle_t next_label;
      bit settled;
      slip = slip_at.exists(clock_index) ? slip_at[clock_index] : SLIP_NONE;
      settled = (clock_index < settle_begin) || (clock_index >= settle_end);

      next_label = '0;
      case (slip)
        SLIP_SKIP: begin
          next_label.skip = 1'b1;
          next_label.skip_frame = label_at(position).frame;
          next_label.skip_tap = label_at(position).tap;
          if (in_header(position)) skips_in_header++;
          position++;
        end
        SLIP_REPEAT: begin
          if (in_header(position)) repeats_in_header++;
          position--;
        end
        default: ;
      endcase
      for (int l = 0; l < NUM_LANES; l++) begin
        at[l] = position + l;
        next_label.lane[l] = label_at(at[l]);
        next_label.lane[l].valid = settled;
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          next_lanes[a].valid[l] = (settled || clock_index < settle_begin + 20)
              && (int'($urandom_range(99)) >= lane_drop_percent);
          next_lanes[a].sample[l] = sample_at(at[l], a);
        end
      end
      if (slip == SLIP_REPEAT) begin
        next_label.lane[0].repeat_tap = 1'b1;
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          next_lanes[a].sample[0].i = SAMPLE_WIDTH'(int'($urandom_range(254)) - 127);
          next_lanes[a].sample[0].q = SAMPLE_WIDTH'(int'($urandom_range(254)) - 127);
        end
      end
      // Note the clock that carries the first sample of each bit
      for (int l = 0; l < NUM_LANES; l++) begin
        longint offset;
        longint bit_index;
        offset = at[l] - header_origin - (longint'(cfg.p_ref) - RAKE_LEAD);
        bit_index = offset / (DATA_PULSES * HEADER_PERIODS_PER_BIT * SAMPLES_PER_ELEMENT);
        if (!next_label.lane[l].repeat_tap && offset >= 0 && bit_index <= HEADER_BITS &&
            bit_start_clock[bit_index] < 0) begin
          bit_start_clock[bit_index] = clock_index;
        end
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (!next_label.lane[l].repeat_tap && next_label.lane[l].valid) begin
          for (int a = 0; a < NUM_ANTENNAS; a++) begin
            if (next_lanes[a].valid[l]) model_sample(at[l], a, next_lanes[a].sample[l]);
          end
        end
      end
      if (end_cycle < 0 && at[NUM_LANES-1] - header_origin - (longint'(cfg.p_ref) - RAKE_LEAD)
          >= HEADER_SAMPLES) begin
        end_cycle = cycle + 1;
      end
      position += NUM_LANES;
      clock_index++;
      lanes <= next_lanes;
      label <= next_label;
      phase <= 32'(clock_index - 1) << 16;
    end else begin
      lanes <= '0;
      phase <= '0;
      label <= '0;
    end
  end

  // Compare every soft value and result
  always @(posedge clk) begin
    if (rst_n && soft_valid) begin
      if (soft_seen >= HEADER_BITS) begin
        fail("soft value beyond the header");
      end else if (longint'(soft_value) != expected_soft[soft_seen]) begin
        fail($sformatf("bit %0d: soft %0d, expected %0d", soft_seen, soft_value, expected_soft[soft_seen]));
      end
      soft_seen++;
    end
    if (rst_n && record[0].valid) begin
      if (records_seen >= HEADER_BITS) begin
        fail("tracking record beyond the header");
      end else begin
        check_record(records_seen);
      end
      records_seen++;
    end
    if (rst_n && result.done) begin
      dones++;
      if (end_cycle >= 0) done_latency = cycle - end_cycle;
    end
    if (rst_n && fault) faults++;
  end

  // Tracking record of one bit, flipped by the decision
  function automatic void check_record(int bit_index);
    longint sign = (expected_soft[bit_index] < 0) ? -1 : 1;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int d = 0; d < 3; d++) begin
        if (longint'(record[a].y[d].i) != sign * expected_ref[bit_index][a][d][1] ||
            longint'(record[a].y[d].q) != sign * expected_ref[bit_index][a][d][0]) begin
          fail($sformatf("bit %0d: record at antenna %0d tap %0d is %0d %0d, expected %0d %0d",
                         bit_index, a, d, record[a].y[d].i, record[a].y[d].q,
                         sign * expected_ref[bit_index][a][d][1],
                         sign * expected_ref[bit_index][a][d][0]));
        end
      end
    end
    if (record_phase != 16'(bit_start_clock[bit_index+1])) begin
      fail($sformatf("bit %0d: record phase %0d, expected %0d", bit_index, record_phase,
                     16'(bit_start_clock[bit_index+1])));
    end
  endfunction

  // Estimate of a tap over a number of frames, with the correlator gain
  // taken as the 2L/3 non-zero elements of a random code
  function automatic longint estimate_of(int tap, int frames, int length);
    return longint'(frames) * longint'(2 * length / 3) * longint'(tap);
  endfunction

  // Scale the estimates to weights from the leading one of the largest component
  function automatic void scale_weights(longint estimate_i[NUM_ANTENNAS][RAKE_TAPS],
                                        longint estimate_q[NUM_ANTENNAS][RAKE_TAPS]);
    longint largest = 0;
    int lead = 0;
    int shift;
    foreach (estimate_i[a, k]) begin
      if (estimate_i[a][k] > largest) largest = estimate_i[a][k];
      if (-estimate_i[a][k] > largest) largest = -estimate_i[a][k];
      if (estimate_q[a][k] > largest) largest = estimate_q[a][k];
      if (-estimate_q[a][k] > largest) largest = -estimate_q[a][k];
    end
    while ((largest >> (lead + 1)) != 0) lead++;
    shift = ((lead > WEIGHT_LEAD) ? lead - WEIGHT_LEAD : 0) + int'(cfg.rake_shift);
    foreach (estimate_i[a, k]) begin
      weight[a][k].i = SAMPLE_WIDTH'(truncate(estimate_i[a][k], shift));
      weight[a][k].q = SAMPLE_WIDTH'(truncate(estimate_q[a][k], shift));
    end
  endfunction

  function automatic int truncate(longint value, int shift);
    longint kept = ((value < 0) ? -value : value) >> shift;
    return int'((value < 0) ? -kept : kept);
  endfunction

  // Leading one of the largest weight magnitude
  function automatic int largest_weight_log2();
    int largest = 0;
    int result_log2 = 0;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int k = 0; k < RAKE_TAPS; k++) begin
        int magnitude_i = (weight[a][k].i < 0) ? -int'(weight[a][k].i) : int'(weight[a][k].i);
        int magnitude_q = (weight[a][k].q < 0) ? -int'(weight[a][k].q) : int'(weight[a][k].q);
        if (magnitude_i > largest) largest = magnitude_i;
        if (magnitude_q > largest) largest = magnitude_q;
      end
    end
    while ((largest >> (result_log2 + 1)) != 0) result_log2++;
    return result_log2;
  endfunction

  // A frame count of 0 takes the channel taps as the weights
  task automatic setup(int length, int p_ref, int frame, bit corrupt, int noise, int frames = 0,
                       int gain_percent = 100);
    logic [15:0] crc;
    longint estimate_i[NUM_ANTENNAS][RAKE_TAPS];
    longint estimate_q[NUM_ANTENNAS][RAKE_TAPS];
    cfg = '0;
    cfg.code_len = CODE_LEN_WIDTH'(length);
    cfg.p_ref = TAP_WIDTH'(p_ref);
    taps = 8 * length;
    first_frame = frame;
    position = longint'($urandom_range(taps - 1));
    header_origin = longint'(3 * taps);
    last_frame = FRAME_WIDTH'(first_frame + 3 - 1 - GUARD_SYMBOLS);
    clock_index = 0;
    noise_amplitude = noise;
    settle_begin = -1;
    settle_end = -1;
    lane_drop_percent = 0;
    slip_at.delete();
    skips_in_header = 0;
    repeats_in_header = 0;
    soft_seen = 0;
    end_cycle = -1;
    done_latency = -1;
    dones = 0;
    faults = 0;
    for (int k = 0; k < HEADER_BITS; k++) expected_soft[k] = 0;
    foreach (expected_ref[k, a, d, part]) expected_ref[k][a][d][part] = 0;
    foreach (bit_start_clock[k]) bit_start_clock[k] = -1;
    records_seen = 0;

    for (int k = 0; k < HEADER_FIELD_BITS; k++) transmitted[k] = (k < 14) ? 1'($urandom) : 1'b0;
    crc = crc_bits(transmitted, HEADER_FIELD_BITS);
    for (int k = 0; k < 16; k++) transmitted[HEADER_FIELD_BITS+k] = crc[15-k];
    if (corrupt) begin
      int flipped = HEADER_FIELD_BITS + int'($urandom_range(15));
      transmitted[flipped] = !transmitted[flipped];
    end

    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int k = 0; k < RAKE_TAPS; k++) begin
        int scale = (k == RAKE_LEAD) ? 48 : (k == RAKE_LEAD + 1 || k == RAKE_LEAD + 3) ? 20 : 6;
        scale = (scale * gain_percent + 50) / 100;
        channel.channel_i[a][k] = int'($urandom_range(2 * scale)) - scale;
        channel.channel_q[a][k] = int'($urandom_range(2 * scale)) - scale;
        if (frames == 0) begin
          weight[a][k].i = SAMPLE_WIDTH'(channel.channel_i[a][k]);
          weight[a][k].q = SAMPLE_WIDTH'(channel.channel_q[a][k]);
        end
        estimate_i[a][k] = estimate_of(channel.channel_i[a][k], frames, length);
        estimate_q[a][k] = estimate_of(channel.channel_q[a][k], frames, length);
      end
    end
    if (frames != 0) scale_weights(estimate_i, estimate_q);
    weights_cleared = 0;
    weight_log2 = largest_weight_log2();
  endtask

  // Clock index at which lane 0 reaches a label position
  function automatic int clock_of(longint at);
    return int'((at - position) / NUM_LANES) + clock_index;
  endfunction

  task automatic run_header(string label_text, int start_clock, int load_clock,
                            bit expect_fault, bit expect_ok, bit already_started = 0);
    int begin_cycle;
    bit decided[HEADER_BITS];
    logic [HEADER_FIELD_BITS-1:0] fields;
    bit model_ok;
    bit started;
    bit loaded = 0;
    started = already_started;

    generating = 1'b1;
    begin_cycle = cycle;
    while (dones == 0 && cycle - begin_cycle < HEADER_CLOCK_LIMIT) begin
      @(posedge clk);
      start <= 1'b0;
      weight_load <= 1'b0;
      if (!started && clock_index >= start_clock) begin
        start <= 1'b1;
        started = 1;
      end
      if (!loaded && clock_index >= load_clock) begin
        weight_load <= 1'b1;
        loaded = 1;
      end
    end
    @(posedge clk);
    start <= 1'b0;
    weight_load <= 1'b0;
    generating = 1'b0;
    if (dones != 1) fail($sformatf("%s: %0d done pulses", label_text, dones));

    for (int k = 0; k < HEADER_BITS; k++) decided[k] = expected_soft[k] < 0;
    for (int k = 0; k < HEADER_FIELD_BITS; k++) fields[k] = decided[k];
    model_ok = 1;
    begin
      logic [15:0] crc = crc_bits(decided, HEADER_FIELD_BITS);
      for (int k = 0; k < 16; k++) if (decided[HEADER_FIELD_BITS+k] != crc[15-k]) model_ok = 0;
    end

    if (expect_fault) begin
      if (faults != 1) fail($sformatf("%s: %0d faults, expected one", label_text, faults));
      if (result.crc_ok) fail($sformatf("%s: CRC reported good after a fault", label_text));
    end else begin
      if (faults != 0) fail($sformatf("%s: unexpected fault", label_text));
      if (soft_seen != HEADER_BITS) fail($sformatf("%s: %0d soft values", label_text, soft_seen));
      if (records_seen != HEADER_BITS)
        fail($sformatf("%s: %0d tracking records", label_text, records_seen));
      if (model_ok != expect_ok) fail($sformatf("%s: model CRC %0d, scenario wants %0d", label_text, model_ok, expect_ok));
      if (weights_cleared) begin
        for (int k = 0; k < HEADER_BITS; k++)
          if (expected_soft[k] != 0) fail($sformatf("%s: model soft value %0d not zero", label_text, k));
      end else begin
        for (int k = 0; k < HEADER_BITS; k++)
          if (decided[k] != transmitted[k]) fail($sformatf("%s: model bit %0d wrong, noise too high", label_text, k));
      end
      if (soft_scale != WEIGHT_LOG2_WIDTH'(weight_log2))
        fail($sformatf("%s: weight scale %0d, expected %0d", label_text, soft_scale, weight_log2));
      if (result.crc_ok != model_ok) fail($sformatf("%s: CRC ok %0d, expected %0d", label_text, result.crc_ok, model_ok));
      if (result.fields != fields) fail($sformatf("%s: fields %h, expected %h", label_text, result.fields, fields));
      if (done_latency != DONE_LATENCY)
        fail($sformatf("%s: done %0d clocks after the header, expected %0d", label_text,
                       done_latency, DONE_LATENCY));
    end
    if (busy) fail($sformatf("%s: busy after done", label_text));
    $display("[header] %s: L = %0d, P_REF = %0d, fields %h, CRC ok %0d, fault %0d, weight scale %0d, %0d skips and %0d repeats in the header, %0d clocks, done %0d clocks after the header",
             label_text, taps / 8, cfg.p_ref, result.fields, result.crc_ok, faults, soft_scale,
             skips_in_header, repeats_in_header, cycle - begin_cycle, done_latency);
    repeat (5) @(posedge clk);
  endtask

  initial begin
    #(2 * MAX_CLOCKS);
    $display("TEST FAILED header_demod: watchdog after %0d clocks", MAX_CLOCKS);
    $fatal(1);
  end

  initial begin
    int seed = 1;
    int header_clock;
    int bit_clocks;
    bit check_bits[HEADER_BITS];
    logic [15:0] check;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("[header] seed %0d", seed);

    // Check the testbench CRC against the value for "123456789"
    check = HEADER_CRC_INIT;
    for (int c = 0; c < 9; c++) begin
      logic [7:0] character;
      character = 8'h31 + 8'(c);
      for (int b = 7; b >= 0; b--) check = crc_step(check, character[b]);
    end
    if (check != 16'h29B1) fail($sformatf("testbench CRC %h, expected 29B1", check));

    start = 1'b0;
    abort = 1'b0;
    weight_load = 1'b0;
    cfg = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    bit_clocks = HEADER_SAMPLES / HEADER_BITS / NUM_LANES;

    // Clean header, weights before the start
    setup(127, 64, 100, 0, 6);
    header_clock = clock_of(header_origin);
    run_header("clean", header_clock - 500, 2, 0, 1);

    // Weights after the third bit, a skip and a repeat mid-header, P_REF at 0
    setup(31, 0, 7, 0, 10);
    header_clock = clock_of(header_origin);
    slip_at[header_clock + 7 * bit_clocks + 50] = SLIP_SKIP;
    slip_at[header_clock + 19 * bit_clocks + 11] = SLIP_REPEAT;
    run_header("slips, late weights", header_clock - 100, header_clock + 3 * bit_clocks + 30, 0, 1);

    // Corrupted CRC bit, frame numbers wrap, slips on a bit edge
    setup(64, 1, 16'hFFFE, 1, 8);
    header_clock = clock_of(header_origin);
    slip_at[clock_of(header_origin + 4 * 1024)] = SLIP_SKIP;
    slip_at[clock_of(header_origin + 9 * 1024)] = SLIP_REPEAT;
    slip_at[clock_of(header_origin + 9 * 1024) + 1] = SLIP_REPEAT;
    run_header("corrupted CRC", header_clock - 200, header_clock + 300, 0, 0);

    // Settle gap and lanes dropped per antenna
    setup(31 + int'($urandom_range(96)), int'($urandom_range(200)), int'($urandom), 0, 4);
    header_clock = clock_of(header_origin);
    settle_begin = header_clock + 12 * bit_clocks;
    settle_end = settle_begin + 60;
    lane_drop_percent = 3;
    for (int k = 0; k < 6; k++)
      slip_at[header_clock + int'($urandom_range(30 * bit_clocks))] = k % 2 ? SLIP_SKIP : SLIP_REPEAT;
    run_header("settle gap, dropped lanes", header_clock - 150, header_clock, 0, 1);

    // Weights from estimates of 16, 64 and 4,096 frames, on a strong and a weak channel
    foreach (FRAME_COUNTS[n]) begin
      setup(31 + int'($urandom_range(96)), 64, 900 + n, 0, 6, FRAME_COUNTS[n]);
      header_clock = clock_of(header_origin);
      run_header($sformatf("%0d frames", FRAME_COUNTS[n]), header_clock - 200, 2, 0, 1);
      setup(31 + int'($urandom_range(96)), 64, 910 + n, 0, 1, FRAME_COUNTS[n], 12);
      header_clock = clock_of(header_origin);
      run_header($sformatf("%0d frames, weak channel", FRAME_COUNTS[n]), header_clock - 200, 2, 0, 1);
    end

    // Every weight cleared, as by a RAKE_SHIFT of 7 or more
    // All soft values are then zero, every bit decides as 0, and the CRC that
    // starts at 0xFFFF rejects the all-zero header.
    setup(127, 64, 950, 0, 6);
    weight = '0;
    weights_cleared = 1;
    weight_log2 = 0;
    header_clock = clock_of(header_origin);
    run_header("weights cleared", header_clock - 200, 2, 0, 0);

    // Weights after the FIFO has filled
    setup(31, 64, 300, 0, 6);
    header_clock = clock_of(header_origin);
    run_header("weights too late", header_clock - 100, header_clock + 6 * bit_clocks, 1, 0);

    // Start after the header frame has begun
    setup(127, 64, 40, 0, 6);
    header_clock = clock_of(header_origin + 1016 + 10);
    run_header("late start", header_clock, 0, 1, 0);

    // Start in the header frame after the first header sample
    setup(127, 64, 41, 0, 6);
    header_clock = clock_of(header_origin + 64 - RAKE_LEAD + 20);
    run_header("start after the first sample", header_clock, 0, 1, 0);

    // Start in the header frame before the first header sample
    setup(127, 64, 42, 0, 6);
    header_clock = clock_of(header_origin + 10);
    run_header("start early in the header frame", header_clock, 0, 0, 1);

    // Abort mid-header, then a clean header
    setup(31, 30, 500, 0, 6);
    header_clock = clock_of(header_origin);
    generating = 1'b1;
    @(posedge clk);
    start <= 1'b1;
    weight_load <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    weight_load <= 1'b0;
    while (clock_index < header_clock + 10 * bit_clocks) @(posedge clk);
    $display("[header] abort after %0d soft values", soft_seen);
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    generating = 1'b0;
    @(posedge clk);
    if (busy) fail("busy after abort");
    setup(31, 30, 600, 0, 6);
    header_clock = clock_of(header_origin);
    run_header("after abort", header_clock - 100, header_clock - 90, 0, 1);

    // Reset mid-header, then a start in the first clock after it
    setup(31, 30, 700, 0, 6);
    header_clock = clock_of(header_origin);
    generating = 1'b1;
    @(posedge clk);
    start <= 1'b1;
    weight_load <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    weight_load <= 1'b0;
    while (clock_index < header_clock + 5 * bit_clocks) @(posedge clk);
    $display("[header] reset after %0d soft values", soft_seen);
    rst_n <= 1'b0;
    @(posedge clk);
    generating = 1'b0;
    if (busy || result.done) fail("busy or done in reset");
    setup(31, 30, 800, 0, 6);
    header_clock = clock_of(header_origin);
    rst_n <= 1'b1;
    start <= 1'b1;
    run_header("first clock after reset", 0, 1, 0, 1, 1);

    repeat (10) @(posedge clk);
    if (errors != 0) begin
      $display("TEST FAILED header_demod: %0d mismatches", errors);
      $fatal(1);
    end
    $display("TEST PASSED header_demod");
    $finish;
  end

endmodule
