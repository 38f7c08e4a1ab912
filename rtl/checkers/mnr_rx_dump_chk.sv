// Estimate dump assertions

module mnr_rx_dump_chk
  import mnr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctl_dump_start,
    input logic ctl_dump_abort,
    input logic dump_ctl_busy,
    input logic dump_ctl_done,
    input logic dump_eng_read_start,
    input logic [NUM_ANTENNAS-1:0] eng_dump_read_valid,
    input logic [NUM_ANTENNAS-1:0][TAP_WIDTH-1:0] eng_dump_read_tap,
    input logic dump_eng_read_ready,
    input logic dump_acc_read_start,
    input logic [NUM_ANTENNAS-1:0] acc_dump_read_valid,
    input logic [NUM_ANTENNAS-1:0][STS_TAP_WIDTH-1:0] acc_dump_read_tap,
    input logic dump_acc_read_ready,
    input logic rx_dma_dump_valid,
    input logic [AXI_DATA_WIDTH-1:0] rx_dma_dump_word,
    input logic dma_rx_dump_ready,
    input logic take,
    input logic [1:0] buffer_valid_q,
    input logic [TAP_WIDTH-1:0] taps_q
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  localparam int SEQUENCE_WORDS = NUM_ANTENNAS * 128;
  localparam int COUNT_WIDTH = 12;

  logic [COUNT_WIDTH-1:0] words_q;

  // Count words handed to the DMA in one dump
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_q <= '0;
    end else if (ctl_dump_start && !dump_ctl_busy) begin
      words_q <= '0;
    end else if (rx_dma_dump_valid && dma_rx_dump_ready) begin
      words_q <= words_q + 1'b1;
    end
  end

  // DMA handshake
  a_word_held_until_taken :
  assert property (rx_dma_dump_valid && !dma_rx_dump_ready && !ctl_dump_abort
      |=> rx_dma_dump_valid && $stable(
      rx_dma_dump_word
  ));

  a_no_word_when_idle :
  assert property (!dump_ctl_busy |-> !rx_dma_dump_valid);

  a_done_after_every_word :
  assert property (dump_ctl_done |-> (words_q == COUNT_WIDTH'(NUM_ANTENNAS * taps_q + SEQUENCE_WORDS))
      && (buffer_valid_q == 2'b00) && !dump_ctl_busy);

  a_done_one_clock :
  assert property (dump_ctl_done |=> !dump_ctl_done);

  // Engine side
  a_ready_needs_both_valid :
  assert property (dump_eng_read_ready |-> (&eng_dump_read_valid));

  a_engines_in_lockstep :
  assert property ((&eng_dump_read_valid) |-> (eng_dump_read_tap[0] == eng_dump_read_tap[NUM_ANTENNAS-1]));

  a_read_start_when_busy :
  assert property (dump_eng_read_start |-> dump_ctl_busy);

  // Sequence estimate side
  a_sequence_ready_needs_both_valid :
  assert property (dump_acc_read_ready |-> (&acc_dump_read_valid));

  a_sequence_in_lockstep :
  assert property ((&acc_dump_read_valid) |-> (acc_dump_read_tap[0] == acc_dump_read_tap[NUM_ANTENNAS-1]));

  a_sequence_start_when_busy :
  assert property (dump_acc_read_start |-> dump_ctl_busy);

  a_one_stream_at_a_time :
  assert property (!(dump_acc_read_ready && dump_eng_read_ready));

  // Output buffer
  a_no_take_when_full :
  assert property (take |-> !buffer_valid_q[1]);

  a_buffer_fills_in_order :
  assert property (buffer_valid_q != 2'b10);

endmodule

bind mnr_rx_dump mnr_rx_dump_chk u_mnr_rx_dump_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctl_dump_start     (ctl_dump_start),
    .ctl_dump_abort     (ctl_dump_abort),
    .dump_ctl_busy      (dump_ctl_busy),
    .dump_ctl_done      (dump_ctl_done),
    .dump_eng_read_start(dump_eng_read_start),
    .eng_dump_read_valid(eng_dump_read_valid),
    .eng_dump_read_tap  (eng_dump_read_tap),
    .dump_eng_read_ready(dump_eng_read_ready),
    .dump_acc_read_start(dump_acc_read_start),
    .acc_dump_read_valid(acc_dump_read_valid),
    .acc_dump_read_tap  (acc_dump_read_tap),
    .dump_acc_read_ready(dump_acc_read_ready),
    .rx_dma_dump_valid  (rx_dma_dump_valid),
    .rx_dma_dump_word   (rx_dma_dump_word),
    .dma_rx_dump_ready  (dma_rx_dump_ready),
    .take               (take),
    .buffer_valid_q     (buffer_valid_q),
    .taps_q             (taps_q)
);
