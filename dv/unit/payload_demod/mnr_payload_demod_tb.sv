// Payload demodulation testbench

module mnr_payload_demod_tb;
  import mnr_pkg::*;
  import mnr_rx_header_pkg::*;
  import mnr_rx_viterbi_pkg::*;

  localparam string TestName = "payload_demod";
  localparam int MaxClocks = 5_000_000;
  localparam int FrameMarginClocks = 2_000;
  localparam int CodedBitsMax = 2 * (8 * PAYLOAD_BYTES_MAX + PAYLOAD_CRC_BITS + TAIL_BITS);
  localparam int PayloadShiftReset = 9;
  localparam int WeightLead = 6;
  localparam logic [15:0] FrameCheckInit = 16'hFFFF;
  localparam int FrameCounts[3] = '{16, 64, 4096};
  localparam int FaultLength = 12;
  localparam int FaultPairLast = 8 * FaultLength + PAYLOAD_CRC_BITS + TAIL_BITS - 2;
  localparam int PeriodClocksMin = 42;
  localparam int PairClocks = 3;
  localparam int FaultWatchClocks = 256;

  typedef enum int {
    StageNone,
    StageFirstIn,
    StageFirstRounded,
    StageFirstLimited,
    StageFirstHeld,
    StageSecondIn,
    StageSecondRounded,
    StageSecondLimited,
    StagePairAtDecoder,
    StageCount
  } fault_stage_e;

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
  logic abort_request;
  logic abort_armed;
  mnr_lanes_t [NUM_ANTENNAS-1:0] lanes;
  mnr_label_bundle_t label;
  logic weight_load;
  rake_weights_t [NUM_ANTENNAS-1:0] weight;
  mnr_header_result_t header_result;
  logic soft_valid;
  logic signed [SOFT_WIDTH-1:0] soft_value;
  logic [WEIGHT_LOG2_WIDTH-1:0] soft_scale;
  logic header_fault;
  logic header_abort;
  logic payload_fault;
  logic fault_request;
  logic fault_armed;
  int armed_period;
  int armed_delay;
  int fault_periods_in;
  int fault_clocks;
  logic payload_start;
  logic payload_busy;
  logic payload_done;
  logic payload_ok;
  logic byte_valid;
  logic [7:0] byte_value;
  logic [31:0] phase;
  mnr_data_ref_t [NUM_ANTENNAS-1:0] record;
  logic signed [TRACK_PHASE_WIDTH-1:0] record_phase;

  always #1 clk = ~clk;

  mnr_rx_header #(
      .PAYLOAD(1'b1)
  ) u_header (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .ctl_hdr_start     (start),
      .ctl_hdr_last_frame(last_frame),
      .ctl_hdr_offset    ('0),
      .ctl_hdr_abort     (header_abort),
      .front_hdr_lanes_p0(lanes),
      .front_hdr_label_p0(label),
      .front_hdr_phase_p0(phase),
      .fp_hdr_weight_load(weight_load),
      .fp_hdr_weight     (weight),
      .hdr_ctl_busy      (),
      .hdr_ctl_result    (header_result),
      .hdr_ctl_fault     (),
      .hdr_ctl_soft_valid(),
      .hdr_ctl_soft      (),
      .hdr_pay_soft_valid(soft_valid),
      .hdr_pay_soft      (soft_value),
      .hdr_pay_soft_scale(soft_scale),
      .hdr_pay_fault     (header_fault),
      .hdr_trk_ref       (record),
      .hdr_trk_phase     (record_phase)
  );

  // Abort at a request, or on the first decoder pair once armed
  assign abort = abort_request || (abort_armed && u_payload.pair_valid_p3);

  // Raise the payload's header fault from the testbench
  // The header raises it only when its bit FIFO overflows in the payload,
  // which its checker rules out. The header is aborted in the same clock, so
  // it stops as after its own fault, and a period already out of its RAKE
  // still reaches the payload with the fault.
  assign fault_request = fault_armed && ((armed_delay == 0) ?
      (soft_valid && (fault_periods_in == armed_period)) : (fault_clocks == armed_delay));
  assign header_abort = abort || fault_request;
  assign payload_fault = header_fault || fault_request;

  // Count the clocks from the chosen period
  always @(posedge clk) begin
    if (!fault_armed) begin
      fault_periods_in <= 0;
      fault_clocks <= -1;
    end else begin
      if (soft_valid) fault_periods_in <= fault_periods_in + 1;
      if (fault_clocks >= 0) fault_clocks <= fault_clocks + 1;
      else if (soft_valid && (fault_periods_in == armed_period)) fault_clocks <= 1;
    end
  end

  // Start the payload on a good header, as the receive path does
  assign payload_start = header_result.done && header_result.crc_ok &&
      ({1'b0, header_result.fields[PAYLOAD_LENGTH_WIDTH-1:0]} <= cfg.rx_buf_len);

  mnr_rx_payload u_payload (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .ctl_pay_start        (payload_start),
      .ctl_pay_length       (header_result.fields[PAYLOAD_LENGTH_WIDTH-1:0]),
      .ctl_pay_abort        (abort),
      .hdr_pay_soft_valid_p0(soft_valid),
      .hdr_pay_soft_p0      (soft_value),
      .hdr_pay_soft_scale   (soft_scale),
      .hdr_pay_fault        (payload_fault),
      .pay_ctl_busy         (payload_busy),
      .pay_ctl_done         (payload_done),
      .pay_ctl_ok           (payload_ok),
      .pay_dma_byte_valid   (byte_valid),
      .pay_dma_byte         (byte_value)
  );

  // Frame and channel
  int taps;
  longint position;
  int first_frame;
  longint header_origin;
  int clock_index;
  bit generating = 0;
  channel_t channel;
  int noise_amplitude;
  int frame_count;
  int weight_log2;
  bit header_bits[HEADER_BITS];
  bit coded[CodedBitsMax];
  int coded_count;
  byte unsigned sent_bytes[$];
  longint expected_soft[CodedBitsMax];
  longint expected_ref[CodedBitsMax][NUM_ANTENNAS][3][2];
  int period_start_clock[CodedBitsMax+1];
  int records_seen = 0;
  int groups_checked = 0;

  // Observed results
  int errors = 0;
  int cycle = 0;
  int soft_seen = 0;
  int pairs_seen = 0;
  int header_dones = 0;
  int payload_dones = 0;
  int pair_aborts = 0;
  int pair_abort_clock = -1;
  int overruns = 0;
  int faults_raised = 0;
  int fault_cycle = -1;
  fault_stage_e fault_stage;
  int stage_hits[StageCount];
  int late_inputs = 0;
  int late_busy = 0;
  int late_bytes = 0;
  bit last_ok;
  byte unsigned received[$];
  int inputs_zero = 0;
  int inputs_saturated = 0;

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $display("[payload] clock %0d: %s", cycle, message);
  endfunction

  // Reference pieces written from the air format
  function automatic logic [15:0] crc_step(logic [15:0] crc, bit value);
    bit feedback = crc[15] ^ value;
    crc = {crc[14:0], 1'b0};
    if (feedback) crc ^= CRC_POLY;
    return crc;
  endfunction

  function automatic bit parity7(logic [6:0] value);
    return ^value;
  endfunction

  function automatic int spread(int k);
    return SPREAD_NEGATIVE[k] ? -1 : 1;
  endfunction

  function automatic int clip(int value);
    if (value > 127) return 127;
    if (value < -127) return -127;
    return value;
  endfunction

  // Round at PAYLOAD_SHIFT plus the weight scale, with no limit on the shift
  function automatic int quantize(longint value, int shift);
    longint q;
    q = (shift == 0) ? value : ((value + (longint'(1) << (shift - 1))) >>> shift);
    if (q > VIT_SOFT_LIMIT) return VIT_SOFT_LIMIT;
    if (q < -VIT_SOFT_LIMIT) return -VIT_SOFT_LIMIT;
    return int'(q);
  endfunction

  // Build the header and the coded payload of one frame
  function automatic void build_frame(int length, int message, bit corrupt, int flip_spacing);
    logic [15:0] crc;
    logic [HEADER_FIELD_BITS-1:0] fields;
    bit stream[$];
    logic [5:0] state;
    int next_flip;

    fields = HEADER_FIELD_BITS'(length) | (HEADER_FIELD_BITS'(message) << PAYLOAD_LENGTH_WIDTH);
    crc = HEADER_CRC_INIT;
    for (int k = 0; k < HEADER_FIELD_BITS; k++) begin
      header_bits[k] = fields[k];
      crc = crc_step(crc, fields[k]);
    end
    for (int k = 0; k < 16; k++) header_bits[HEADER_FIELD_BITS+k] = crc[15-k];

    sent_bytes.delete();
    crc = FrameCheckInit;
    for (int n = 0; n < length; n++) begin
      byte unsigned value = byte'($urandom);
      sent_bytes.push_back(value);
      for (int k = 0; k < 8; k++) begin
        stream.push_back(value[k]);
        crc = crc_step(crc, value[k]);
      end
    end
    for (int k = 0; k < 16; k++) stream.push_back(crc[15-k]);
    for (int k = 0; k < TAIL_BITS; k++) stream.push_back(1'b0);

    // Corrupt one data bit after the check, or one check bit for an empty payload
    if (corrupt) begin
      int flipped = (length > 0) ? int'($urandom_range(8 * length - 1)) : int'($urandom_range(15));
      stream[flipped] = !stream[flipped];
      if (flipped < 8 * length)
        sent_bytes[flipped/8][flipped%8] = !sent_bytes[flipped/8][flipped%8];
    end

    state = '0;
    coded_count = 0;
    foreach (stream[k]) begin
      logic [6:0] taps_in = {stream[k], state};
      coded[coded_count++] = parity7(taps_in & CONV_G0);
      coded[coded_count++] = parity7(taps_in & CONV_G1);
      state = {stream[k], state[5:1]};
    end

    // Channel errors the code must correct, one coded bit per spacing
    if (flip_spacing > 0) begin
      next_flip = int'($urandom_range(flip_spacing - 1));
      while (next_flip < coded_count) begin
        coded[next_flip] = !coded[next_flip];
        next_flip += 2 * flip_spacing + int'($urandom_range(3));
      end
    end
  endfunction

  // Sample of one antenna at a label position
  function automatic mnr_iq8_t sample_at(longint at, int antenna);
    longint offset = at - header_origin - (longint'(cfg.p_ref) - RAKE_LEAD);
    int value_i = int'($urandom_range(2 * noise_amplitude)) - noise_amplitude;
    int value_q = int'($urandom_range(2 * noise_amplitude)) - noise_amplitude;
    int pulse;
    int index;
    int polarity;
    bit data;
    mnr_iq8_t sample;
    if (offset >= 0 && offset < longint'(HEADER_SAMPLES) + 128 * coded_count) begin
      pulse = int'((offset / SAMPLES_PER_ELEMENT) % DATA_PULSES);
      index = int'(offset % SAMPLES_PER_ELEMENT);
      data = (offset < HEADER_SAMPLES) ? header_bits[offset/1024] :
          coded[(offset-HEADER_SAMPLES)/DATA_PERIOD_SAMPLES];
      polarity = (data ? -1 : 1) * spread(pulse);
      value_i += polarity * channel.channel_i[antenna][index];
      value_q += polarity * channel.channel_q[antenna][index];
    end
    sample.i = SAMPLE_WIDTH'(clip(value_i));
    sample.q = SAMPLE_WIDTH'(clip(value_q));
    return sample;
  endfunction

  // Add one sample to the expected payload soft values
  function automatic void model_sample(longint at, int antenna, mnr_iq8_t sample);
    longint offset = at - header_origin - (longint'(cfg.p_ref) - RAKE_LEAD) - HEADER_SAMPLES;
    int period;
    int pulse;
    int index;
    if (offset < 0 || offset >= 128 * coded_count) return;
    period = int'(offset / DATA_PERIOD_SAMPLES);
    pulse  = int'((offset / SAMPLES_PER_ELEMENT) % DATA_PULSES);
    index  = int'(offset % SAMPLES_PER_ELEMENT);
    expected_soft[period] += longint'(spread(
        pulse
    )) * (longint'(weight[antenna][index].i) * longint'(sample.i) +
          longint'(weight[antenna][index].q) * longint'(sample.q));

    // Sum the reference taps for the tracking records
    if (index >= RAKE_LEAD - 1 && index <= RAKE_LEAD + 1) begin
      expected_ref[period][antenna][index-RAKE_LEAD+1][1] +=
          longint'(spread(pulse)) * longint'(sample.i);
      expected_ref[period][antenna][index-RAKE_LEAD+1][0] +=
          longint'(spread(pulse)) * longint'(sample.q);
    end
  endfunction

  // Tracking record of eight periods, each flipped by its soft value
  function automatic void check_group(int group);
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int d = 0; d < 3; d++) begin
        longint sum_i = 0;
        longint sum_q = 0;
        for (int k = 8 * group; k < 8 * group + 8; k++) begin
          longint sign = (expected_soft[k] < 0) ? -1 : 1;
          sum_i += sign * expected_ref[k][a][d][1];
          sum_q += sign * expected_ref[k][a][d][0];
        end
        if (longint'(record[a].y[d].i) != sum_i || longint'(record[a].y[d].q) != sum_q) begin
          fail($sformatf("group %0d: record at antenna %0d tap %0d is %0d %0d, expected %0d %0d",
                         group, a, d, record[a].y[d].i, record[a].y[d].q, sum_i, sum_q));
        end
      end
    end
    if (record_phase != 16'(period_start_clock[8*group+8])) begin
      fail($sformatf("group %0d: record phase %0d, expected %0d", group, record_phase,
                     16'(period_start_clock[8*group+8])));
    end
    groups_checked++;
  endfunction

  function automatic mnr_label_t label_at(longint at);
    mnr_label_t result_label;
    result_label.valid = 1'b1;
    result_label.repeat_tap = 1'b0;
    result_label.frame = FRAME_WIDTH'(first_frame + int'(at / taps));
    result_label.tap = TAP_WIDTH'(at % taps);
    return result_label;
  endfunction

  // Drive three labelled lanes per clock
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (generating) begin
      mnr_lanes_t [NUM_ANTENNAS-1:0] next_lanes;
      mnr_label_bundle_t next_label;
      next_label = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        longint offset;
        longint period;
        offset = position + l - header_origin - (longint'(cfg.p_ref) - RAKE_LEAD) - HEADER_SAMPLES;
        period = offset / DATA_PERIOD_SAMPLES;
        if (offset >= 0 && period <= CodedBitsMax && period_start_clock[period] < 0) begin
          period_start_clock[period] = clock_index;
        end
        next_label.lane[l] = label_at(position + l);
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          next_lanes[a].valid[l]  = 1'b1;
          next_lanes[a].sample[l] = sample_at(position + l, a);
          model_sample(position + l, a, next_lanes[a].sample[l]);
        end
      end
      position += NUM_LANES;
      clock_index++;
      lanes <= next_lanes;
      label <= next_label;
      phase <= 32'(clock_index - 1) << 16;
    end else begin
      lanes <= '0;
      label <= '0;
      phase <= '0;
    end
  end

  // Place the pair's soft values in the payload stages
  function automatic fault_stage_e payload_stage();
    if (u_payload.pair_valid_p3) return StagePairAtDecoder;
    if (u_payload.valid_p2) return u_payload.second_q ? StageSecondLimited : StageFirstLimited;
    if (u_payload.valid_p1) return u_payload.second_q ? StageSecondRounded : StageFirstRounded;
    if (soft_valid) return u_payload.second_q ? StageSecondIn : StageFirstIn;
    if (u_payload.second_q) return StageFirstHeld;
    return StageNone;
  endfunction

  // Watch the payload from a header fault on
  always @(posedge clk) begin
    if (rst_n && fault_request) begin
      faults_raised++;
      fault_cycle = cycle;
      fault_stage = payload_stage();
    end
    if (rst_n && u_payload.vit_overrun) overruns++;
    if (rst_n && fault_cycle >= 0 && cycle > fault_cycle) begin
      if (soft_valid || u_payload.pair_valid_p3) late_inputs++;
      if (u_payload.vit_busy || payload_busy) late_busy++;
      if (byte_valid && cycle > fault_cycle + 1) late_bytes++;
    end
  end

  // Compare soft values, decoder pairs and bytes as they appear
  always @(posedge clk) begin
    if (rst_n && soft_valid) begin
      if (soft_seen >= coded_count) begin
        fail("payload soft value beyond the frame");
      end else if (longint'(soft_value) != expected_soft[soft_seen]) begin
        fail($sformatf(
             "period %0d: soft %0d, expected %0d", soft_seen, soft_value, expected_soft[soft_seen]
             ));
      end
      soft_seen++;
    end
    if (rst_n && abort && u_payload.pair_valid_p3) begin
      pair_aborts++;
      pair_abort_clock = clock_index;
    end
    if (rst_n && u_payload.pair_valid_p3) begin
      vit_soft_pair_t pair;
      int expected_g0;
      int expected_g1;
      pair = u_payload.pair_p3;
      expected_g0 = quantize(expected_soft[2*pairs_seen], int'(cfg.payload_shift) + weight_log2);
      expected_g1 = quantize(expected_soft[2*pairs_seen+1], int'(cfg.payload_shift) + weight_log2);
      inputs_zero += int'(pair.g0 == 0) + int'(pair.g1 == 0);
      inputs_saturated += int'(pair.g0 == VIT_SOFT_LIMIT || pair.g0 == -VIT_SOFT_LIMIT);
      inputs_saturated += int'(pair.g1 == VIT_SOFT_LIMIT || pair.g1 == -VIT_SOFT_LIMIT);
      if (int'(pair.g0) != expected_g0 || int'(pair.g1) != expected_g1)
        fail($sformatf(
             "pair %0d: %0d %0d, expected %0d %0d",
             pairs_seen,
             pair.g0,
             pair.g1,
             expected_g0,
             expected_g1
             ));
      pairs_seen++;
    end
    if (rst_n && record[0].valid) begin
      if (records_seen >= HEADER_BITS) begin
        if (records_seen - HEADER_BITS >= coded_count / 8) begin
          fail("tracking record beyond the payload");
        end else begin
          check_group(records_seen - HEADER_BITS);
        end
      end
      records_seen++;
    end
    if (rst_n && byte_valid) received.push_back(byte_value);
    if (rst_n && header_result.done) header_dones++;
    if (rst_n && payload_done) begin
      payload_dones++;
      last_ok = payload_ok;
    end
  end

  // Estimate of a tap over a given frame count
  // The estimate of one tap is the frame count times the channel tap times the
  // correlator gain, taken here as the 2L/3 non-zero elements of a random code.
  function automatic longint estimate_of(int tap, int frames, int code_length);
    return longint'(frames) * longint'(2 * code_length / 3) * longint'(tap);
  endfunction

  // Scale the estimates to weights as the first-path unit does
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
    shift = ((lead > WeightLead) ? lead - WeightLead : 0) + int'(cfg.rake_shift);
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
        largest = (int'(weight[a][k].i) > largest) ? int'(weight[a][k].i) : largest;
        largest = (-int'(weight[a][k].i) > largest) ? -int'(weight[a][k].i) : largest;
        largest = (int'(weight[a][k].q) > largest) ? int'(weight[a][k].q) : largest;
        largest = (-int'(weight[a][k].q) > largest) ? -int'(weight[a][k].q) : largest;
      end
    end
    while ((largest >> (result_log2 + 1)) != 0) result_log2++;
    return result_log2;
  endfunction

  task automatic setup(int code_length, int p_ref, int noise, int frames, int gain_percent);
    longint estimate_i[NUM_ANTENNAS][RAKE_TAPS];
    longint estimate_q[NUM_ANTENNAS][RAKE_TAPS];
    cfg = '0;
    cfg.code_len = CODE_LEN_WIDTH'(code_length);
    cfg.p_ref = TAP_WIDTH'(p_ref);
    cfg.rx_buf_len = 11'(PAYLOAD_BYTES_MAX);
    cfg.rake_shift = 5'd0;
    cfg.payload_shift = 5'(PayloadShiftReset);
    taps = 8 * code_length;
    first_frame = int'($urandom_range(65535));
    position = longint'($urandom_range(taps - 1));
    header_origin = longint'(3 * taps);
    last_frame = FRAME_WIDTH'(first_frame + 3 - 1 - GUARD_SYMBOLS);
    clock_index = 0;
    noise_amplitude = noise;
    frame_count = frames;
    soft_seen = 0;
    pairs_seen = 0;
    inputs_zero = 0;
    inputs_saturated = 0;
    header_dones = 0;
    payload_dones = 0;
    last_ok = 1'b0;
    received.delete();
    for (int k = 0; k < CodedBitsMax; k++) expected_soft[k] = 0;
    foreach (expected_ref[k, a, d, part]) expected_ref[k][a][d][part] = 0;
    foreach (period_start_clock[k]) period_start_clock[k] = -1;
    records_seen = 0;

    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int k = 0; k < RAKE_TAPS; k++) begin
        int scale = (k == RAKE_LEAD) ? 48 : (k == RAKE_LEAD + 1 || k == RAKE_LEAD + 3) ? 20 : 6;
        scale = (scale * gain_percent + 50) / 100;
        channel.channel_i[a][k] = int'($urandom_range(2 * scale)) - scale;
        channel.channel_q[a][k] = int'($urandom_range(2 * scale)) - scale;
        estimate_i[a][k] = estimate_of(channel.channel_i[a][k], frames, code_length);
        estimate_q[a][k] = estimate_of(channel.channel_q[a][k], frames, code_length);
      end
    end
    scale_weights(estimate_i, estimate_q);
    weight_log2 = largest_weight_log2();
  endtask

  // Run one frame until the payload result, or the header result when no payload follows
  // A frame count of 64 stands for a usual preamble, and a PAYLOAD_SHIFT of 31
  // clears every decoder input.
  task automatic run_frame(string name, int length, bit corrupt, int flip_spacing, int noise,
                           int buffer_length = PAYLOAD_BYTES_MAX, int abort_clock = -1,
                           int frames = 64, int payload_shift = PayloadShiftReset,
                           bit check_scale = 0, int gain_percent = 100, bit abort_on_pair = 0,
                           int fault_period = -1, int fault_delay = 0);
    int limit;
    int begin_cycle;
    bit expect_payload;
    bit inputs_cleared;
    int code_length = 31 + int'($urandom_range(96));

    setup(code_length, int'($urandom_range(8 * code_length - 1)), noise, frames, gain_percent);
    cfg.rx_buf_len = 11'(buffer_length);
    cfg.payload_shift = 5'(payload_shift);
    inputs_cleared = (payload_shift == 31);
    build_frame(length, int'($urandom_range(15)), corrupt, flip_spacing);
    expect_payload = (length <= buffer_length);
    limit = (HEADER_SAMPLES + 128 * coded_count + 6 * taps) / NUM_LANES + FrameMarginClocks;

    pair_aborts = 0;
    pair_abort_clock = -1;
    overruns = 0;
    faults_raised = 0;
    fault_cycle = -1;
    fault_stage = StageNone;
    late_inputs = 0;
    late_busy = 0;
    late_bytes = 0;
    armed_period = fault_period;
    armed_delay = fault_delay;
    fault_armed = (fault_period >= 0);
    generating = 1'b1;
    begin_cycle = cycle;
    while (cycle - begin_cycle < limit) begin
      @(posedge clk);
      start <= (clock_index == 2);
      weight_load <= (clock_index == 5);
      abort_request <= (clock_index == abort_clock) && !abort_on_pair;
      abort_armed <= abort_on_pair && (clock_index >= abort_clock) && (pair_aborts == 0);
      if (abort_clock >= 0 && !abort_on_pair && clock_index > abort_clock + 4) break;
      if (pair_abort_clock >= 0 && clock_index > pair_abort_clock + 4) break;
      if (fault_cycle >= 0 && cycle > fault_cycle + FaultWatchClocks) break;
      if (expect_payload && fault_period < 0 && payload_dones > 0 && !payload_busy) break;
      if (!expect_payload && header_dones > 0 && cycle - begin_cycle > 64 && !u_header.hdr_ctl_busy)
        break;
    end
    @(posedge clk);
    start <= 1'b0;
    weight_load <= 1'b0;
    abort_request <= 1'b0;
    abort_armed <= 1'b0;
    fault_armed = 1'b0;
    generating = 1'b0;
    repeat (8) @(posedge clk);

    $display(
        "[payload] %s: L %0d, %0d frames, LENGTH %0d, PAYLOAD_SHIFT %0d, weight scale %0d, %0d periods, %0d zero and %0d limited inputs, %0d bytes out, ok %0d, %0d clocks",
        name, code_length, frame_count, length, cfg.payload_shift, weight_log2, soft_seen,
        inputs_zero, inputs_saturated, received.size(), last_ok, cycle - begin_cycle);

    if (overruns != 0) fail($sformatf("%s: %0d pairs reported lost", name, overruns));

    // Header fault: one bad result, then nothing from either unit
    if (fault_period >= 0) begin
      $display("[payload] %s: fault with %s", name, fault_stage.name());
      stage_hits[fault_stage]++;
      if (faults_raised != 1)
        fail($sformatf("%s: %0d faults raised, expected 1", name, faults_raised));
      if (header_dones != 1) fail($sformatf("%s: %0d header results", name, header_dones));
      if (payload_dones != 1 || last_ok)
        fail($sformatf("%s: %0d payload results with ok %0d, expected one with ok 0", name,
                       payload_dones, last_ok));
      if (late_inputs != 0)
        fail($sformatf("%s: %0d soft values or pairs after the fault", name, late_inputs));
      if (late_busy != 0)
        fail($sformatf("%s: payload or decoder busy in %0d clocks after the fault", name,
                       late_busy));
      if (late_bytes != 0) fail($sformatf("%s: %0d bytes after the fault", name, late_bytes));
      return;
    end

    if (abort_clock >= 0) begin
      if (payload_busy || u_header.hdr_ctl_busy) fail($sformatf("%s: busy after the abort", name));
      if (payload_dones != 0) fail($sformatf("%s: result after the abort", name));
      if (abort_on_pair && pair_aborts != 1)
        fail($sformatf("%s: %0d aborts met a decoder pair, expected 1", name, pair_aborts));
      return;
    end
    if (header_dones != 1) fail($sformatf("%s: %0d header results", name, header_dones));
    if (!expect_payload) begin
      if (soft_seen != 0 || received.size() != 0 || payload_dones != 0)
        fail($sformatf("%s: payload demodulated past RX_BUF_LEN", name));
      return;
    end
    if (payload_dones != 1) fail($sformatf("%s: %0d payload results", name, payload_dones));
    if (soft_seen != coded_count)
      fail($sformatf("%s: %0d periods, expected %0d", name, soft_seen, coded_count));
    if (pairs_seen != coded_count / 2) fail($sformatf("%s: %0d pairs", name, pairs_seen));
    if (records_seen != HEADER_BITS + coded_count / 8)
      fail($sformatf("%s: %0d tracking records, expected %0d", name, records_seen,
                     HEADER_BITS + coded_count / 8));
    if (soft_scale != WEIGHT_LOG2_WIDTH'(weight_log2))
      fail($sformatf("%s: weight scale %0d, expected %0d", name, soft_scale, weight_log2));
    if (last_ok != (!corrupt && !inputs_cleared))
      fail($sformatf("%s: PAYLOAD_OK %0d, expected %0d", name, last_ok, !corrupt && !inputs_cleared
           ));

    // Clean frames at the reset PAYLOAD_SHIFT keep most inputs off zero and off the limit
    if (check_scale && (4 * inputs_zero > soft_seen || 2 * inputs_saturated > soft_seen))
      fail($sformatf(
           "%s: %0d zero and %0d limited inputs of %0d",
           name,
           inputs_zero,
           inputs_saturated,
           soft_seen
           ));
    if (inputs_cleared) begin
      if (inputs_zero != soft_seen)
        fail($sformatf("%s: %0d of %0d inputs not zero", name, soft_seen - inputs_zero, soft_seen));
      if (received.size() != length)
        fail($sformatf("%s: %0d bytes, expected %0d", name, received.size(), length));
      return;
    end
    if (received.size() != length) begin
      fail($sformatf("%s: %0d bytes, expected %0d", name, received.size(), length));
    end else begin
      foreach (received[n]) begin
        if (received[n] != sent_bytes[n]) begin
          fail($sformatf("%s: byte %0d is %02h, expected %02h", name, n, received[n], sent_bytes[n]
               ));
          break;
        end
      end
    end
  endtask

  // Raise a header fault after one period of a random pair, then run a clean frame
  task automatic run_fault(bit second, int delay);
    int period = 2 * int'($urandom_range(1, FaultPairLast)) + int'(second);
    run_frame($sformatf("header fault %0d clocks after period %0d", delay, period), FaultLength, 0,
              0, 8, .fault_period(period), .fault_delay(delay));
    run_frame($sformatf("after header fault %0d clocks after period %0d", delay, period),
              int'($urandom_range(1, 8)), 0, 0, 8);
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > MaxClocks) begin
      $display("TEST FAILED %s: watchdog after %0d clocks", TestName, cycle);
      $fatal(1);
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("[payload] seed %0d", seed);

    // Check the testbench frame check on "123456789", sent bit 0 first
    // The value 0x89F6 comes from Python's binascii.crc_hqx from 0xFFFF over the
    // bit-reversed bytes.
    begin
      logic [15:0] check;
      logic [ 7:0] character;
      check = FrameCheckInit;
      for (int c = 0; c < 9; c++) begin
        character = 8'h31 + 8'(c);
        for (int k = 0; k < 8; k++) check = crc_step(check, character[k]);
      end
      if (check != 16'h89F6) fail($sformatf("testbench frame check %h, expected 89F6", check));
    end
    start = 1'b0;
    abort_request = 1'b0;
    abort_armed = 1'b0;
    fault_armed = 1'b0;
    weight_load = 1'b0;
    cfg = '0;
    last_frame = '0;
    weight = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // Clean frames of 0 and 1 bytes, then random lengths with light noise
    run_frame("empty", 0, 0, 0, 4);
    run_frame("one byte", 1, 0, 0, 4);
    for (int n = 0; n < 8; n++) begin
      run_frame($sformatf("random %0d", n), int'($urandom_range(40)), 0, 0, 16);
    end

    // Channel errors the code corrects, and a bad frame check
    run_frame("coded errors", 37, 0, 14, 24);
    run_frame("coded errors, empty", 0, 0, 12, 24);
    run_frame("bad frame check", int'($urandom_range(1, 40)), 1, 0, 8);
    run_frame("bad check bits, empty", 0, 1, 0, 8);

    // Preambles of 16, 64 and 4,096 accumulated frames at the reset PAYLOAD_SHIFT
    foreach (FrameCounts[n]) begin
      run_frame($sformatf("%0d frames", FrameCounts[n]), 24, 0, 0, 4, PAYLOAD_BYTES_MAX, -1,
                FrameCounts[n], PayloadShiftReset, 1);
      run_frame($sformatf("%0d frames, coded errors", FrameCounts[n]), 24, 0, 16, 16,
                PAYLOAD_BYTES_MAX, -1, FrameCounts[n]);
      run_frame($sformatf("%0d frames, weak channel", FrameCounts[n]), 24, 0, 0, 1,
                PAYLOAD_BYTES_MAX, -1, FrameCounts[n], PayloadShiftReset, 0, 50);
    end

    // Every decoder input rounded to zero, for a payload and an empty one
    run_frame("inputs cleared", 12, 0, 0, 4, PAYLOAD_BYTES_MAX, -1, 64, 31);
    run_frame("inputs cleared, empty", 0, 0, 0, 4, PAYLOAD_BYTES_MAX, -1, 11, 31);

    // LENGTH over RX_BUF_LEN, aborts in the payload, and the longest payload
    run_frame("over buffer", 30, 0, 0, 8, 20);
    run_frame("abort", 20, 0, 0, 8, PAYLOAD_BYTES_MAX, 20_000);
    run_frame("after abort", 5, 0, 0, 8);
    run_frame("abort with a decoder pair", 30, 0, 0, 8, PAYLOAD_BYTES_MAX, 20_000, 64,
              PayloadShiftReset, 0, 100, 1);
    run_frame("after abort with a pair", 5, 0, 0, 8);
    run_frame("longest", PAYLOAD_BYTES_MAX, 0, 20, 16);

    // Sweep a header fault over one pair in the payload stages
    // The periods of a pair come at least 42 clocks apart, so the first sweep
    // ends before the second period arrives, and the second ends in the clock
    // after the pair reaches the decoder.
    foreach (stage_hits[n]) stage_hits[n] = 0;
    for (int delay = 0; delay < PeriodClocksMin; delay++) run_fault(0, delay);
    for (int delay = 0; delay <= PairClocks + 1; delay++) run_fault(1, delay);
    for (int n = StageFirstIn; n < StageCount; n++) begin
      fault_stage_e stage;
      stage = fault_stage_e'(n);
      if (stage_hits[n] == 0) fail($sformatf("no header fault met %s", stage.name()));
    end

    $display("[payload] %0d tracking records of eight periods checked", groups_checked);
    if (errors == 0) begin
      $display("TEST PASSED %s", TestName);
    end else begin
      $display("TEST FAILED %s: %0d mismatches", TestName, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
