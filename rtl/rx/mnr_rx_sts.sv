// Sequence estimate accumulator

module mnr_rx_sts
  import mnr_pkg::*;
  import mnr_rx_sts_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_acc_start,
    input logic ctl_acc_abort,

    input mnr_lanes_t front_acc_lanes_p0,
    input sts_slots_t place_acc_slots_p3,
    input logic       place_acc_done_p3,

    output mnr_sts_ref_t acc_trk_ref_p5,
    output logic         acc_chk_done_p6,

    input  logic                          ctl_acc_read_start,
    output logic                          acc_read_valid,
    output logic      [STS_TAP_WIDTH-1:0] acc_read_tap,
    output mnr_iq23_t                     acc_read_word,
    input  logic                          rd_acc_ready
);

  localparam int CONTRIBUTION_WIDTH = SAMPLE_WIDTH + 1;

  typedef struct packed {
    sts_op_t op;
    logic [STS_TAP_WIDTH-1:0] tap;
    logic signed [CONTRIBUTION_WIDTH-1:0] i;
    logic signed [CONTRIBUTION_WIDTH-1:0] q;
    logic [STS_REF_TAPS-1:0] ref_hit;
  } work_t;

  mnr_lanes_t lanes_p1;
  mnr_lanes_t lanes_p2;
  mnr_lanes_t lanes_p3;
  work_t work_p3[STS_SLOTS];
  work_t work_p4[STS_SLOTS];
  logic block_end_p3;
  logic block_end_p4;
  logic done_p4;
  logic done_p5;
  logic [STS_SLOTS-1:0] write_p5;
  logic [STS_TAP_WIDTH-1:0] write_tap_p5[STS_SLOTS];
  mnr_iq23_t write_word_p5[STS_SLOTS];
  mnr_iq23_t word_p4[STS_SLOTS];
  mnr_iq23_t sum_p4[STS_SLOTS];
  mnr_iq23_t ref_q[STS_REF_TAPS];
  mnr_iq23_t ref_next[STS_REF_TAPS];
  logic busy;

  logic [STS_BANKS-1:0] bank_read_enable;
  logic [STS_BANKS-1:0][STS_ROW_WIDTH-1:0] bank_read_row;
  logic [STS_BANKS-1:0][STS_WORD_WIDTH-1:0] bank_read_data;
  logic [STS_BANKS-1:0] bank_write_enable;
  logic [STS_BANKS-1:0][STS_ROW_WIDTH-1:0] bank_write_row;
  logic [STS_BANKS-1:0][STS_WORD_WIDTH-1:0] bank_write_data;

  logic read_active;
  logic read_enable;
  logic [STS_TAP_WIDTH-1:0] read_tap;
  logic [STS_WORD_WIDTH-1:0] read_word;
  logic read_pending_q;
  logic read_start;

  // Delay the samples to the placed slots
  always_ff @(posedge clk) begin
    lanes_p1 <= front_acc_lanes_p0;
    lanes_p2 <= lanes_p1;
    lanes_p3 <= lanes_p2;
  end

  // Choose the work of each slot
  // The first pulse writes, and in it an unusable sample or a skipped tap
  // writes zero, so nothing of an earlier frame survives.
  always_comb begin
    for (int s = 0; s < STS_SLOTS; s++) begin
      logic usable;
      logic signed [CONTRIBUTION_WIDTH-1:0] sample_i;
      logic signed [CONTRIBUTION_WIDTH-1:0] sample_q;
      usable   = place_acc_slots_p3[s].present && place_acc_slots_p3[s].labelled;
      sample_i = '0;
      sample_q = '0;
      if (s < NUM_LANES) begin
        usable   = usable && lanes_p3.valid[s];
        sample_i = CONTRIBUTION_WIDTH'(lanes_p3.sample[s].i);
        sample_q = CONTRIBUTION_WIDTH'(lanes_p3.sample[s].q);
      end
      if (usable) begin
        work_p3[s].op = place_acc_slots_p3[s].first ? STS_OP_WRITE : STS_OP_ADD;
      end else if (place_acc_slots_p3[s].present && place_acc_slots_p3[s].first) begin
        work_p3[s].op = STS_OP_ZERO;
      end else begin
        work_p3[s].op = STS_OP_NONE;
      end
      work_p3[s].tap = place_acc_slots_p3[s].tap;
      work_p3[s].i = place_acc_slots_p3[s].negative ? -sample_i : sample_i;
      work_p3[s].q = place_acc_slots_p3[s].negative ? -sample_q : sample_q;
      work_p3[s].ref_hit = usable ? place_acc_slots_p3[s].ref_hit : '0;
    end
  end

  always_comb begin
    block_end_p3 = 1'b0;
    for (int s = 0; s < STS_SLOTS; s++) begin
      if (place_acc_slots_p3[s].present && place_acc_slots_p3[s].block_end) begin
        block_end_p3 = 1'b1;
      end
    end
  end

  // Read the words to add to
  always_comb begin
    bank_read_enable = '0;
    bank_read_row = '0;
    for (int s = 0; s < STS_SLOTS; s++) begin
      if (work_p3[s].op == STS_OP_ADD) begin
        bank_read_enable[work_p3[s].tap[STS_BANK_WIDTH-1:0]] = 1'b1;
        bank_read_row[work_p3[s].tap[STS_BANK_WIDTH-1:0]] = work_p3[s].tap[STS_TAP_WIDTH-1:STS_BANK_WIDTH];
      end
    end
    if (read_enable) begin
      bank_read_enable[read_tap[STS_BANK_WIDTH-1:0]] = 1'b1;
      bank_read_row[read_tap[STS_BANK_WIDTH-1:0]] = read_tap[STS_TAP_WIDTH-1:STS_BANK_WIDTH];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STS_SLOTS; s++) begin
        work_p4[s] <= '{op: STS_OP_NONE, default: '0};
      end
      block_end_p4 <= 1'b0;
      done_p4 <= 1'b0;
    end else if (ctl_acc_abort) begin
      for (int s = 0; s < STS_SLOTS; s++) begin
        work_p4[s].op <= STS_OP_NONE;
      end
      block_end_p4 <= 1'b0;
      done_p4 <= 1'b0;
    end else begin
      for (int s = 0; s < STS_SLOTS; s++) begin
        work_p4[s] <= work_p3[s];
      end
      block_end_p4 <= block_end_p3;
      done_p4 <= place_acc_done_p3;
    end
  end

  // Add the polarity-weighted samples
  always_comb begin
    for (int s = 0; s < STS_SLOTS; s++) begin
      word_p4[s] = mnr_iq23_t'(bank_read_data[work_p4[s].tap[STS_BANK_WIDTH-1:0]]);
      sum_p4[s]  = '0;
      unique case (work_p4[s].op)
        STS_OP_ADD: begin
          sum_p4[s].i = word_p4[s].i + STS_EST_WIDTH'(work_p4[s].i);
          sum_p4[s].q = word_p4[s].q + STS_EST_WIDTH'(work_p4[s].q);
        end
        STS_OP_WRITE: begin
          sum_p4[s].i = STS_EST_WIDTH'(work_p4[s].i);
          sum_p4[s].q = STS_EST_WIDTH'(work_p4[s].q);
        end
        default: sum_p4[s] = '0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_p5 <= '0;
      done_p5 <= 1'b0;
      acc_chk_done_p6 <= 1'b0;
    end else if (ctl_acc_abort) begin
      write_p5 <= '0;
      done_p5 <= 1'b0;
      acc_chk_done_p6 <= 1'b0;
    end else begin
      for (int s = 0; s < STS_SLOTS; s++) begin
        write_p5[s] <= work_p4[s].op != STS_OP_NONE;
      end
      done_p5 <= done_p4;
      acc_chk_done_p6 <= done_p5;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < STS_SLOTS; s++) begin
      write_tap_p5[s]  <= work_p4[s].tap;
      write_word_p5[s] <= sum_p4[s];
    end
  end

  // Write back
  always_comb begin
    bank_write_enable = '0;
    bank_write_row = '0;
    bank_write_data = '0;
    for (int s = 0; s < STS_SLOTS; s++) begin
      if (write_p5[s]) begin
        bank_write_enable[write_tap_p5[s][STS_BANK_WIDTH-1:0]] = 1'b1;
        bank_write_row[write_tap_p5[s][STS_BANK_WIDTH-1:0]] =
            write_tap_p5[s][STS_TAP_WIDTH-1:STS_BANK_WIDTH];
        bank_write_data[write_tap_p5[s][STS_BANK_WIDTH-1:0]] = write_word_p5[s];
      end
    end
  end

  for (genvar b = 0; b < STS_BANKS; b++) begin : g_bank
    mnr_ram_1r1w #(
        .DEPTH(STS_BANK_DEPTH),
        .WIDTH(STS_WORD_WIDTH)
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

  // Sum the reference taps of each AES block for the tracking loops
  always_comb begin
    for (int d = 0; d < STS_REF_TAPS; d++) begin
      ref_next[d] = ref_q[d];
      for (int s = 0; s < STS_SLOTS; s++) begin
        if (work_p4[s].ref_hit[d]) begin
          ref_next[d].i = ref_q[d].i + STS_EST_WIDTH'(work_p4[s].i);
          ref_next[d].q = ref_q[d].q + STS_EST_WIDTH'(work_p4[s].q);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < STS_REF_TAPS; d++) ref_q[d] <= '0;
      acc_trk_ref_p5 <= '0;
    end else if (ctl_acc_start || ctl_acc_abort) begin
      for (int d = 0; d < STS_REF_TAPS; d++) ref_q[d] <= '0;
      acc_trk_ref_p5.valid <= 1'b0;
    end else begin
      acc_trk_ref_p5.valid <= block_end_p4;
      if (block_end_p4) begin
        for (int d = 0; d < STS_REF_TAPS; d++) begin
          acc_trk_ref_p5.y[d] <= ref_next[d];
          ref_q[d] <= '0;
        end
      end else begin
        for (int d = 0; d < STS_REF_TAPS; d++) ref_q[d] <= ref_next[d];
      end
    end
  end

  // Stream the estimate once no sample is in flight
  always_comb begin
    busy = 1'b0;
    for (int s = 0; s < STS_SLOTS; s++) begin
      busy = busy || place_acc_slots_p3[s].present || (work_p4[s].op != STS_OP_NONE) || write_p5[s];
    end
  end

  assign read_start = read_pending_q && !read_active && !busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else if (ctl_acc_abort || ctl_acc_start) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= (read_pending_q || ctl_acc_read_start) && !read_start;
    end
  end

  mnr_rx_engine_read #(
      .READ_TAP_WIDTH  (STS_TAP_WIDTH),
      .READ_COUNT_WIDTH(STS_TAP_WIDTH + 1),
      .READ_BANKS      (STS_BANKS),
      .READ_WORD_WIDTH (STS_WORD_WIDTH)
  ) u_read (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_read_taps     ((STS_TAP_WIDTH + 1)'(STS_TAPS)),
      .engine_read_start (read_start),
      .engine_read_stop  (ctl_acc_abort || ctl_acc_start),
      .engine_read_hold  (busy),
      .read_engine_active(read_active),
      .read_ram_enable   (read_enable),
      .read_ram_tap      (read_tap),
      .ram_read_data     (bank_read_data),
      .eng_read_valid    (acc_read_valid),
      .eng_read_tap      (acc_read_tap),
      .eng_read_word     (read_word),
      .rd_eng_ready      (rd_acc_ready)
  );

  assign acc_read_word = mnr_iq23_t'(read_word);

endmodule
