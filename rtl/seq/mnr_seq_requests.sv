// Sequencer request and event flops

module mnr_seq_requests
  import mnr_pkg::*;
#(
    localparam int MODE_WIDTH = 2,
    localparam int MESSAGE_COUNT_WIDTH = ROUND_MESSAGE_WIDTH + 1
) (
    input logic clk,
    input logic rst_n,

    // Sequencer decisions of the current clock
    input logic                                   seq_requests_arm,
    input logic                                   seq_requests_abort,
    input logic                                   seq_requests_abort_done,
    input logic                                   seq_requests_fail,
    input logic                                   seq_requests_end,
    input logic                                   seq_requests_round_end,
    input logic                                   seq_requests_tx_op,
    input logic                                   seq_requests_rx_op,
    input logic                                   seq_requests_dumping,
    input logic                                   seq_requests_start_tx,
    input logic                                   seq_requests_start_rx,
    input logic                                   seq_requests_enable_rx,
    input logic                                   seq_requests_rx_payload,
    input logic                                   seq_requests_dump,
    input logic                                   seq_requests_reacquire,
    input logic                                   seq_requests_restart_rx,
    input logic                                   seq_requests_sequence_frame,
    input mnr_events_t                            seq_requests_events,
    input mnr_events_t                            seq_requests_extra_events,
    input logic                                   round_requests_active,
    input logic        [ MESSAGE_COUNT_WIDTH-1:0] round_requests_messages_left,
    input logic        [          TIME_WIDTH-1:0] timing_requests_launch,
    input logic        [PAYLOAD_LENGTH_WIDTH-1:0] cfg_requests_tx_length,
    input logic        [PAYLOAD_LENGTH_WIDTH-1:0] rx_requests_rx_length,

    // Registered requests
    output mnr_tx_arm_t                            requests_tx_arm,
    output logic                                   requests_tx_abort,
    output logic                                   requests_rx_enable,
    output logic                                   requests_rx_reacquire,
    output logic                                   requests_rx_dump_start,
    output logic                                   requests_dma_tx_start,
    output logic        [PAYLOAD_LENGTH_WIDTH-1:0] requests_dma_tx_length,
    output logic                                   requests_dma_dump_start,
    output logic                                   requests_dma_rx_start,
    output logic        [PAYLOAD_LENGTH_WIDTH-1:0] requests_dma_rx_length,
    output logic                                   requests_dma_abort,
    output logic                                   requests_rf_request,
    output logic        [          MODE_WIDTH-1:0] requests_rf_mode,
    output mnr_events_t                            requests_regs_events,
    output mnr_events_t                            requests_regs_extra_events,
    output logic        [            NUM_IRQS-1:0] requests_regs_irq_set,
    output logic                                   requests_regs_rx_start,
    output logic                                   requests_regs_counter_advance,
    output logic        [       COUNTER_WIDTH-1:0] requests_regs_counter_amount,
    output logic                                   requests_sts_capture
);

  localparam logic [MODE_WIDTH-1:0] RF_OFF = 2'd0;
  localparam logic [MODE_WIDTH-1:0] RF_RECEIVE = 2'd1;
  localparam logic [MODE_WIDTH-1:0] RF_TRANSMIT = 2'd2;
  localparam int MESSAGE_BLOCK_SHIFT = 5;

  mnr_tx_arm_t                            tx_arm_q;
  logic                                   tx_abort_q;
  logic                                   rx_enable_q;
  logic                                   rx_reacquire_q;
  logic                                   rx_dump_start_q;
  logic                                   dma_tx_start_q;
  logic                                   dma_dump_start_q;
  logic                                   dma_rx_start_q;
  logic                                   dma_abort_q;
  logic                                   rf_request_q;
  logic        [          MODE_WIDTH-1:0] rf_mode_q;
  mnr_events_t                            events_q;
  mnr_events_t                            extra_events_q;
  logic        [            NUM_IRQS-1:0] irq_set_q;
  logic                                   rx_start_q;
  logic                                   advance_q;
  logic        [       COUNTER_WIDTH-1:0] advance_amount_q;
  logic                                   capture_q;
  logic        [PAYLOAD_LENGTH_WIDTH-1:0] tx_length_q;
  logic        [PAYLOAD_LENGTH_WIDTH-1:0] rx_length_q;

  // Payload lengths for the DMA
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_length_q <= '0;
    end else if (seq_requests_start_tx) begin
      tx_length_q <= cfg_requests_tx_length;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_length_q <= '0;
    end else if (seq_requests_rx_payload) begin
      rx_length_q <= rx_requests_rx_length;
    end
  end

  // Transmitter and DMA requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_arm_q.arm <= 1'b0;
      tx_abort_q <= 1'b0;
      dma_tx_start_q <= 1'b0;
      dma_rx_start_q <= 1'b0;
      dma_dump_start_q <= 1'b0;
      rx_dump_start_q <= 1'b0;
      dma_abort_q <= 1'b0;
      rx_reacquire_q <= 1'b0;
      capture_q <= 1'b0;
    end else begin
      tx_arm_q.arm <= seq_requests_arm;
      tx_abort_q <= seq_requests_abort || (seq_requests_fail && seq_requests_tx_op);
      dma_tx_start_q <= seq_requests_arm;
      dma_rx_start_q <= seq_requests_rx_payload;
      dma_dump_start_q <= seq_requests_dump;
      rx_dump_start_q <= seq_requests_dump;
      dma_abort_q <= seq_requests_abort || seq_requests_fail;
      rx_reacquire_q <= seq_requests_reacquire;
      // Capture again on a restart, so the next frame's keystream starts at C0
      capture_q <= seq_requests_arm || seq_requests_enable_rx || seq_requests_restart_rx;
    end
  end

  assign tx_arm_q.launch_time = timing_requests_launch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_enable_q <= 1'b0;
    end else if (seq_requests_enable_rx || seq_requests_end || seq_requests_abort || seq_requests_dump) begin
      rx_enable_q <= seq_requests_enable_rx;
    end
  end

  // Radio mode follows the operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_request_q <= 1'b0;
      rf_mode_q    <= RF_OFF;
    end else begin
      rf_request_q <= seq_requests_arm || seq_requests_enable_rx || seq_requests_end || seq_requests_abort || seq_requests_dump;
      if (seq_requests_arm || seq_requests_enable_rx || seq_requests_end || seq_requests_abort || seq_requests_dump) begin
        rf_mode_q <= seq_requests_arm ? RF_TRANSMIT : seq_requests_enable_rx ? RF_RECEIVE : RF_OFF;
      end
    end
  end

  // Events, interrupts and register updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q         <= '0;
      extra_events_q   <= '0;
      irq_set_q        <= '0;
      rx_start_q       <= 1'b0;
      advance_q        <= 1'b0;
      advance_amount_q <= '0;
    end else begin
      events_q <= seq_requests_events;
      extra_events_q <= seq_requests_extra_events;
      irq_set_q <= '0;
      irq_set_q[IRQ_TX_DONE] <= seq_requests_end && seq_requests_tx_op && !round_requests_active;
      irq_set_q[IRQ_RX_DONE] <= seq_requests_end && seq_requests_rx_op && !round_requests_active;
      irq_set_q[IRQ_DUMP_DONE] <= seq_requests_end && !seq_requests_fail && seq_requests_dumping;
      irq_set_q[IRQ_ABORT_DONE] <= seq_requests_abort_done;
      irq_set_q[IRQ_ROUND_DONE] <= seq_requests_round_end && !seq_requests_abort;
      rx_start_q <= seq_requests_start_rx || seq_requests_restart_rx;

      // Advance every single operation, started or not
      // An unarmed transmit ends in its arming clock, so its advance meets the
      // key store in the clock its capture would have taken. A commit in that
      // clock wins there, and an earlier commit must not drop the advance.
      advance_q <= seq_requests_sequence_frame && (seq_requests_end || seq_requests_abort);
      advance_amount_q <= COUNTER_WIDTH'(STS_BLOCKS_PER_MESSAGE);
      if (seq_requests_round_end) begin
        advance_amount_q <= COUNTER_WIDTH'(round_requests_messages_left) << MESSAGE_BLOCK_SHIFT;
      end
    end
  end

  assign requests_tx_arm = tx_arm_q;
  assign requests_tx_abort = tx_abort_q;
  assign requests_rx_enable = rx_enable_q;
  assign requests_rx_reacquire = rx_reacquire_q;
  assign requests_rx_dump_start = rx_dump_start_q;
  assign requests_dma_tx_start = dma_tx_start_q;
  assign requests_dma_tx_length = tx_length_q;
  assign requests_dma_dump_start = dma_dump_start_q;
  assign requests_dma_rx_start = dma_rx_start_q;
  assign requests_dma_rx_length = rx_length_q;
  assign requests_dma_abort = dma_abort_q;
  assign requests_rf_request = rf_request_q;
  assign requests_rf_mode = rf_mode_q;
  assign requests_regs_events = events_q;
  assign requests_regs_extra_events = extra_events_q;
  assign requests_regs_irq_set = irq_set_q;
  assign requests_regs_rx_start = rx_start_q;
  assign requests_regs_counter_advance = advance_q;
  assign requests_regs_counter_amount = advance_amount_q;
  assign requests_sts_capture = capture_q;

endmodule
