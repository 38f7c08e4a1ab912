// Sequence sample placement

module mnr_rx_sts_place
  import mnr_pkg::*;
  import mnr_rx_sts_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The unit reads only its own fields of the configuration
    // verilator lint_off UNUSEDSIGNAL
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    input logic                   ctl_place_start,
    input logic [FRAME_WIDTH-1:0] ctl_place_last_frame,
    input logic                   ctl_place_abort,

    input mnr_label_bundle_t front_place_label_p0,

    output logic                             place_sts_ready,
    input  logic                             sts_place_valid,
    input  logic                             sts_place_bit,
    // The pulse index is compared by the checker only
    // verilator lint_off UNUSEDSIGNAL
    input  logic [STS_PULSE_COUNT_WIDTH-1:0] sts_place_pulse,
    // verilator lint_on UNUSEDSIGNAL

    output sts_slots_t place_acc_slots_p3,
    output logic       place_acc_done_p3,

    output logic                          place_hdr_start,
    output logic        [FRAME_WIDTH-1:0] place_hdr_last_frame,
    output logic signed [  TAP_WIDTH+1:0] place_hdr_offset,

    output logic place_ctl_busy
);

  localparam int ELEMENT_SHIFT = $clog2(SAMPLES_PER_ELEMENT);
  localparam int OFFSET_WIDTH = TAP_WIDTH + 2;
  localparam int LEAD_FRAMES = 3;
  localparam int HEADER_LEAD = 2;
  localparam int BLOCK_WIDTH = $clog2(STS_PULSES_PER_BLOCK);

  typedef struct packed {
    logic considered;
    logic labelled;
    logic signed [STS_POSITION_WIDTH-1:0] position;
  } placed_t;

  logic [CODE_LEN_WIDTH-1:0] length;
  logic [TAP_WIDTH-1:0] taps;
  logic start;

  // Frame constants
  logic active_q;
  logic [TAP_WIDTH-1:0] taps_q;
  logic [STS_POSITION_WIDTH-1:0] window_end_q;
  logic [STS_PULSE_COUNT_WIDTH-1:0] pulses_q;
  logic [STS_TAP_WIDTH-1:0] ref_tap_q[STS_REF_TAPS];
  logic [STS_REF_TAPS-1:0] ref_inside_q;
  logic [STS_TAP_WIDTH-1:0] ref_last_q;
  logic signed [OFFSET_WIDTH-1:0] rake_origin_q;

  // Frame following
  logic valid_p1;
  // The jump flag never comes after acquisition
  // verilator lint_off UNUSEDSIGNAL
  mnr_label_bundle_t label_p1;
  // verilator lint_on UNUSEDSIGNAL
  logic [FRAME_WIDTH-1:0] frame_q;
  logic signed [STS_POSITION_WIDTH-1:0] base_q;
  logic [FRAME_WIDTH-1:0] slot_frame[STS_SLOTS];
  logic [TAP_WIDTH-1:0] slot_tap[STS_SLOTS];
  logic [STS_SLOTS-1:0] slot_present;
  logic [FRAME_WIDTH-1:0] frame_distance[STS_SLOTS];
  logic [STS_SLOTS-1:0] in_frame;
  logic [STS_SLOTS-1:0] in_next;
  placed_t [STS_SLOTS-1:0] placed;

  // Window and polarity
  logic valid_p2;
  placed_t [STS_SLOTS-1:0] placed_p2;
  logic [STS_PULSE_WIDTH-1:0] pulse_next_q;
  logic [1:0] bit_valid_q;
  logic [1:0] bit_q;
  logic [STS_PULSE_COUNT_WIDTH-1:0] fetched_q;
  logic take;
  logic advance;
  logic last_seen;
  logic done_q;
  sts_slots_t slots;
  logic [STS_PULSE_WIDTH-1:0] slot_pulse[STS_SLOTS];
  logic [STS_TAP_WIDTH-1:0] slot_u[STS_SLOTS];
  logic [STS_SLOTS-1:0] slot_next;
  // Read by the checker, because the keystream always runs ahead
  // verilator lint_off UNUSEDSIGNAL
  logic [STS_SLOTS-1:0] bit_missing;
  // verilator lint_on UNUSEDSIGNAL

  // Header origin
  logic header_pending_q;
  logic signed [STS_POSITION_WIDTH-1:0] header_position_q;
  logic signed [STS_POSITION_WIDTH-1:0] header_distance;
  logic signed [STS_POSITION_WIDTH-1:0] header_span_q;

  assign length = (cfg.code_len < CODE_LEN_WIDTH'(CODE_LEN_MIN)) ?
      CODE_LEN_WIDTH'(CODE_LEN_MIN) : cfg.code_len;
  assign taps = TAP_WIDTH'({length, ELEMENT_SHIFT'(0)});
  assign start = ctl_place_start && (cfg.sts_pulses != '0);

  // Capture the frame constants
  always_ff @(posedge clk) begin
    if (start) begin
      taps_q <= taps;
      pulses_q <= STS_PULSE_COUNT_WIDTH'(cfg.sts_pulses);
      window_end_q <= STS_POSITION_WIDTH'(cfg.sts_pulses) << STS_TAP_WIDTH;
      for (int d = 0; d < STS_REF_TAPS; d++) begin
        ref_tap_q[d] <= STS_TAP_WIDTH'(cfg.sts_offset + TAP_WIDTH'(d) - 1'b1);
        ref_inside_q[d] <= ({1'b0, cfg.sts_offset} + (TAP_WIDTH + 1)'(d) >= (TAP_WIDTH + 1)'(1))
            && ({1'b0, cfg.sts_offset} + (TAP_WIDTH + 1)'(d) <= (TAP_WIDTH + 1)'(STS_TAPS));
      end
      ref_last_q <= (cfg.sts_offset >= TAP_WIDTH'(STS_TAPS - 1)) ? STS_TAP_WIDTH'(STS_TAPS - 1) :
          STS_TAP_WIDTH'(cfg.sts_offset + 1'b1);
      rake_origin_q <= OFFSET_WIDTH'(cfg.p_ref) - OFFSET_WIDTH'(HEADER_LEAD);
      header_position_q <= (STS_POSITION_WIDTH'(cfg.sts_pulses) << STS_TAP_WIDTH)
          + STS_POSITION_WIDTH'(cfg.sts_offset) - STS_POSITION_WIDTH'(HEADER_LEAD);
      header_span_q <= STS_POSITION_WIDTH'({taps, 1'b0}) + STS_POSITION_WIDTH'(taps);
    end
  end

  // Run from the confirmation to the last window position and the header start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (ctl_place_abort) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
    end else if (done_q && !header_pending_q) begin
      active_q <= 1'b0;
    end
  end

  assign place_ctl_busy = active_q;

  // Register the labels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
    end else if (ctl_place_abort || !active_q) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
    end else begin
      valid_p1 <= 1'b1;
      valid_p2 <= valid_p1;
    end
  end

  always_ff @(posedge clk) begin
    if (active_q) begin
      label_p1 <= front_place_label_p0;
    end
  end

  // Place every slot from its label
  // Frames are followed one at a time from three frames before the sequence,
  // as in the header demodulator, so a position needs no multiply.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      slot_frame[l] = label_p1.lane[l].frame;
      slot_tap[l] = label_p1.lane[l].tap;
      slot_present[l] = !label_p1.lane[l].repeat_tap;
      placed[l].labelled = label_p1.lane[l].valid;
    end
    slot_frame[STS_SKIP_SLOT] = label_p1.skip_frame;
    slot_tap[STS_SKIP_SLOT] = label_p1.skip_tap;
    slot_present[STS_SKIP_SLOT] = label_p1.skip;
    placed[STS_SKIP_SLOT].labelled = 1'b0;
    for (int s = 0; s < STS_SLOTS; s++) begin
      frame_distance[s] = slot_frame[s] - frame_q;
      in_frame[s] = frame_distance[s] == '0;
      in_next[s] = frame_distance[s] == FRAME_WIDTH'(1);
      placed[s].position = (in_next[s] ? base_q + STS_POSITION_WIDTH'(taps_q) : base_q)
          + STS_POSITION_WIDTH'(slot_tap[s]);
      placed[s].considered = valid_p1 && slot_present[s] && (in_frame[s] || in_next[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      frame_q <= ctl_place_last_frame + FRAME_WIDTH'(GUARD_SYMBOLS + 1 - LEAD_FRAMES);
      base_q  <= STS_POSITION_WIDTH'(cfg.sts_offset) - STS_POSITION_WIDTH'(cfg.p_ref)
          - STS_POSITION_WIDTH'(LEAD_FRAMES) * STS_POSITION_WIDTH'(taps);
    end else if (valid_p1 && |(in_next & slot_present)) begin
      frame_q <= frame_q + 1'b1;
      base_q  <= base_q + STS_POSITION_WIDTH'(taps_q);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p1) begin
      placed_p2 <= placed;
    end
  end

  // Decode pulse and tap, and pick the polarity
  always_comb begin
    slots = '0;
    advance = 1'b0;
    last_seen = 1'b0;
    bit_missing = '0;
    for (int s = 0; s < STS_SLOTS; s++) begin
      slot_pulse[s] = STS_PULSE_WIDTH'(placed_p2[s].position >>> STS_TAP_WIDTH);
      slot_u[s] = placed_p2[s].position[STS_TAP_WIDTH-1:0];
      slot_next[s] = slot_pulse[s] == pulse_next_q;
      slots[s].present = valid_p2 && !done_q && placed_p2[s].considered
          && !placed_p2[s].position[STS_POSITION_WIDTH-1]
          && (placed_p2[s].position < $signed(window_end_q));
      slots[s].first = slot_pulse[s] == '0;
      slots[s].labelled = placed_p2[s].labelled;
      slots[s].negative = slot_next[s] ? bit_q[1] : bit_q[0];
      slots[s].tap = slot_u[s];
      for (int d = 0; d < STS_REF_TAPS; d++) begin
        slots[s].ref_hit[d] = ref_inside_q[d] && (slot_u[s] == ref_tap_q[d]);
      end
      slots[s].block_end = (slot_pulse[s][BLOCK_WIDTH-1:0] == '1) && (slot_u[s] == ref_last_q);
      bit_missing[s] = slots[s].present && !(slot_next[s] ? bit_valid_q[1] : bit_valid_q[0]);
      if (slots[s].present && slot_next[s]) begin
        advance = 1'b1;
      end
      if (valid_p2 && placed_p2[s].considered && (placed_p2[s].position >= $signed(
              window_end_q - 1'b1
          ))) begin
        last_seen = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_acc_slots_p3 <= '0;
      place_acc_done_p3 <= 1'b0;
      done_q <= 1'b0;
    end else if (ctl_place_abort || start) begin
      place_acc_slots_p3 <= '0;
      place_acc_done_p3 <= 1'b0;
      done_q <= 1'b0;
    end else begin
      place_acc_slots_p3 <= slots;
      place_acc_done_p3  <= last_seen && !done_q;
      if (last_seen) begin
        done_q <= 1'b1;
      end
    end
  end

  // Keep the polarities of the current and the next pulse
  // The abort also masks the request combinationally, because active_q falls a
  // clock after it and the receiver no longer owns the keystream in that clock.
  assign place_sts_ready = active_q && !ctl_place_abort && !bit_valid_q[1]
      && (fetched_q < pulses_q);
  assign take = place_sts_ready && sts_place_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_valid_q <= '0;
      bit_q <= '0;
      fetched_q <= '0;
      pulse_next_q <= STS_PULSE_WIDTH'(1);
    end else if (ctl_place_abort || start) begin
      bit_valid_q <= '0;
      fetched_q <= '0;
      pulse_next_q <= STS_PULSE_WIDTH'(1);
    end else begin
      logic [1:0] valid_next;
      logic [1:0] bit_next;
      valid_next = bit_valid_q;
      bit_next   = bit_q;
      if (advance) begin
        valid_next = {1'b0, bit_valid_q[1]};
        bit_next   = {1'b0, bit_q[1]};
        pulse_next_q <= pulse_next_q + 1'b1;
      end
      if (take) begin
        if (!valid_next[0]) begin
          valid_next[0] = 1'b1;
          bit_next[0]   = sts_place_bit;
        end else begin
          valid_next[1] = 1'b1;
          bit_next[1]   = sts_place_bit;
        end
        fetched_q <= fetched_q + 1'b1;
      end
      bit_valid_q <= valid_next;
      bit_q <= bit_next;
    end
  end

  // Start the header two frames ahead of its first sample
  // The header origin moves one frame closer with every frame, so it first
  // falls below three frames ahead exactly when it lies in the frame after
  // next.
  assign header_distance = header_position_q - base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_pending_q <= 1'b0;
      place_hdr_start <= 1'b0;
      place_hdr_last_frame <= '0;
      place_hdr_offset <= '0;
    end else if (ctl_place_abort) begin
      header_pending_q <= 1'b0;
      place_hdr_start  <= 1'b0;
    end else if (start) begin
      header_pending_q <= 1'b1;
      place_hdr_start  <= 1'b0;
    end else begin
      place_hdr_start <= 1'b0;
      if (header_pending_q && active_q && (header_distance < header_span_q)) begin
        header_pending_q <= 1'b0;
        place_hdr_start <= 1'b1;
        place_hdr_last_frame <= frame_q + FRAME_WIDTH'(1) - FRAME_WIDTH'(GUARD_SYMBOLS);
        place_hdr_offset <= OFFSET_WIDTH'(header_distance - (STS_POSITION_WIDTH'({taps_q, 1'b0})))
            - rake_origin_q;
      end
    end
  end

endmodule
