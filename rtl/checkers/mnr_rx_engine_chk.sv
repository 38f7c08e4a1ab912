// Accumulation engine assertions

module mnr_rx_engine_chk
  import mnr_pkg::*;
  import mnr_rx_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [TAP_WIDTH-1:0] taps_q,
    input logic [NUM_LANES:0] start_p1,
    input logic [NUM_LANES:0][TAP_WIDTH-1:0] tap_p1,
    input logic [NUM_LANES:0][2:0] op_wanted,
    input logic [NUM_LANES:0][2:0] op_p1,
    input logic [NUM_LANES:0][TAP_WIDTH-1:0] tap_p5,
    input logic [NUM_LANES:0][2:0] op_p5,
    input logic read_active,
    input logic read_hold,
    input logic read_pending_q,
    input logic read_enable,
    input logic [BANK_WIDTH-1:0] read_bank,
    input logic [NUM_LANES:0] start_p5,
    input logic record_emit,
    input logic eng_read_valid,
    input logic [TAP_WIDTH-1:0] eng_read_tap,
    input logic [ENGINE_WORD_WIDTH-1:0] eng_read_word,
    input logic rd_eng_ready
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  localparam int SLOTS = NUM_LANES + 1;

  logic [TAP_WIDTH-1:0] next_read_tap_q;
  logic started_q;

  // Frame starts
  a_one_start_per_clock :
  assert property ($onehot0(start_p1));

  // Bank use
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    for (genvar t = s + 1; t < SLOTS; t++) begin : g_other
      a_distinct_read_banks :
      assert property ((engine_op_t'(op_p1[s]) != OP_NONE && engine_op_t'(op_p1[t]) != OP_NONE)
          |-> (tap_p1[s][BANK_WIDTH-1:0] != tap_p1[t][BANK_WIDTH-1:0]));

      a_distinct_write_banks :
      assert property ((needs_write(
          engine_op_t'(op_p5[s])
      ) && needs_write(
          engine_op_t'(op_p5[t])
      )) |-> (tap_p5[s][BANK_WIDTH-1:0] != tap_p5[t][BANK_WIDTH-1:0]));
    end

    a_tap_in_frame :
    assert property ((engine_op_t'(op_p1[s]) != OP_NONE) |-> (tap_p1[s] < taps_q));

    a_no_work_during_read :
    assert property ((read_active && read_hold) |-> (engine_op_t'(op_wanted[s]) == OP_NONE));

    a_stream_read_alone :
    assert property ((read_enable && needs_read(
        engine_op_t'(op_p1[s])
    )) |-> (tap_p1[s][BANK_WIDTH-1:0] != read_bank));
  end

  // Read stream only in ENGINE_READ
  a_read_ends_outside_read :
  assert property (!read_hold |=> (!read_active && !eng_read_valid && !read_pending_q));

  a_no_stream_read_outside_read :
  assert property (!read_hold |-> !read_enable);

  // One record per frame
  // A frame start in the clock of a record may come before or after it, so
  // the check only asks for a start since the previous record.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b1;
    end else if (start_p5 != '0) begin
      started_q <= 1'b1;
    end else if (record_emit) begin
      started_q <= 1'b0;
    end
  end

  a_record_once_per_frame :
  assert property (record_emit |-> (started_q || start_p5 != '0));

  // Read port handshake
  a_read_valid_held :
  assert property ((eng_read_valid && !rd_eng_ready && read_hold) |=> eng_read_valid);

  a_read_payload_stable :
  assert property ((eng_read_valid && !rd_eng_ready && read_hold) |=> ($stable(
      eng_read_tap
  ) && $stable(
      eng_read_word
  )));

  // Read taps in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_read_tap_q <= '0;
    end else if (!read_hold) begin
      next_read_tap_q <= '0;
    end else if (eng_read_valid && rd_eng_ready) begin
      next_read_tap_q <= (eng_read_tap == taps_q - 1'b1) ? '0 : eng_read_tap + 1'b1;
    end
  end

  a_read_in_tap_order :
  assert property (eng_read_valid |-> (eng_read_tap == next_read_tap_q));

  a_read_only_when_active :
  assert property (eng_read_valid |-> read_active);

  // Gather zero writes over the slots
  logic zero_write;

  always_comb begin
    zero_write = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      zero_write = zero_write || engine_op_t'(op_p1[slot]) == OP_ZERO;
    end
  end

  // Cover the zero write of a tap skipped in a writing frame
  c_skip_zero_write :
  cover property (zero_write);

endmodule

bind mnr_rx_engine mnr_rx_engine_chk u_mnr_rx_engine_chk (
    .clk(clk),
    .rst_n(rst_n),
    .taps_q(taps_q),
    .start_p1({
      position_p1[3].start, position_p1[2].start, position_p1[1].start, position_p1[0].start
    }),
    .tap_p1({position_p1[3].tap, position_p1[2].tap, position_p1[1].tap, position_p1[0].tap}),
    .op_wanted({op_wanted[3], op_wanted[2], op_wanted[1], op_wanted[0]}),
    .op_p1({op_p1[3], op_p1[2], op_p1[1], op_p1[0]}),
    .tap_p5({work_p5[3].tap, work_p5[2].tap, work_p5[1].tap, work_p5[0].tap}),
    .op_p5({work_p5[3].op, work_p5[2].op, work_p5[1].op, work_p5[0].op}),
    .read_active(read_active),
    .read_hold(read_hold),
    .read_pending_q(read_pending_q),
    .read_enable(read_enable),
    .read_bank(read_tap[BANK_WIDTH-1:0]),
    .start_p5({work_p5[3].start, work_p5[2].start, work_p5[1].start, work_p5[0].start}),
    .record_emit(record_emit),
    .eng_read_valid(eng_read_valid),
    .eng_read_tap(eng_read_tap),
    .eng_read_word(eng_read_word),
    .rd_eng_ready(rd_eng_ready)
);
