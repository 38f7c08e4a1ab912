// Accumulation engine

module mnr_rx_engine
  import mnr_pkg::*;
  import mnr_rx_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only the code length, ACQ_SHIFT and P_REF are used from the configuration
    // verilator lint_off UNUSEDSIGNAL
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input mnr_corr_bundle_t corr_eng_bundle_p0,

    // Frame policy
    input  mnr_engine_mode_t                   ctl_eng_mode,
    input  logic                               ctl_eng_write,
    input  logic                               ctl_eng_block_start,
    input  logic                               ctl_eng_stream,
    output logic                               eng_ctl_frame_start,
    output logic             [FRAME_WIDTH-1:0] eng_ctl_frame,

    // Acquisition stream
    output logic [NUM_LANES-1:0]                    eng_acq_valid_p5,
    output logic [NUM_LANES-1:0][    TAP_WIDTH-1:0] eng_acq_tap_p5,
    output logic [NUM_LANES-1:0][  FRAME_WIDTH-1:0] eng_acq_frame_p5,
    output logic [NUM_LANES-1:0][2*ACQ_D_WIDTH-1:0] eng_acq_d_p5,

    // Reference taps once a frame
    output mnr_ref_taps_t eng_trk_ref_taps_p6,

    // Read port
    input  logic                         ctl_eng_read_start,
    output logic                         eng_read_valid,
    output logic [        TAP_WIDTH-1:0] eng_read_tap,
    output logic [ENGINE_WORD_WIDTH-1:0] eng_read_word,
    input  logic                         rd_eng_ready
);

  localparam int SLOTS = NUM_LANES + 1;
  localparam int ELEMENT_SHIFT = $clog2(SAMPLES_PER_ELEMENT);
  localparam int SKIP_SLOT = NUM_LANES;

  // Per-position state from the input to the policy stage
  typedef struct packed {
    logic present;
    logic lane;
    logic valid;
    logic start;
    logic after_gap;
    logic in_new;
    logic [REF_TAPS-1:0] ref_match;
    logic [FRAME_WIDTH-1:0] frame;
    logic [TAP_WIDTH-1:0] tap;
    mnr_iq15_t y;
  } position_t;

  // Per-position state from the policy stage to the write
  typedef struct packed {
    engine_op_t op;
    mnr_engine_mode_t mode;
    logic stream;
    logic start;
    logic [SCALE_WIDTH-1:0] scale;
    logic [REF_TAPS-1:0] ref_hit;
    logic [FRAME_WIDTH-1:0] frame;
    logic [TAP_WIDTH-1:0] tap;
    mnr_iq15_t y;
  } work_t;

  typedef struct packed {
    mnr_engine_mode_t mode;
    logic write;
    logic block_start;
    logic stream;
  } policy_t;

  // Map arrival order to slots, the skipped tap first
  function automatic int arrival_slot(int order);
    return (order == 0) ? SKIP_SLOT : order - 1;
  endfunction

  logic [CODE_LEN_WIDTH-1:0] length;
  logic [TAP_WIDTH-1:0] taps_q;
  logic [TAP_WIDTH-1:0] ref_tap_q[REF_TAPS];
  logic [2:0] shift_q;
  position_t position_p0[SLOTS];
  position_t position_p1[SLOTS];
  logic [FRAME_WIDTH-1:0] last_frame_q;
  logic fresh_q;
  logic [FRAME_WIDTH-1:0] chain_frame;
  logic chain_fresh;
  logic any_present_p0;
  logic start_any_p0;
  logic [FRAME_WIDTH-1:0] start_frame_p0;
  logic any_present_p1;
  logic start_any_p1;
  logic [FRAME_WIDTH-1:0] start_frame_p1;
  policy_t policy_now;
  policy_t policy_next;
  policy_t policy_q;
  logic read_hold;
  logic read_stop;
  policy_t policy_slot[SLOTS];
  engine_op_t op_wanted[SLOTS];
  engine_op_t op_p1[SLOTS];
  work_t work_p2[SLOTS];
  work_t work_p3[SLOTS];
  work_t work_p4[SLOTS];
  work_t work_p5[SLOTS];
  logic [ENGINE_WORD_WIDTH-1:0] word_p2[SLOTS];
  logic [ENGINE_WORD_WIDTH-1:0] skip_word_p3;
  logic [ENGINE_WORD_WIDTH-1:0] skip_word_p4;
  logic [ENGINE_WORD_WIDTH-1:0] word_p5[SLOTS];
  logic [ENGINE_BANKS-1:0] bank_read_enable;
  logic [ENGINE_BANKS-1:0][ROW_WIDTH-1:0] bank_read_row;
  logic [ENGINE_BANKS-1:0][ENGINE_WORD_WIDTH-1:0] bank_read_data;
  logic [ENGINE_BANKS-1:0] bank_write_enable;
  logic [ENGINE_BANKS-1:0][ROW_WIDTH-1:0] bank_write_row;
  logic [ENGINE_BANKS-1:0][ENGINE_WORD_WIDTH-1:0] bank_write_data;
  logic read_pending_q;
  logic read_active;
  logic read_start;
  logic read_enable;
  logic [TAP_WIDTH-1:0] read_tap;
  logic busy;
  logic [OUTSIDE_WIDTH-1:0] slot_outside[SLOTS];
  logic [SCALE_WIDTH-1:0] slot_scale[SLOTS];
  logic [OUTSIDE_WIDTH-1:0] frame_outside_q;
  logic [SCALE_WIDTH-1:0] frame_scale_q;
  logic [OUTSIDE_WIDTH-1:0] frame_outside;
  logic [SCALE_WIDTH-1:0] frame_scale;
  logic [FRAME_WIDTH-1:0] record_frame_q;
  logic [REF_TAPS-1:0] record_seen_q;
  logic record_sent_q;
  mnr_iq15_t record_y_q[REF_TAPS];
  mnr_iq27_t record_h_q[REF_TAPS];
  logic [FRAME_WIDTH-1:0] record_frame;
  logic [REF_TAPS-1:0] record_seen;
  logic record_sent;
  mnr_iq15_t record_y[REF_TAPS];
  mnr_iq27_t record_h[REF_TAPS];
  logic record_emit;
  logic [FRAME_WIDTH-1:0] emit_frame;
  mnr_iq15_t emit_y[REF_TAPS];
  mnr_iq27_t emit_h[REF_TAPS];

  // Derive tap geometry
  assign length = (cfg.code_len < CODE_LEN_WIDTH'(CODE_LEN_MIN)) ?
      CODE_LEN_WIDTH'(CODE_LEN_MIN) : cfg.code_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_q  <= '0;
      shift_q <= '0;
      for (int d = 0; d < REF_TAPS; d++) ref_tap_q[d] <= '0;
    end else begin
      taps_q <= {length, ELEMENT_SHIFT'(0)};
      shift_q <= cfg.acq_shift;
      ref_tap_q[0] <= (cfg.p_ref == '0) ? {length, ELEMENT_SHIFT'(0)} - 1'b1 : cfg.p_ref - 1'b1;
      ref_tap_q[1] <= cfg.p_ref;
      ref_tap_q[2] <= (cfg.p_ref == {length, ELEMENT_SHIFT'(0)} - 1'b1) ? '0 : cfg.p_ref + 1'b1;
    end
  end

  // Gather positions
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      position_p0[l].present = !corr_eng_bundle_p0.label.lane[l].repeat_tap;
      position_p0[l].lane = 1'b1;
      position_p0[l].valid = corr_eng_bundle_p0.label.lane[l].valid;
      position_p0[l].frame = corr_eng_bundle_p0.label.lane[l].frame;
      position_p0[l].tap = corr_eng_bundle_p0.label.lane[l].tap;
      position_p0[l].y = corr_eng_bundle_p0.label.lane[l].valid ? corr_eng_bundle_p0.y[l] : '0;
    end
    position_p0[SKIP_SLOT].present = corr_eng_bundle_p0.label.skip;
    position_p0[SKIP_SLOT].lane    = 1'b0;
    position_p0[SKIP_SLOT].valid   = 1'b0;
    position_p0[SKIP_SLOT].frame   = corr_eng_bundle_p0.label.skip_frame;
    position_p0[SKIP_SLOT].tap     = corr_eng_bundle_p0.label.skip_tap;
    position_p0[SKIP_SLOT].y       = '0;

    // Mark the reference taps
    for (int s = 0; s < SLOTS; s++) begin
      for (int d = 0; d < REF_TAPS; d++) begin
        position_p0[s].ref_match[d] = position_p0[s].tap == ref_tap_q[d];
      end
    end

    // Find the first position of a new frame
    // After a clock with no position at all (receiver off), the next
    // position starts a frame even if its number has not changed.
    chain_frame    = last_frame_q;
    chain_fresh    = fresh_q;
    any_present_p0 = 1'b0;
    start_any_p0   = 1'b0;
    start_frame_p0 = '0;
    for (int order = 0; order < SLOTS; order++) begin
      position_p0[arrival_slot(order)].start = 1'b0;
      position_p0[arrival_slot(order)].after_gap = 1'b0;
      position_p0[arrival_slot(order)].in_new = start_any_p0;
      if (position_p0[arrival_slot(order)].present) begin
        if (chain_fresh || position_p0[arrival_slot(order)].frame != chain_frame) begin
          position_p0[arrival_slot(order)].start = 1'b1;
          position_p0[arrival_slot(order)].after_gap = chain_fresh;
          position_p0[arrival_slot(order)].in_new = 1'b1;
          start_any_p0 = 1'b1;
          start_frame_p0 = position_p0[arrival_slot(order)].frame;
        end
        chain_frame = position_p0[arrival_slot(order)].frame;
        chain_fresh = 1'b0;
        any_present_p0 = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_frame_q <= '0;
      fresh_q <= 1'b1;
      any_present_p1 <= 1'b0;
      start_any_p1 <= 1'b0;
      start_frame_p1 <= '0;
      for (int s = 0; s < SLOTS; s++) position_p1[s] <= '0;
    end else begin
      last_frame_q <= chain_frame;
      fresh_q <= !any_present_p0;
      any_present_p1 <= any_present_p0;
      start_any_p1 <= start_any_p0;
      start_frame_p1 <= start_frame_p0;
      for (int s = 0; s < SLOTS; s++) position_p1[s] <= position_p0[s];
    end
  end

  assign eng_ctl_frame_start = start_any_p1;
  assign eng_ctl_frame = start_frame_p1;

  // Sample the policy at frame starts
  // While no position arrives the register follows the inputs, so a read
  // can be set up after the receiver stops.
  assign policy_now = '{
          mode: ctl_eng_mode,
          write: ctl_eng_write,
          block_start: ctl_eng_block_start,
          stream: ctl_eng_stream
      };

  assign policy_next = (start_any_p1 || !any_present_p1) ? policy_now : policy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      policy_q <= '{mode: ENGINE_IDLE, default: '0};
    end else begin
      policy_q <= policy_next;
    end
  end

  // Scale each frame by the largest sample of the frame before
  // A shift of its own per tap would let a clipped peak fall below its
  // neighbour, so every tap of a frame takes at least this one.
  function automatic logic [SCALE_WIDTH-1:0] scale_of(logic [OUTSIDE_WIDTH-1:0] outside);
    logic [SCALE_WIDTH-1:0] scale;
    scale = '0;
    for (int index = 0; index < OUTSIDE_WIDTH; index++) begin
      if (outside[index]) begin
        scale = SCALE_WIDTH'(index + 1);
      end
    end
    return scale;
  endfunction

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_outside[s] = '0;
      if (position_p1[s].present && position_p1[s].lane && position_p1[s].valid) begin
        slot_outside[s] = outside_bits(round_shift(position_p1[s].y.i, shift_q)) |
            outside_bits(round_shift(position_p1[s].y.q, shift_q));
      end
    end
  end

  always_comb begin
    frame_outside = frame_outside_q;
    frame_scale   = frame_scale_q;
    for (int order = 0; order < SLOTS; order++) begin
      if (position_p1[arrival_slot(order)].start) begin
        frame_scale   = position_p1[arrival_slot(order)].after_gap ? '0 : scale_of(frame_outside);
        frame_outside = '0;
      end
      slot_scale[arrival_slot(order)] = frame_scale;
      frame_outside = frame_outside | slot_outside[arrival_slot(order)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_outside_q <= '0;
      frame_scale_q   <= '0;
    end else begin
      frame_outside_q <= frame_outside;
      frame_scale_q   <= frame_scale;
    end
  end

  // Choose the work for each position
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic active;
      logic writing;
      policy_slot[s] = position_p1[s].in_new ? policy_now : policy_q;
      active = position_p1[s].present
          && (policy_slot[s].mode == ENGINE_ACQUIRE || policy_slot[s].mode == ENGINE_ESTIMATE);
      writing = policy_slot[s].write
          || (policy_slot[s].mode == ENGINE_ACQUIRE && policy_slot[s].block_start);

      // Read only the reference taps of an idle frame, for its record
      if (position_p1[s].present && policy_slot[s].mode == ENGINE_IDLE) begin
        op_wanted[s] = (position_p1[s].ref_match != '0) ? OP_PEEK : OP_NONE;
      end else if (!active) begin
        op_wanted[s] = OP_NONE;
      end else if (position_p1[s].lane && position_p1[s].valid) begin
        if (policy_slot[s].write) begin
          op_wanted[s] = OP_WRITE;
        end else if (writing) begin
          op_wanted[s] = OP_FIRST;
        end else begin
          op_wanted[s] = OP_ADD;
        end
      end else if (writing) begin
        op_wanted[s] = OP_ZERO;
      end else if (policy_slot[s].mode == ENGINE_ESTIMATE) begin
        op_wanted[s] = OP_PEEK;
      end else begin
        op_wanted[s] = OP_NONE;
      end
    end
  end

  // Drop work that would reuse a bank
  // Consecutive taps never share a bank, so this only acts in the clock of a
  // label jump, whose frame is dead anyway.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      op_p1[s] = op_wanted[s];
      for (int earlier = 0; earlier < s; earlier++) begin
        if (op_wanted[earlier] != OP_NONE && position_p1[earlier].tap[BANK_WIDTH-1:0]
            == position_p1[s].tap[BANK_WIDTH-1:0]) begin
          op_p1[s] = OP_NONE;
        end
      end
    end
  end

  // Issue reads
  always_comb begin
    bank_read_enable = '0;
    bank_read_row = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (needs_read(op_p1[s])) begin
        bank_read_enable[position_p1[s].tap[BANK_WIDTH-1:0]] = 1'b1;
        bank_read_row[position_p1[s].tap[BANK_WIDTH-1:0]] = position_p1[s].tap[TAP_WIDTH-1:BANK_WIDTH];
      end
    end
    if (read_enable) begin
      bank_read_enable[read_tap[BANK_WIDTH-1:0]] = 1'b1;
      bank_read_row[read_tap[BANK_WIDTH-1:0]] = read_tap[TAP_WIDTH-1:BANK_WIDTH];
    end
  end

  // Carry the work down the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        work_p2[s] <= '{op: OP_NONE, mode: ENGINE_IDLE, default: '0};
        work_p3[s] <= '{op: OP_NONE, mode: ENGINE_IDLE, default: '0};
        work_p4[s] <= '{op: OP_NONE, mode: ENGINE_IDLE, default: '0};
        work_p5[s] <= '{op: OP_NONE, mode: ENGINE_IDLE, default: '0};
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        work_p2[s].op <= op_p1[s];
        work_p2[s].mode <= policy_slot[s].mode;
        work_p2[s].stream <= policy_slot[s].stream;
        work_p2[s].start <= position_p1[s].start;
        work_p2[s].scale <= slot_scale[s];
        work_p2[s].frame <= position_p1[s].frame;
        work_p2[s].tap <= position_p1[s].tap;
        work_p2[s].y <= position_p1[s].y;
        work_p2[s].ref_hit <= (policy_slot[s].mode == ENGINE_ESTIMATE
            || policy_slot[s].mode == ENGINE_IDLE) ? position_p1[s].ref_match : '0;
        work_p3[s] <= work_p2[s];
        work_p4[s] <= work_p3[s];
        work_p5[s] <= work_p4[s];
      end
    end
  end

  // Return read words to their positions
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      word_p2[s] = bank_read_data[work_p2[s].tap[BANK_WIDTH-1:0]];
    end
  end

  // Update each lane
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_update
    mnr_rx_engine_update u_update (
        .clk                (clk),
        .cfg_update_shift   (shift_q),
        .ctl_update_scale_p2(work_p2[l].scale),
        .ctl_update_op_p2   (work_p2[l].op),
        .ctl_update_mode_p2 (work_p2[l].mode),
        .corr_update_y_p2   (work_p2[l].y),
        .ram_update_word_p2 (word_p2[l]),
        .update_ram_word_p5 (word_p5[l])
    );
  end

  // Keep the skipped tap's word for the record
  always_ff @(posedge clk) begin
    skip_word_p3 <= (work_p2[SKIP_SLOT].op == OP_PEEK) ? word_p2[SKIP_SLOT] : '0;
    skip_word_p4 <= skip_word_p3;
    word_p5[SKIP_SLOT] <= skip_word_p4;
  end

  // Write back
  always_comb begin
    bank_write_enable = '0;
    bank_write_row = '0;
    bank_write_data = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (needs_write(work_p5[s].op)) begin
        bank_write_enable[work_p5[s].tap[BANK_WIDTH-1:0]] = 1'b1;
        bank_write_row[work_p5[s].tap[BANK_WIDTH-1:0]] = work_p5[s].tap[TAP_WIDTH-1:BANK_WIDTH];
        bank_write_data[work_p5[s].tap[BANK_WIDTH-1:0]] = word_p5[s];
      end
    end
  end

  for (genvar b = 0; b < ENGINE_BANKS; b++) begin : g_bank
    mnr_ram_1r1w #(
        .DEPTH(ENGINE_ROWS),
        .WIDTH(ENGINE_WORD_WIDTH)
    ) u_ram (
        .clk         (clk),
        .read_enable (bank_read_enable[b]),
        .read_addr   (bank_read_row[b]),
        .read_data   (bank_read_data[b]),
        .write_enable(bank_write_enable[b]),
        .write_addr  (bank_write_row[b]),
        .write_data  (bank_write_data[b])
    );
  end

  // Stream acquisition words
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      eng_acq_valid_p5[l] = (work_p5[l].mode == ENGINE_ACQUIRE) && work_p5[l].stream
          && (work_p5[l].op == OP_ADD || work_p5[l].op == OP_FIRST || work_p5[l].op == OP_WRITE);
      eng_acq_tap_p5[l] = work_p5[l].tap;
      eng_acq_frame_p5[l] = work_p5[l].frame;
      eng_acq_d_p5[l] = word_p5[l][2*ACQ_D_WIDTH-1:0];
    end
  end

  // Collect the reference taps
  // A frame start clears the record, so a frame gives at most one record even
  // when a label jump brings its reference taps round a second time. With
  // P_REF near the frame edge, taps of two frames can meet in one clock, so a
  // finished record is copied out as soon as it completes.
  always_comb begin
    record_frame = record_frame_q;
    record_seen = record_seen_q;
    record_sent = record_sent_q;
    record_y = record_y_q;
    record_h = record_h_q;
    record_emit = 1'b0;
    emit_frame = record_frame_q;
    emit_y = record_y_q;
    emit_h = record_h_q;
    for (int order = 0; order < SLOTS; order++) begin
      if (work_p5[arrival_slot(order)].start) begin
        record_seen = '0;
        record_sent = 1'b0;
      end
      for (int d = 0; d < REF_TAPS; d++) begin
        if (work_p5[arrival_slot(
                order
            )].op != OP_NONE && work_p5[arrival_slot(
                order
            )].ref_hit[d] && !record_sent) begin
          record_frame = work_p5[arrival_slot(order)].frame;
          record_seen[d] = 1'b1;
          record_y[d] = work_p5[arrival_slot(order)].y;
          record_h[d] = mnr_iq27_t'(word_p5[arrival_slot(order)][2*EST_WIDTH-1:0]);
          if (record_seen == '1) begin
            record_emit = 1'b1;
            emit_frame = record_frame;
            emit_y = record_y;
            emit_h = record_h;
            record_sent = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_frame_q <= '0;
      record_seen_q <= '0;
      record_sent_q <= 1'b0;
      eng_trk_ref_taps_p6 <= '0;
    end else begin
      record_frame_q <= record_frame;
      record_seen_q <= record_seen;
      record_sent_q <= record_sent;
      eng_trk_ref_taps_p6.valid <= record_emit;
      if (record_emit) begin
        eng_trk_ref_taps_p6.frame <= emit_frame;
        for (int d = 0; d < REF_TAPS; d++) begin
          eng_trk_ref_taps_p6.y[d] <= emit_y[d];
          eng_trk_ref_taps_p6.h[d] <= emit_h[d];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    record_y_q <= record_y;
    record_h_q <= record_h;
  end

  // Start a read stream once the pipeline is empty
  // The stream and a held request live only while ENGINE_READ applies. A
  // change to any other mode ends the stream in the same clock and frees the
  // read ports for the first positions of the new frame, so a reader that
  // stopped in mid-stream cannot block the next reception.
  assign read_hold = policy_next.mode == ENGINE_READ;
  assign read_stop = !read_hold;

  always_comb begin
    busy = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      busy = busy || (op_wanted[s] != OP_NONE) || (work_p2[s].op != OP_NONE)
          || (work_p3[s].op != OP_NONE) || (work_p4[s].op != OP_NONE)
          || (work_p5[s].op != OP_NONE);
    end
  end

  assign read_start = read_pending_q && !read_active && !busy && read_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= (read_pending_q || ctl_eng_read_start) && !read_start && read_hold;
    end
  end

  mnr_rx_engine_read u_read (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_read_taps     (taps_q),
      .engine_read_start (read_start),
      .engine_read_stop  (read_stop),
      .engine_read_hold  (1'b0),
      .read_engine_active(read_active),
      .read_ram_enable   (read_enable),
      .read_ram_tap      (read_tap),
      .ram_read_data     (bank_read_data),
      .eng_read_valid    (eng_read_valid),
      .eng_read_tap      (eng_read_tap),
      .eng_read_word     (eng_read_word),
      .rd_eng_ready      (rd_eng_ready)
  );

endmodule
