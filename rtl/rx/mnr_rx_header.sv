// Header RAKE demodulator

module mnr_rx_header
  import mnr_pkg::*;
  import mnr_rx_header_pkg::*;
#(
    parameter int FIFO_DEPTH = 4,
    parameter bit PAYLOAD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // The unit reads only its own fields of the configuration
    // verilator lint_off UNUSEDSIGNAL
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    input logic                          ctl_hdr_start,
    input logic        [FRAME_WIDTH-1:0] ctl_hdr_last_frame,
    input logic signed [  TAP_WIDTH+1:0] ctl_hdr_offset,
    input logic                          ctl_hdr_abort,

    input mnr_lanes_t        [NUM_ANTENNAS-1:0] front_hdr_lanes_p0,
    // Skip and jump reports carry nothing the header needs
    // verilator lint_off UNUSEDSIGNAL
    input mnr_label_bundle_t                    front_hdr_label_p0,
    // verilator lint_on UNUSEDSIGNAL
    // Only the phase in 2^-16 sample is recorded
    // verilator lint_off UNUSEDSIGNAL
    input logic              [            31:0] front_hdr_phase_p0,
    // verilator lint_on UNUSEDSIGNAL

    input logic                             fp_hdr_weight_load,
    input rake_weights_t [NUM_ANTENNAS-1:0] fp_hdr_weight,

    output logic                                hdr_ctl_busy,
    output mnr_header_result_t                  hdr_ctl_result,
    output logic                                hdr_ctl_fault,
    output logic                                hdr_ctl_soft_valid,
    output logic signed        [SOFT_WIDTH-1:0] hdr_ctl_soft,

    output logic                                hdr_pay_soft_valid,
    output logic signed [       SOFT_WIDTH-1:0] hdr_pay_soft,
    output logic        [WEIGHT_LOG2_WIDTH-1:0] hdr_pay_soft_scale,
    output logic                                hdr_pay_fault,

    output mnr_data_ref_t [     NUM_ANTENNAS-1:0] hdr_trk_ref,
    output logic signed   [TRACK_PHASE_WIDTH-1:0] hdr_trk_phase
);

  localparam int POSITION_WIDTH = $clog2(DEMOD_SAMPLES) + 1;
  localparam int ELEMENT_SHIFT = $clog2(SAMPLES_PER_ELEMENT);
  localparam int POINTER_WIDTH = $clog2(FIFO_DEPTH);
  localparam int FILL_WIDTH = $clog2(FIFO_DEPTH + 1);
  localparam int LAST_BIT = HEADER_BITS - 1;
  localparam int SPAN_BITS = PAYLOAD ? DEMOD_BITS_MAX : HEADER_BITS;
  localparam int SPAN_SAMPLES = PAYLOAD ? DEMOD_SAMPLES : HEADER_SAMPLES;
  localparam int PERIOD_INDEX_OFFSET = (HEADER_SAMPLES / DATA_PERIOD_SAMPLES) - HEADER_BITS;
  localparam int PAYLOAD_LAST_OFFSET = HEADER_BITS + 2 * (PAYLOAD_CRC_BITS + TAIL_BITS) - 1;

  typedef enum logic [2:0] {
    HDR_IDLE,
    HDR_COLLECT,
    HDR_DRAIN,
    HDR_PAYLOAD,
    HDR_PAYLOAD_DRAIN
  } hdr_state_t;

  // One lane after placement
  typedef struct packed {
    logic counted;
    logic signed [POSITION_WIDTH-1:0] position;
    logic [NUM_ANTENNAS-1:0] usable;
    mnr_iq8_t [NUM_ANTENNAS-1:0] sample;
  } placed_t;

  function automatic logic [SAMPLE_WIDTH-1:0] magnitude(
      input logic signed [SAMPLE_WIDTH-1:0] value);
    return value[SAMPLE_WIDTH-1] ? SAMPLE_WIDTH'(-value) : SAMPLE_WIDTH'(value);
  endfunction

  hdr_state_t state_q;
  logic [CODE_LEN_WIDTH-1:0] length;
  logic start;
  logic collecting;
  logic idle;

  logic valid_p1;
  mnr_lanes_t [NUM_ANTENNAS-1:0] lanes_p1;
  mnr_label_t [NUM_LANES-1:0] label_p1;
  logic signed [TRACK_PHASE_WIDTH-1:0] phase_p1;
  logic signed [TRACK_PHASE_WIDTH-1:0] phase_p2;
  logic signed [TRACK_PHASE_WIDTH-1:0] phase_p3;

  logic [TAP_WIDTH-1:0] taps_q;
  logic signed [POSITION_WIDTH-1:0] origin_q;
  logic [FRAME_WIDTH-1:0] frame_q;
  logic signed [POSITION_WIDTH-1:0] base_q;
  logic [NUM_LANES-1:0] in_frame;
  logic [NUM_LANES-1:0] in_next;
  logic [NUM_LANES-1:0] ahead;
  logic [NUM_LANES-1:0] before_header;
  logic [NUM_LANES-1:0] at_origin;
  logic [NUM_LANES-1:0] counted_lane;
  logic opened_q;
  logic late;
  logic [FRAME_WIDTH-1:0] frame_distance[NUM_LANES];
  placed_t [NUM_LANES-1:0] placed;

  logic valid_p2;
  logic ahead_p2;
  logic late_p2;
  placed_t [NUM_LANES-1:0] placed_p2;
  decoded_t [NUM_LANES-1:0] decoded;
  logic [NUM_LANES-1:0][PERIOD_PULSE_BITS-1:0] pulse;
  logic [NUM_LANES-1:0] negative;

  logic valid_p3;
  decoded_t [NUM_LANES-1:0] decoded_p3;

  logic [BIT_INDEX_WIDTH-1:0] bit_q;
  logic [NUM_LANES-1:0] lane_new;
  logic boundary;
  bit_sums_t sums_q;
  bit_sums_t closing;
  bit_sums_t opening;

  bit_sums_t fifo_q[FIFO_DEPTH];
  logic signed [TRACK_PHASE_WIDTH-1:0] fifo_phase_q[FIFO_DEPTH];
  logic [POINTER_WIDTH-1:0] write_pointer_q;
  logic [POINTER_WIDTH-1:0] read_pointer_q;
  logic [FILL_WIDTH-1:0] fill_q;
  logic push;
  logic pop;
  logic overrun;

  logic weights_ready_q;
  rake_weights_t [NUM_ANTENNAS-1:0] weights_q;
  logic weights_new_q;
  logic [SAMPLE_WIDTH-1:0] weight_bits;
  logic [WEIGHT_LOG2_WIDTH-1:0] weight_log2;
  logic [WEIGHT_LOG2_WIDTH-1:0] weight_log2_q;

  logic decision_valid;
  logic decision;
  logic [BIT_INDEX_WIDTH-1:0] decided_q;
  logic [HEADER_FIELD_BITS-1:0] fields_q;
  logic [15:0] crc;
  logic finish_q;
  logic fault;

  logic header_decision;
  logic header_reported_q;
  logic payload_follows;
  logic length_known_q;
  logic [BIT_INDEX_WIDTH-1:0] payload_last_q;

  assign length = (cfg.code_len < CODE_LEN_WIDTH'(CODE_LEN_MIN)) ?
      CODE_LEN_WIDTH'(CODE_LEN_MIN) : cfg.code_len;

  assign start = ctl_hdr_start && (state_q == HDR_IDLE);
  assign collecting = (state_q == HDR_COLLECT) || (state_q == HDR_PAYLOAD);
  assign idle = (state_q == HDR_IDLE);

  // Register the samples and labels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
    end else if (!collecting) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
    end else begin
      valid_p1 <= 1'b1;
      valid_p2 <= valid_p1;
      valid_p3 <= valid_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (collecting) begin
      lanes_p1 <= front_hdr_lanes_p0;
      label_p1 <= front_hdr_label_p0.lane;
      phase_p1 <= front_hdr_phase_p0[31-:TRACK_PHASE_WIDTH];
    end
  end

  // Place each lane in the header from its label
  // Frames are followed one at a time from the frame before the header, so a
  // position needs no multiply. A repeat lane takes no position.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      frame_distance[l] = label_p1[l].frame - frame_q;
      in_frame[l] = (frame_distance[l] == '0);
      in_next[l] = (frame_distance[l] == FRAME_WIDTH'(1));
      ahead[l] = !label_p1[l].repeat_tap && !frame_distance[l][FRAME_WIDTH-1]
          && (frame_distance[l] > FRAME_WIDTH'(1));
      placed[l].position = (in_next[l] ? base_q + POSITION_WIDTH'(taps_q) : base_q)
          + POSITION_WIDTH'(label_p1[l].tap) - origin_q;
      placed[l].counted = (in_frame[l] || in_next[l]) && !label_p1[l].repeat_tap
          && (placed[l].position >= 0);
      before_header[l] = (in_frame[l] || in_next[l]) && !label_p1[l].repeat_tap
          && (placed[l].position < 0);
      counted_lane[l] = placed[l].counted;
      at_origin[l] = placed[l].counted && (placed[l].position == '0);
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        placed[l].usable[a] = label_p1[l].valid && lanes_p1[a].valid[l];
        placed[l].sample[a] = lanes_p1[a].sample[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      taps_q <= TAP_WIDTH'({length, ELEMENT_SHIFT'(0)});
      origin_q <= POSITION_WIDTH'(cfg.p_ref) - POSITION_WIDTH'(RAKE_LEAD)
          + POSITION_WIDTH'(ctl_hdr_offset);
      frame_q <= ctl_hdr_last_frame + FRAME_WIDTH'(GUARD_SYMBOLS);
      base_q <= -POSITION_WIDTH'({length, ELEMENT_SHIFT'(0)});
    end else if (valid_p1 && (|in_next)) begin
      frame_q <= frame_q + 1'b1;
      base_q  <= base_q + POSITION_WIDTH'(taps_q);
    end
  end

  // Flag a start that came after the first header sample
  // The first lane placed must lie before the header or on its first sample,
  // because samples that went by before the start cannot be recovered.
  assign late = !opened_q && !(|before_header) && !(|at_origin) && (|counted_lane);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened_q <= 1'b0;
    end else if (start) begin
      opened_q <= 1'b0;
    end else if (valid_p1 && ((|before_header) || (|counted_lane))) begin
      opened_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p1) begin
      placed_p2 <= placed;
      ahead_p2  <= |ahead;
      late_p2   <= late;
    end
  end

  // Decode bit, pulse and weight from the position
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      decoded[l].counted   = placed_p2[l].counted;
      decoded[l].in_header = placed_p2[l].position < POSITION_WIDTH'(SPAN_SAMPLES);
      if (placed_p2[l].position < POSITION_WIDTH'(HEADER_SAMPLES)) begin
        decoded[l].bit_index = BIT_INDEX_WIDTH'(placed_p2[l].position >>> BIT_SAMPLE_BITS);
      end else if (decoded[l].in_header) begin
        decoded[l].bit_index = BIT_INDEX_WIDTH'(placed_p2[l].position >>> PERIOD_SAMPLE_BITS)
            - BIT_INDEX_WIDTH'(PERIOD_INDEX_OFFSET);
      end else begin
        decoded[l].bit_index = BIT_INDEX_WIDTH'(SPAN_BITS);
      end
      decoded[l].weight_index = placed_p2[l].position[RAKE_INDEX_WIDTH-1:0];
      pulse[l] = placed_p2[l].position[PULSE_BITS+:PERIOD_PULSE_BITS];
      negative[l] = SPREAD_NEGATIVE[pulse[l]];
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        decoded[l].value[a] = '0;
        if (placed_p2[l].counted && decoded[l].in_header && placed_p2[l].usable[a]) begin
          decoded[l].value[a].i = negative[l] ? -CONTRIBUTION_WIDTH'(placed_p2[l].sample[a].i)
                                           : CONTRIBUTION_WIDTH'(placed_p2[l].sample[a].i);
          decoded[l].value[a].q = negative[l] ? -CONTRIBUTION_WIDTH'(placed_p2[l].sample[a].q)
                                           : CONTRIBUTION_WIDTH'(placed_p2[l].sample[a].q);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p1) begin
      phase_p2 <= phase_p1;
    end
    if (valid_p2) begin
      decoded_p3 <= decoded;
      phase_p3   <= phase_p2;
    end
  end

  // Close a bit when a lane of the next one arrives
  // The lanes of one clock have distinct weight indices, so each tap sum
  // takes at most one lane, either into the closing bit or the opening one.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_new[l] = decoded_p3[l].counted && (decoded_p3[l].bit_index != bit_q);
    end
    boundary = valid_p3 && (|lane_new);
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int w = 0; w < RAKE_TAPS; w++) begin
        closing[a][w] = sums_q[a][w];
        opening[a][w] = '0;
        for (int l = 0; l < NUM_LANES; l++) begin
          if (valid_p3 && decoded_p3[l].counted && (decoded_p3[l].weight_index == RAKE_INDEX_WIDTH'(w))) begin
            if (lane_new[l]) begin
              opening[a][w].i = TAP_SUM_WIDTH'(decoded_p3[l].value[a].i);
              opening[a][w].q = TAP_SUM_WIDTH'(decoded_p3[l].value[a].q);
            end else begin
              closing[a][w].i = sums_q[a][w].i + TAP_SUM_WIDTH'(decoded_p3[l].value[a].i);
              closing[a][w].q = sums_q[a][w].q + TAP_SUM_WIDTH'(decoded_p3[l].value[a].q);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_q <= '0;
    end else if (start) begin
      bit_q <= '0;
    end else if (collecting && boundary) begin
      bit_q <= bit_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      sums_q <= '0;
    end else if (collecting && valid_p3) begin
      sums_q <= boundary ? opening : closing;
    end
  end

  // Bit FIFO, emptied whenever the unit is idle so that a fault leaves nothing behind
  assign push = collecting && boundary;
  assign overrun = push && !pop && (fill_q == FILL_WIDTH'(FIFO_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      fill_q <= '0;
    end else if (idle || ctl_hdr_abort) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      fill_q <= '0;
    end else begin
      if (push && !overrun) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      fill_q <= fill_q + FILL_WIDTH'(push && !overrun) - FILL_WIDTH'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push && !overrun) begin
      fifo_q[write_pointer_q] <= closing;
      fifo_phase_q[write_pointer_q] <= phase_p3;
    end
  end

  // Hold the weights from the first-path unit until the header ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weights_ready_q <= 1'b0;
    end else if (ctl_hdr_abort || finish_q) begin
      weights_ready_q <= 1'b0;
    end else if (fp_hdr_weight_load) begin
      weights_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fp_hdr_weight_load) begin
      weights_q <= fp_hdr_weight;
    end
  end

  // Find the leading one of the largest weight magnitude
  // OR-ing the magnitudes keeps the leading one of the largest, so no compare
  // tree is needed. The payload scales its soft values by it.
  always_comb begin
    weight_bits = '0;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int w = 0; w < RAKE_TAPS; w++) begin
        weight_bits |= magnitude(weights_q[a][w].i) | magnitude(weights_q[a][w].q);
      end
    end
    weight_log2 = '0;
    for (int b = 1; b < SAMPLE_WIDTH; b++) begin
      if (weight_bits[b]) begin
        weight_log2 = WEIGHT_LOG2_WIDTH'(b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weights_new_q <= 1'b0;
      weight_log2_q <= '0;
    end else begin
      weights_new_q <= fp_hdr_weight_load;
      if (weights_new_q) begin
        weight_log2_q <= weight_log2;
      end
    end
  end

  assign hdr_pay_soft_scale = weight_log2_q;

  mnr_rx_header_rake u_rake (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .hdr_rake_flush        (idle || ctl_hdr_abort),
      .hdr_rake_weights_ready(weights_ready_q),
      .hdr_rake_weights      (weights_q),
      .hdr_rake_sums_valid   (fill_q != '0),
      .hdr_rake_sums         (fifo_q[read_pointer_q]),
      .rake_hdr_pop          (pop),
      .rake_hdr_soft_valid   (decision_valid),
      .rake_hdr_soft         (hdr_ctl_soft)
  );

  // Split the soft values into header bits and payload periods
  assign header_decision = decision_valid && (decided_q < BIT_INDEX_WIDTH'(HEADER_BITS));
  assign hdr_ctl_soft_valid = header_decision;
  assign hdr_pay_soft_valid = decision_valid && !header_decision;
  assign hdr_pay_soft = hdr_ctl_soft;
  assign decision = hdr_ctl_soft[SOFT_WIDTH-1];

  // Records for decision-directed tracking
  mnr_rx_header_track u_track (
      .clk                 (clk),
      .rst_n               (rst_n),
      .hdr_track_flush     (idle || ctl_hdr_abort),
      .hdr_track_pop       (pop),
      .hdr_track_sums      (fifo_q[read_pointer_q]),
      .hdr_track_phase     (fifo_phase_q[read_pointer_q]),
      .hdr_track_soft_valid(decision_valid),
      .hdr_track_soft      (hdr_ctl_soft),
      .hdr_track_header_bit(decided_q < BIT_INDEX_WIDTH'(HEADER_BITS)),
      .track_trk_ref       (hdr_trk_ref),
      .track_trk_phase     (hdr_trk_phase)
  );

  // Collect the decisions and check the CRC over all 32 bits
  // Shifting the received CRC bits through the register leaves zero exactly
  // when they match the CRC of the field bits.
  mnr_crc16 u_crc (
      .clk     (clk),
      .rst_n   (rst_n),
      .load_p0 (start),
      .init_p0 (HEADER_CRC_INIT),
      .shift_p0(header_decision),
      .bit_p0  (decision),
      .crc_q   (crc)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q <= '0;
      fields_q  <= '0;
    end else if (start) begin
      decided_q <= '0;
      fields_q  <= '0;
    end else if (decision_valid) begin
      decided_q <= decided_q + 1'b1;
      if (decided_q < BIT_INDEX_WIDTH'(HEADER_FIELD_BITS)) begin
        fields_q <= {decision, fields_q[HEADER_FIELD_BITS-1:1]};
      end
    end
  end

  // Finish after the last decision, or at once on a fault
  // A fault is a start after the first header sample, or a bit that finds
  // the FIFO full because the weights came too late.
  assign fault = (state_q == HDR_COLLECT) && ((valid_p2 && (ahead_p2 || late_p2)) || overrun);

  // Follow the header with its payload when the header is good
  // The length test repeats the receive path's own header check, so the
  // periods are demodulated exactly when the payload unit will take them.
  assign payload_follows = (crc == '0) &&
      ({1'b0, fields_q[PAYLOAD_LENGTH_WIDTH-1:0]} <= cfg.rx_buf_len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_reported_q <= 1'b0;
      length_known_q <= 1'b0;
      payload_last_q <= '0;
    end else if (start) begin
      header_reported_q <= 1'b0;
      length_known_q <= 1'b0;
    end else if (PAYLOAD && (state_q == HDR_PAYLOAD) && !header_reported_q &&
                 (decided_q == BIT_INDEX_WIDTH'(HEADER_BITS))) begin
      header_reported_q <= 1'b1;
      length_known_q <= payload_follows;
      payload_last_q <= (BIT_INDEX_WIDTH'(fields_q[PAYLOAD_LENGTH_WIDTH-1:0]) << 4) +
          BIT_INDEX_WIDTH'(PAYLOAD_LAST_OFFSET);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= HDR_IDLE;
      finish_q <= 1'b0;
      hdr_ctl_result <= '0;
      hdr_ctl_fault <= 1'b0;
      hdr_pay_fault <= 1'b0;
    end else begin
      finish_q <= 1'b0;
      hdr_ctl_result.done <= 1'b0;
      hdr_ctl_fault <= 1'b0;
      hdr_pay_fault <= 1'b0;
      if (ctl_hdr_abort) begin
        state_q <= HDR_IDLE;
      end else begin
        case (state_q)
          HDR_IDLE: begin
            if (start) begin
              state_q <= HDR_COLLECT;
            end
          end
          HDR_COLLECT: begin
            if (fault) begin
              state_q <= HDR_IDLE;
              finish_q <= 1'b1;
              hdr_ctl_fault <= 1'b1;
              hdr_ctl_result.done <= 1'b1;
              hdr_ctl_result.crc_ok <= 1'b0;
              hdr_ctl_result.fields <= '0;
            end else if (boundary && (bit_q == BIT_INDEX_WIDTH'(LAST_BIT))) begin
              state_q <= PAYLOAD ? HDR_PAYLOAD : HDR_DRAIN;
            end
          end
          HDR_PAYLOAD: begin
            if (!header_reported_q && (decided_q == BIT_INDEX_WIDTH'(HEADER_BITS))) begin
              hdr_ctl_result.done   <= 1'b1;
              hdr_ctl_result.crc_ok <= (crc == '0);
              hdr_ctl_result.fields <= fields_q;
              if (!payload_follows) begin
                state_q  <= HDR_IDLE;
                finish_q <= 1'b1;
              end
            end else if (overrun) begin
              state_q <= HDR_IDLE;
              finish_q <= 1'b1;
              hdr_pay_fault <= 1'b1;
            end else if (length_known_q && boundary && (bit_q == payload_last_q)) begin
              state_q <= HDR_PAYLOAD_DRAIN;
            end
          end
          HDR_PAYLOAD_DRAIN: begin
            if (decided_q == payload_last_q + 1'b1) begin
              state_q  <= HDR_IDLE;
              finish_q <= 1'b1;
            end
          end
          HDR_DRAIN: begin
            if (decided_q == BIT_INDEX_WIDTH'(HEADER_BITS)) begin
              state_q <= HDR_IDLE;
              finish_q <= 1'b1;
              hdr_ctl_result.done <= 1'b1;
              hdr_ctl_result.crc_ok <= (crc == '0);
              hdr_ctl_result.fields <= fields_q;
            end
          end
          default: state_q <= HDR_IDLE;
        endcase
      end
    end
  end

  assign hdr_ctl_busy = (state_q != HDR_IDLE);

endmodule
