// Carrier and clock tracking loops

module mnr_rx_track
  import mnr_pkg::*;
#(
    localparam int RATE_WIDTH = 32,
    localparam int REF_TAPS = 3,
    localparam int CORRECTION_WIDTH = 16
) (
    input logic clk,
    input logic rst_n,

    // Each unit reads only its own fields of the configuration.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    input logic ctl_trk_enable,
    input logic ctl_trk_timeout,

    input logic                  acq_trk_rate_load,
    input logic [RATE_WIDTH-1:0] acq_trk_carrier_rate,
    input logic [RATE_WIDTH-1:0] acq_trk_clock_rate,

    input mnr_label_bundle_t        front_trk_label_p0,
    input logic              [31:0] front_trk_phase_p0,

    input logic                               eng_trk_frame_start,
    input logic             [FRAME_WIDTH-1:0] eng_trk_frame,
    input mnr_engine_mode_t                   ctl_trk_eng_mode,
    input logic                               ctl_trk_eng_write,

    // The frame and valid bits of antenna 1 repeat those of antenna 0.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_ref_taps_t [NUM_ANTENNAS-1:0] eng_trk_ref_taps,
    input mnr_sts_ref_t  [NUM_ANTENNAS-1:0] sts_trk_ref,
    input mnr_data_ref_t [NUM_ANTENNAS-1:0] hdr_trk_ref,
    // verilator lint_on UNUSEDSIGNAL
    input logic signed   [            15:0] hdr_trk_phase,

    // RMARKER is not needed here.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_delim_event_t delim_trk_event,
    // verilator lint_on UNUSEDSIGNAL

    output logic                  trk_front_carrier_load,
    output logic [RATE_WIDTH-1:0] trk_front_carrier_rate,
    output logic                  trk_front_clock_load,
    output logic [RATE_WIDTH-1:0] trk_front_clock_rate,

    output logic signed [CORRECTION_WIDTH-1:0] track_fp_correction,
    output logic        [      RATE_WIDTH-1:0] trk_result_clock_rate,
    output logic                               trk_ctl_lock_lost
);

  localparam int PHASE_WIDTH = 16;
  localparam int SUM_WIDTH = 30;
  localparam int ANGLE_WIDTH = 16;
  localparam int RECIP_WIDTH = 17;
  localparam int WIDE_WIDTH = 32;
  localparam int COUNT_WIDTH = 6;

  // Clock after the record in which the update commits
  localparam logic [COUNT_WIDTH-1:0] COMMIT_COUNT = COUNT_WIDTH'(63);

  // Data records span 1,024 samples, and their phase is taken after the span
  localparam int DATA_SPAN = DATA_PERIOD_SAMPLES * HEADER_PERIODS_PER_BIT;
  localparam int DATA_HALF_SHIFT = RATE_WIDTH - PHASE_WIDTH - $clog2(DATA_SPAN / 2);

  // Sequence records follow the front output of their last sample by five
  // clocks, and their middle lies 8,128 samples before it
  localparam int SEQUENCE_DELAY = 5;
  localparam int MIDDLE_FACTOR_BITS = 7;
  localparam int MIDDLE_SHIFT = 10;
  localparam int MIDDLE_WIDTH = PHASE_WIDTH + MIDDLE_SHIFT;
  localparam int BLOCK_COUNT_WIDTH = $clog2(STS_BLOCKS_PER_MESSAGE + 1);
  localparam int BLOCK_BITS = $clog2(STS_PULSES_PER_BLOCK);

  // Loss of lock, six flags among the last eight preamble updates, three
  // among the last eight sequence updates, or two net wraps of data records
  localparam int LOCK_WINDOW = 8;
  localparam int LOCK_LIMIT = 6;
  localparam int LOCK_LIMIT_CONFIRMED = 3;
  localparam int LOCK_COUNT_WIDTH = $clog2(LOCK_WINDOW + 1);

  // Correction in time units (2^-6 sample) from a phase in 2^-16 sample
  localparam int CORRECTION_SHIFT = 10;
  localparam int CORRECTION_HALF = 2 ** (CORRECTION_SHIFT - 1);

  typedef enum logic [2:0] {
    TRACK_OFF = 3'd0,
    TRACK_RUN = 3'd1,
    TRACK_HOLD = 3'd2,
    TRACK_SEQUENCE = 3'd3,
    TRACK_DATA = 3'd4
  } track_state_t;

  typedef logic signed [PHASE_WIDTH-1:0] phase_t;
  typedef logic signed [WIDE_WIDTH-1:0] wide_t;
  typedef logic signed [EST_WIDTH-1:0] raw_t;
  typedef raw_t [NUM_ANTENNAS-1:0][REF_TAPS-1:0][1:0] taps_t;

  // Reciprocal of the symbol length
  logic [CODE_LEN_WIDTH-1:0] length;
  logic [RECIP_WIDTH-1:0] recip;

  assign length = (cfg.code_len < CODE_LEN_WIDTH'(CODE_LEN_MIN)) ?
      CODE_LEN_WIDTH'(CODE_LEN_MIN) : cfg.code_len;

  mnr_rx_acq_recip u_recip (
      .cfg_recip_code_len(length),
      .recip_acq_value   (recip)
  );

  // Phase history and sums
  logic phase_estimate;
  phase_t phase_reference;
  logic signed [SUM_WIDTH-1:0] phase_sum;
  logic [SYMBOL_COUNT_WIDTH-1:0] phase_count;
  logic signed [SUM_WIDTH-1:0] phase_weighted_sum;
  logic signed [SYMBOL_COUNT_WIDTH+1:0] phase_weighted_count;
  phase_t phase_boundary;

  mnr_rx_track_phase u_phase (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg_phase_p_ref           (cfg.p_ref),
      .front_trk_label_p0        (front_trk_label_p0),
      .front_trk_phase_p0        (front_trk_phase_p0),
      .eng_trk_frame_start       (eng_trk_frame_start),
      .eng_trk_frame             (eng_trk_frame),
      .ctl_trk_eng_mode          (ctl_trk_eng_mode),
      .ctl_trk_eng_write         (ctl_trk_eng_write),
      .eng_trk_record_valid      (eng_trk_ref_taps[0].valid),
      .eng_trk_record_frame      (eng_trk_ref_taps[0].frame),
      .trk_phase_boundary_frame  (delim_trk_event.last_frame + 1'b1),
      .trk_phase_last_frame      (delim_trk_event.last_frame),
      .phase_trk_estimate        (phase_estimate),
      .phase_trk_reference       (phase_reference),
      .phase_trk_sum_q           (phase_sum),
      .phase_trk_count_q         (phase_count),
      .phase_trk_weighted_sum_q  (phase_weighted_sum),
      .phase_trk_weighted_count_q(phase_weighted_count),
      .phase_trk_boundary        (phase_boundary)
  );

  // Loop state
  track_state_t state_q;
  logic restart;
  logic hold_load;
  logic lock_lost;

  assign restart = !ctl_trk_enable || acq_trk_rate_load || ctl_trk_timeout ||
      delim_trk_event.candidate || delim_trk_event.reject || delim_trk_event.confirm;
  assign hold_load = ctl_trk_enable && !acq_trk_rate_load && !ctl_trk_timeout &&
      delim_trk_event.candidate && (state_q == TRACK_RUN || state_q == TRACK_HOLD) &&
      cfg.track_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TRACK_OFF;
    end else if (!ctl_trk_enable) begin
      state_q <= TRACK_OFF;
    end else if (acq_trk_rate_load) begin
      state_q <= TRACK_RUN;
    end else if (ctl_trk_timeout) begin
      state_q <= TRACK_OFF;
    end else if (delim_trk_event.candidate) begin
      if (state_q == TRACK_RUN || state_q == TRACK_HOLD) begin
        state_q <= TRACK_HOLD;
      end
    end else if (delim_trk_event.reject) begin
      if (state_q == TRACK_HOLD) begin
        state_q <= TRACK_RUN;
      end
    end else if (delim_trk_event.confirm) begin
      state_q <= cfg.sts_pulses != '0 ? TRACK_SEQUENCE : TRACK_DATA;
    end else if (lock_lost) begin
      state_q <= TRACK_OFF;
    end else if (hdr_trk_ref[0].valid && state_q == TRACK_SEQUENCE) begin
      state_q <= TRACK_DATA;
    end
  end

  // Count the sequence blocks since the confirmation
  logic [BLOCK_COUNT_WIDTH-1:0] block_q;
  logic [BLOCK_COUNT_WIDTH-1:0] block_last;
  logic last_block;

  assign block_last = BLOCK_COUNT_WIDTH'(cfg.sts_pulses[SYMBOL_COUNT_WIDTH-1:BLOCK_BITS]) - 1'b1;
  assign last_block = block_q == block_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q <= '0;
    end else if (!ctl_trk_enable || delim_trk_event.confirm) begin
      block_q <= '0;
    end else if (sts_trk_ref[0].valid) begin
      block_q <= block_q + 1'b1;
    end
  end

  // Accept a record
  logic final_pending_q;
  logic divide_busy;
  logic [COUNT_WIDTH-1:0] count_q;
  logic accept_preamble, accept_sequence, accept_data, accept;

  assign accept_preamble = phase_estimate && state_q == TRACK_RUN;
  assign accept_sequence = sts_trk_ref[0].valid && state_q == TRACK_SEQUENCE;
  assign accept_data = hdr_trk_ref[0].valid && (state_q == TRACK_SEQUENCE || state_q == TRACK_DATA);
  assign accept = (accept_preamble || accept_sequence || accept_data) && cfg.track_enable &&
      !restart && count_q == '0 && !divide_busy && !final_pending_q;

  // Select the detector inputs
  localparam int Y_WIDTH = STS_EST_WIDTH;

  typedef logic signed [Y_WIDTH-1:0] y_t;
  typedef y_t [NUM_ANTENNAS-1:0][REF_TAPS-1:0][1:0] y_taps_t;

  taps_t estimate_now, estimate_q;
  y_taps_t detect_y;

  always_comb begin
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      for (int tap = 0; tap < REF_TAPS; tap++) begin
        estimate_now[antenna][tap][1] = eng_trk_ref_taps[antenna].h[tap].i;
        estimate_now[antenna][tap][0] = eng_trk_ref_taps[antenna].h[tap].q;
        if (accept_data) begin
          detect_y[antenna][tap][1] = hdr_trk_ref[antenna].y[tap].i;
          detect_y[antenna][tap][0] = hdr_trk_ref[antenna].y[tap].q;
        end else if (accept_sequence) begin
          detect_y[antenna][tap][1] = sts_trk_ref[antenna].y[tap].i;
          detect_y[antenna][tap][0] = sts_trk_ref[antenna].y[tap].q;
        end else begin
          detect_y[antenna][tap][1] = Y_WIDTH'(eng_trk_ref_taps[antenna].y[tap].i);
          detect_y[antenna][tap][0] = Y_WIDTH'(eng_trk_ref_taps[antenna].y[tap].q);
        end
      end
    end
  end

  // Keep the estimate of the last estimator record for the detectors
  always_ff @(posedge clk) begin
    if (phase_estimate) begin
      estimate_q <= estimate_now;
    end
  end

  // Detectors and the shared multipliers
  localparam int OPERAND_A_WIDTH = 17;
  localparam int OPERAND_B_WIDTH = 18;
  localparam int PRODUCT_WIDTH = OPERAND_A_WIDTH + OPERAND_B_WIDTH;

  logic [ANGLE_WIDTH-1:0] detect_angle;
  logic detect_negative;
  logic detect_wide;
  logic signed [ANGLE_WIDTH-1:0] detect_carrier_angle;
  logic signed [OPERAND_A_WIDTH-1:0] multiply_a0, multiply_a1;
  logic signed [OPERAND_B_WIDTH-1:0] multiply_b0, multiply_b1;
  logic signed [PRODUCT_WIDTH-1:0] product0, product1;

  mnr_rx_track_detect u_detect (
      .clk                   (clk),
      .trk_detect_start      (accept),
      .trk_detect_step       (count_q),
      .trk_detect_y          (detect_y),
      .trk_detect_h          (estimate_q),
      .trk_detect_multiply_a0(multiply_a0),
      .trk_detect_multiply_b0(multiply_b0),
      .trk_detect_multiply_a1(multiply_a1),
      .trk_detect_multiply_b1(multiply_b1),
      .detect_trk_product0   (product0),
      .detect_trk_product1   (product1),
      .detect_trk_angle      (detect_angle),
      .detect_trk_negative   (detect_negative),
      .detect_trk_wide       (detect_wide),
      .detect_trk_carrier_angle(detect_carrier_angle)
  );

  // Step count of the update in flight
  // The detectors and the loop filters run every step at a fixed count, so
  // clearing the count drops the whole update.
  logic sequence_q;
  logic data_q;
  logic last_q;
  logic commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      sequence_q <= 1'b0;
      data_q <= 1'b0;
      last_q <= 1'b0;
    end else if (restart) begin
      count_q <= '0;
      sequence_q <= 1'b0;
      data_q <= 1'b0;
      last_q <= 1'b0;
    end else if (accept) begin
      count_q <= COUNT_WIDTH'(1);
      sequence_q <= accept_sequence && !accept_data;
      data_q <= accept_data;
      last_q <= accept_sequence && !accept_data && last_block;
    end else if (count_q == COMMIT_COUNT) begin
      count_q <= '0;
    end else if (count_q != '0) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign commit = count_q == COMMIT_COUNT && !restart;

  // Watch the updates for a loss of lock
  // Preamble records carry no data polarity, so a decision below zero means a
  // phase error beyond a quarter turn. The delimiter alone gives at most four
  // of them, so two wrong decisions are needed on top. After the confirmation
  // a sequence record is flagged by a carrier error beyond 3/16 turn, and the
  // confirmation starts a new history.
  logic [LOCK_WINDOW-2:0] lock_history_q;
  logic [LOCK_WINDOW-1:0] lock_history_next;
  logic [LOCK_COUNT_WIDTH-1:0] lock_count;
  logic [LOCK_COUNT_WIDTH-1:0] lock_limit;
  logic lock_flag;
  logic window_lost;
  logic wrap_lost;
  logic lock_clear;

  assign lock_flag = sequence_q ? detect_negative || detect_wide : detect_negative;
  assign lock_limit = LOCK_COUNT_WIDTH'(sequence_q ? LOCK_LIMIT_CONFIRMED : LOCK_LIMIT);
  assign lock_history_next = {lock_history_q, lock_flag};

  always_comb begin
    lock_count = '0;
    for (int k = 0; k < LOCK_WINDOW; k++) begin
      lock_count += LOCK_COUNT_WIDTH'(lock_history_next[k]);
    end
  end

  assign window_lost = lock_count >= lock_limit;
  assign lock_lost = commit && (data_q ? wrap_lost : window_lost);
  assign lock_clear = !ctl_trk_enable || acq_trk_rate_load || delim_trk_event.confirm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_history_q <= '0;
      trk_ctl_lock_lost <= 1'b0;
    end else begin
      trk_ctl_lock_lost <= lock_lost;
      if (lock_clear) begin
        lock_history_q <= '0;
      end else if (commit && !data_q) begin
        lock_history_q <= lock_history_next[LOCK_WINDOW-2:0];
      end
    end
  end

  // Count the wraps of the data records
  // Data records are flipped by their own decisions, so their error is read
  // modulo half a turn and a loop that pulls in slowly can pass 3/16 turn. A
  // slipping loop instead makes the error jump by more than a quarter turn
  // between records, again and again in one direction. A jump back cancels a
  // jump, so a single noise excursion past a quarter turn is not counted.
  localparam int CHANGE_WIDTH = ANGLE_WIDTH + 1;
  localparam int WRAP_WIDTH = 3;
  localparam logic signed [CHANGE_WIDTH-1:0] QUARTER_TURN = CHANGE_WIDTH'(2 ** (ANGLE_WIDTH - 2));
  localparam logic signed [WRAP_WIDTH-1:0] WRAP_LIMIT = WRAP_WIDTH'(2);

  phase_t data_angle_q;
  logic data_angle_valid_q;
  logic signed [CHANGE_WIDTH-1:0] angle_change;
  logic wrap_up, wrap_down;
  logic signed [WRAP_WIDTH-1:0] wrap_count_q, wrap_count_next;

  assign angle_change = CHANGE_WIDTH'(detect_carrier_angle) - CHANGE_WIDTH'(data_angle_q);
  assign wrap_up = data_angle_valid_q && angle_change < -QUARTER_TURN;
  assign wrap_down = data_angle_valid_q && angle_change > QUARTER_TURN;
  assign wrap_count_next = wrap_count_q + WRAP_WIDTH'(wrap_up) - WRAP_WIDTH'(wrap_down);
  assign wrap_lost = wrap_count_next == WRAP_LIMIT || wrap_count_next == -WRAP_LIMIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_angle_valid_q <= 1'b0;
      data_angle_q <= '0;
      wrap_count_q <= '0;
    end else if (lock_clear) begin
      data_angle_valid_q <= 1'b0;
      wrap_count_q <= '0;
    end else if (commit && data_q) begin
      data_angle_valid_q <= 1'b1;
      data_angle_q <= detect_carrier_angle;
      wrap_count_q <= wrap_count_next;
    end
  end

  // Divider for the template phase and the correction
  logic divide_start;
  logic signed [SUM_WIDTH-1:0] divide_dividend;
  logic [SYMBOL_COUNT_WIDTH-1:0] divide_divisor;
  logic divide_done;
  logic signed [SUM_WIDTH-1:0] divide_quotient;
  logic final_start;
  logic final_ready;
  logic final_weight;
  logic mean_valid_q;
  wide_t mean_q;

  // The weighted sums follow the confirmed last frame three clocks later
  localparam int FINAL_DELAY = 3;

  logic [FINAL_DELAY-1:0] final_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_delay_q <= '0;
    end else begin
      final_delay_q <= {final_delay_q[FINAL_DELAY-2:0], delim_trk_event.confirm && ctl_trk_enable};
    end
  end

  assign final_ready = final_pending_q && final_delay_q[FINAL_DELAY-1] && !divide_busy;
  assign final_weight = phase_weighted_count > 0;
  assign final_start = final_ready && final_weight;
  assign divide_start = final_start ||
      (count_q == COUNT_WIDTH'(1) && !((sequence_q || data_q) && mean_valid_q) && !restart);
  assign divide_dividend = final_start ? phase_weighted_sum : phase_sum;
  assign divide_divisor = final_start ? SYMBOL_COUNT_WIDTH'(phase_weighted_count) : phase_count;

  mnr_rx_track_divide #(
      .DIVIDEND_WIDTH(SUM_WIDTH),
      .DIVISOR_WIDTH (SYMBOL_COUNT_WIDTH)
  ) u_divide (
      .clk                (clk),
      .rst_n              (rst_n),
      .trk_divide_abort   (!ctl_trk_enable),
      .trk_divide_start   (divide_start),
      .trk_divide_dividend(divide_dividend),
      .trk_divide_divisor (divide_divisor),
      .divide_trk_busy    (divide_busy),
      .divide_trk_done    (divide_done),
      .divide_trk_quotient(divide_quotient)
  );

  // Refer a data record to the middle of its span
  // The record carries the phase after its last sample, so half a span at the
  // rate in force is taken off, wrapping within one sample.
  logic [RATE_WIDTH-1:0] clock_applied_q;
  phase_t half_span_advance;
  phase_t data_reference;

  assign half_span_advance = PHASE_WIDTH'($signed(clock_applied_q) >>> DATA_HALF_SHIFT);
  assign data_reference = hdr_trk_phase - half_span_advance;

  // Refer a sequence record to the middle of its block
  // The advance is 127 rho >>> 10, formed as 128 rho - rho. Only its low 16
  // bits are kept, so the product needs only the low bits of the rate.
  phase_t sequence_phase_q[SEQUENCE_DELAY];
  logic [MIDDLE_WIDTH-1:0] middle_rate;
  // The bits below the shift are the fraction dropped by it.
  // verilator lint_off UNUSEDSIGNAL
  logic [MIDDLE_WIDTH-1:0] middle_product;
  // verilator lint_on UNUSEDSIGNAL
  phase_t middle_advance;
  phase_t sequence_reference;

  always_ff @(posedge clk) begin
    sequence_phase_q[0] <= phase_t'(front_trk_phase_p0[RATE_WIDTH-1:RATE_WIDTH-PHASE_WIDTH]);
    for (int stage = 1; stage < SEQUENCE_DELAY; stage++) begin
      sequence_phase_q[stage] <= sequence_phase_q[stage-1];
    end
  end

  assign middle_rate = clock_applied_q[MIDDLE_WIDTH-1:0];
  assign middle_product = (middle_rate << MIDDLE_FACTOR_BITS) - middle_rate;
  assign middle_advance = middle_product[MIDDLE_WIDTH-1:MIDDLE_SHIFT];
  assign sequence_reference = sequence_phase_q[SEQUENCE_DELAY-1] - middle_advance;

  // Collect the reference and the template phase
  phase_t reference_q;
  wide_t  template_q;
  logic   final_running_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      if (accept_data) begin
        reference_q <= data_reference;
      end else if (accept_sequence) begin
        reference_q <= sequence_reference;
      end else begin
        reference_q <= phase_reference;
      end
    end
    if (divide_done && !final_running_q) begin
      template_q <= WIDE_WIDTH'(divide_quotient);
    end
  end

  // Keep the weighted mean phase of the correction for the data records
  // H holds the delimiter frames with their pattern weights, so its pulse sits
  // at this mean rather than at the plain mean of the phase sums.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_valid_q <= 1'b0;
      mean_q <= '0;
    end else if (!ctl_trk_enable || acq_trk_rate_load || delim_trk_event.confirm) begin
      mean_valid_q <= 1'b0;
    end else if (final_running_q && divide_done) begin
      mean_valid_q <= 1'b1;
      mean_q <= WIDE_WIDTH'(divide_quotient);
    end
  end

  // Loop filters
  logic [RATE_WIDTH-1:0] carrier_integral_q, clock_integral_q;
  logic [RATE_WIDTH-1:0] carrier_integral_next, clock_integral_next, aid_next;
  logic [RATE_WIDTH-1:0] carrier_rate_next, clock_rate_next;

  mnr_rx_track_filter u_filter (
      .clk(clk),
      .trk_filter_step(count_q),
      .trk_filter_sequence(sequence_q),
      .trk_filter_data(data_q),
      .trk_filter_last(last_q),
      .trk_filter_recip(recip),
      .cfg_filter_clock_ratio(cfg.clock_ratio),
      .cfg_filter_carrier_kp_shift(cfg.carrier_kp_shift),
      .cfg_filter_carrier_ki_shift(cfg.carrier_ki_shift),
      .cfg_filter_clock_kp_shift(cfg.clock_kp_shift),
      .cfg_filter_clock_ki_shift(cfg.clock_ki_shift),
      .cfg_filter_seq_carrier_kp_shift(cfg.seq_carrier_kp_shift),
      .cfg_filter_seq_carrier_ki_shift(cfg.seq_carrier_ki_shift),
      .cfg_filter_seq_clock_kp_shift(cfg.seq_clock_kp_shift),
      .cfg_filter_seq_clock_ki_shift(cfg.seq_clock_ki_shift),
      .detect_filter_angle(detect_angle),
      .trk_filter_reference(reference_q),
      .trk_filter_template(((sequence_q || data_q) && mean_valid_q) ? mean_q : template_q),
      .trk_filter_carrier_integral(carrier_integral_q),
      .trk_filter_clock_integral(clock_integral_q),
      .filter_detect_multiply_a0(multiply_a0),
      .filter_detect_multiply_b0(multiply_b0),
      .filter_detect_multiply_a1(multiply_a1),
      .filter_detect_multiply_b1(multiply_b1),
      .detect_filter_product0(product0),
      .detect_filter_product1(product1),
      .filter_trk_carrier_integral(carrier_integral_next),
      .filter_trk_clock_integral(clock_integral_next),
      .filter_trk_aid(aid_next),
      .filter_trk_carrier_rate(carrier_rate_next),
      .filter_trk_clock_rate(clock_rate_next)
  );

  // Integrators and the loads to the front
  logic carrier_load_q, clock_load_q;
  logic [RATE_WIDTH-1:0] carrier_rate_q, clock_rate_q;
  logic [RATE_WIDTH-1:0] carrier_aid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_integral_q <= '0;
      clock_integral_q <= '0;
      carrier_load_q <= 1'b0;
      clock_load_q <= 1'b0;
      carrier_rate_q <= '0;
      clock_rate_q <= '0;
      carrier_aid_q <= '0;
    end else begin
      carrier_load_q <= 1'b0;
      clock_load_q   <= 1'b0;
      if (acq_trk_rate_load) begin
        carrier_integral_q <= acq_trk_carrier_rate;
        clock_integral_q   <= '0;
        carrier_aid_q      <= acq_trk_clock_rate;
      end else if (hold_load) begin
        carrier_load_q <= 1'b1;
        clock_load_q   <= 1'b1;
        carrier_rate_q <= carrier_integral_q;
        clock_rate_q   <= carrier_aid_q + clock_integral_q;
      end else if (commit && !lock_lost) begin
        carrier_integral_q <= carrier_integral_next;
        carrier_aid_q <= aid_next;
        carrier_load_q <= 1'b1;
        clock_load_q <= 1'b1;
        carrier_rate_q <= carrier_rate_next;
        clock_rate_q <= clock_rate_next;
        clock_integral_q <= clock_integral_next;
      end
    end
  end

  assign trk_front_carrier_load = acq_trk_rate_load || carrier_load_q;
  assign trk_front_carrier_rate = acq_trk_rate_load ? acq_trk_carrier_rate : carrier_rate_q;
  assign trk_front_clock_load   = acq_trk_rate_load || clock_load_q;
  assign trk_front_clock_rate   = acq_trk_rate_load ? acq_trk_clock_rate : clock_rate_q;

  // Remember the clock rate last presented to the front
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clock_applied_q <= '0;
    end else if (trk_front_clock_load) begin
      clock_applied_q <= trk_front_clock_rate;
    end
  end

  // Timing correction at the confirmation
  phase_t boundary_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_pending_q <= 1'b0;
      final_running_q <= 1'b0;
      boundary_q <= '0;
      track_fp_correction <= '0;
      trk_result_clock_rate <= '0;
    end else if (!ctl_trk_enable) begin
      final_pending_q <= 1'b0;
      final_running_q <= 1'b0;
    end else if (delim_trk_event.confirm) begin
      final_pending_q <= 1'b1;
      final_running_q <= 1'b0;
      boundary_q <= phase_boundary;
      trk_result_clock_rate <= carrier_aid_q + clock_integral_q;
    end else if (final_ready) begin
      final_pending_q <= 1'b0;
      if (final_weight) begin
        final_running_q <= 1'b1;
      end else begin
        track_fp_correction <= '0;
      end
    end else if (final_running_q && divide_done) begin
      final_running_q <= 1'b0;
      track_fp_correction <= CORRECTION_WIDTH'((wide_t'(divide_quotient) - wide_t'(boundary_q) +
          CORRECTION_HALF) >>> CORRECTION_SHIFT);
    end
  end

endmodule
