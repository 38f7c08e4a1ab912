// Keystream ownership proof

module mnr_sts_ownership_formal
  import mnr_pkg::*;
  import mnr_aes128_pkg::*;
  import mnr_tx_pkg::*;
#(
    localparam int MODE_WIDTH = 2,
    localparam int DUMP_WORDS_WIDTH = 16,
    localparam int NONCE_WIDTH = AES_BLOCK_WIDTH - COUNTER_WIDTH,
    localparam int PULSE_WIDTH = $clog2(STS_PULSES_MAX + 1)
) (
    input logic                               clk,
    input logic                               rst_n,
    input mnr_cfg_t                           cfg,
    input mnr_cmd_t                           regs_seq_cmd,
    input logic                               time_load,
    input logic           [   TIME_WIDTH-1:0] time_value,
    input logic                               tx_started,
    input logic                               tx_underrun,
    input mnr_rx_event_t                      rx_seq_event,
    input mnr_rx_result_t                     rx_seq_result,
    input logic                               rx_seq_dump_done,
    input logic                               dma_seq_dump_done,
    input logic                               dma_seq_dump_failed,
    input logic                               dma_seq_rx_done,
    input logic                               dma_seq_rx_failed,
    input logic                               dma_seq_error,
    input logic                               dma_seq_timeout,
    input logic                               dma_seq_rx_overrun,
    input logic                               rf_seq_timeout,
    input logic                               rf_seq_timeout_tag,
    input logic                               builder_launch_stop,
    input logic                               shaper_launch_done,
    input aes_key_t                           regs_sts_key,
    input logic           [  NONCE_WIDTH-1:0] regs_sts_nonce,
    input logic           [COUNTER_WIDTH-1:0] regs_sts_counter,
    input logic                               tx_sts_ready,
    input logic                               rx_sts_ready
);

  mnr_seq_state_t seq_regs_state;
  logic seq_regs_busy;
  logic seq_regs_tx_active;
  logic seq_regs_rx_active;
  mnr_events_t seq_regs_events;
  logic [NUM_IRQS-1:0] seq_regs_irq_set;
  logic seq_regs_rx_start;
  logic seq_regs_counter_advance;
  logic [COUNTER_WIDTH-1:0] seq_regs_counter_amount;
  mnr_events_t seq_regs_extra_events;
  logic seq_sts_capture;
  mnr_round_status_t seq_regs_round_status;
  logic seq_regs_round_start;
  logic seq_regs_record_write;
  logic [ROUND_MESSAGE_WIDTH-1:0] seq_regs_record_message;
  mnr_record_t seq_regs_record;
  mnr_tx_arm_t seq_tx_arm;
  logic seq_tx_abort;
  logic seq_rx_enable;
  logic seq_rx_reacquire;
  logic seq_rx_dump_start;
  logic seq_dma_tx_start;
  logic [PAYLOAD_LENGTH_WIDTH-1:0] seq_dma_tx_length;
  logic seq_dma_dump_start;
  logic [DUMP_WORDS_WIDTH-1:0] seq_dma_dump_words;
  logic seq_dma_rx_start;
  logic [PAYLOAD_LENGTH_WIDTH-1:0] seq_dma_rx_length;
  logic [ROUND_OFFSET_WIDTH-1:0] seq_dma_buf_offset;
  logic seq_dma_abort;
  logic seq_rf_request;
  logic [MODE_WIDTH-1:0] seq_rf_mode;
  logic seq_rf_tag;

  logic [TIME_WIDTH-1:0] time_now;
  logic tx_seq_busy;
  logic launch_capture;
  mnr_tx_slot_t launch_slot;
  logic launch_late;
  logic launch_config_error;
  logic [TIME_WIDTH-1:0] launch_timestamp;
  logic sts_owner_valid;
  logic sts_owner_bit;
  logic [PULSE_WIDTH-1:0] sts_owner_pulse;
  logic owner_sts_ready;
  logic sts_tx_valid;
  logic sts_tx_bit;
  logic sts_rx_valid;
  logic sts_rx_bit;
  logic [PULSE_WIDTH-1:0] sts_rx_pulse;
  logic tx_transfer;
  mnr_tx_status_t tx_status;
  logic rx_transfer;
  logic rx_enable_q;
  logic captured_q;
  logic frame_rx_q;
  logic [PULSE_WIDTH-1:0] taken_q;
  logic checking_q;

  mnr_sequencer u_seq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .regs_seq_cmd            (regs_seq_cmd),
      .time_now                (time_now),
      .seq_regs_state          (seq_regs_state),
      .seq_regs_busy           (seq_regs_busy),
      .seq_regs_tx_active      (seq_regs_tx_active),
      .seq_regs_rx_active      (seq_regs_rx_active),
      .seq_regs_events         (seq_regs_events),
      .seq_regs_irq_set        (seq_regs_irq_set),
      .seq_regs_rx_start       (seq_regs_rx_start),
      .seq_regs_counter_advance(seq_regs_counter_advance),
      .seq_regs_counter_amount (seq_regs_counter_amount),
      .seq_regs_extra_events   (seq_regs_extra_events),
      .seq_sts_capture         (seq_sts_capture),
      .seq_regs_round_status   (seq_regs_round_status),
      .seq_regs_round_start    (seq_regs_round_start),
      .seq_regs_record_write   (seq_regs_record_write),
      .seq_regs_record_message (seq_regs_record_message),
      .seq_regs_record         (seq_regs_record),
      .seq_tx_arm              (seq_tx_arm),
      .seq_tx_abort            (seq_tx_abort),
      .tx_seq_status           (tx_status),
      .tx_seq_config_error     (launch_config_error),
      .tx_seq_busy             (tx_seq_busy),
      .seq_rx_enable           (seq_rx_enable),
      .seq_rx_reacquire        (seq_rx_reacquire),
      .seq_rx_dump_start       (seq_rx_dump_start),
      .rx_seq_event            (rx_seq_event),
      .rx_seq_result           (rx_seq_result),
      .rx_seq_dump_done        (rx_seq_dump_done),
      .seq_dma_tx_start        (seq_dma_tx_start),
      .seq_dma_tx_length       (seq_dma_tx_length),
      .seq_dma_dump_start      (seq_dma_dump_start),
      .seq_dma_dump_words      (seq_dma_dump_words),
      .seq_dma_rx_start        (seq_dma_rx_start),
      .seq_dma_rx_length       (seq_dma_rx_length),
      .seq_dma_buf_offset      (seq_dma_buf_offset),
      .seq_dma_abort           (seq_dma_abort),
      .dma_seq_dump_done       (dma_seq_dump_done),
      .dma_seq_dump_failed     (dma_seq_dump_failed),
      .dma_seq_rx_done         (dma_seq_rx_done),
      .dma_seq_rx_failed       (dma_seq_rx_failed),
      .dma_seq_error           (dma_seq_error),
      .dma_seq_timeout         (dma_seq_timeout),
      .dma_seq_rx_overrun      (dma_seq_rx_overrun),
      .seq_rf_request          (seq_rf_request),
      .seq_rf_mode             (seq_rf_mode),
      .seq_rf_tag              (seq_rf_tag),
      .rf_seq_timeout          (rf_seq_timeout),
      .rf_seq_timeout_tag      (rf_seq_timeout_tag)
  );

  // Launch control of the transmitter, which drives tx_seq_busy
  mnr_tx_launch u_launch (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg_code_len             (cfg.code_len),
      .cfg_pre_symbols          (cfg.pre_symbols),
      .cfg_sts_pulses           (cfg.sts_pulses),
      .cfg_tx_ant_delay         (cfg.tx_ant_delay),
      .time_now                 (time_now),
      .seq_tx_arm               (seq_tx_arm),
      .seq_tx_abort             (seq_tx_abort),
      .builder_launch_stop_p1   (builder_launch_stop),
      .shaper_launch_done_q     (shaper_launch_done),
      .launch_builder_capture_p0(launch_capture),
      .launch_builder_slot_p0   (launch_slot),
      .launch_seq_late_q        (launch_late),
      .launch_seq_config_error_q(launch_config_error),
      .launch_seq_timestamp_q   (launch_timestamp),
      .launch_seq_busy_q        (tx_seq_busy)
  );

  mnr_sts_keystream u_keystream (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_sts_key    (regs_sts_key),
      .regs_sts_nonce  (regs_sts_nonce),
      .regs_sts_counter(regs_sts_counter),
      .seq_sts_capture (seq_sts_capture),
      .seq_sts_abort   (1'b0),
      .client_sts_ready(owner_sts_ready),
      .sts_client_valid(sts_owner_valid),
      .sts_client_bit  (sts_owner_bit),
      .sts_client_pulse(sts_owner_pulse)
  );

  mnr_sts_owner u_owner (
      .tx_owner_busy      (tx_seq_busy),
      .seq_owner_rx_enable(seq_rx_enable),
      .sts_owner_valid    (sts_owner_valid),
      .sts_owner_bit      (sts_owner_bit),
      .sts_owner_pulse    (sts_owner_pulse),
      .owner_sts_ready    (owner_sts_ready),
      .tx_sts_ready       (tx_sts_ready),
      .sts_tx_valid       (sts_tx_valid),
      .sts_tx_bit         (sts_tx_bit),
      .rx_sts_ready       (rx_sts_ready),
      .sts_rx_valid       (sts_rx_valid),
      .sts_rx_bit         (sts_rx_bit),
      .sts_rx_pulse       (sts_rx_pulse)
  );

  // Collect the transmitter status as mnr_tx does
  always_comb begin
    tx_status.started = tx_started;
    tx_status.done = shaper_launch_done;
    tx_status.late = launch_late;
    tx_status.underrun = tx_underrun;
    tx_status.timestamp = launch_timestamp;
  end

  // Start in reset
  mnr_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Step the time base, loaded by the host only while idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_now <= '0;
    end else if (time_load) begin
      time_now <= time_value;
    end else begin
      time_now <= time_now + TIME_WIDTH'(UNITS_PER_CLOCK);
    end
  end

  always_comb begin
    if (rst_n && time_load) begin
      assume (seq_regs_state == SEQ_IDLE && regs_seq_cmd == '0);
    end
  end

  // Report done only while the launch drains (LAUNCH_DRAIN), as the shaper does
  always_comb begin
    if (rst_n && shaper_launch_done) begin
      assume (u_launch.state_q == 3'd4);
    end
  end

  // Take no bit in the first clock of a receive
  // The receiver restarts with its enable, and the generator restarts in the same clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_enable_q <= 1'b0;
    end else begin
      rx_enable_q <= seq_rx_enable;
    end
  end

  always_comb begin
    if (rst_n && !rx_enable_q) begin
      assume (!rx_sts_ready);
    end
  end

  // Follow the side and the pulses of the frame in the generator
  assign tx_transfer = sts_tx_valid && tx_sts_ready;
  assign rx_transfer = sts_rx_valid && rx_sts_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
      captured_q <= 1'b0;
      frame_rx_q <= 1'b0;
      taken_q <= '0;
    end else begin
      checking_q <= 1'b1;
      if (seq_sts_capture) begin
        captured_q <= 1'b1;
        frame_rx_q <= !seq_tx_arm.arm;
        taken_q <= '0;
      end else if (tx_transfer || rx_transfer) begin
        taken_q <= taken_q + 1'b1;
      end
    end
  end

  // Give the keystream to one side, and each frame's bits to its own side
  always_comb begin
    if (checking_q) begin
      owners_exclusive : assert (!(tx_seq_busy && seq_rx_enable));
      capture_idle : assert (!seq_sts_capture || !tx_seq_busy);
      if (tx_transfer) begin
        tx_frame_owned : assert (captured_q && !frame_rx_q);
      end
      if (rx_transfer) begin
        rx_frame_owned : assert (captured_q && frame_rx_q);
      end
    end
  end

  // Tie the launch and the generator to the sequencer
  // These only strengthen the induction step and say nothing new.
  always_comb begin
    if (checking_q) begin
      busy_in_transmit :
      assert (!tx_seq_busy || seq_tx_abort || seq_regs_state inside {SEQ_TX_WAIT, SEQ_TX_RUN});
      arm_from_idle : assert (!seq_tx_arm.arm || (!tx_seq_busy && seq_regs_state == SEQ_TX_WAIT));
      capture_at_start :
      assert (seq_sts_capture == (seq_tx_arm.arm || (seq_rx_enable && !rx_enable_q) ||
                                  (seq_rx_enable && rx_enable_q && seq_regs_rx_start)));
      enable_in_receive :
      assert (seq_rx_enable == (seq_regs_state inside {SEQ_RX_PREAMBLE, SEQ_RX_DELIMITER,
                                                       SEQ_RX_HEADER, SEQ_RX_PAYLOAD,
                                                       SEQ_RX_FIRST_PATH}));
      busy_frame : assert (!tx_seq_busy || (captured_q && !frame_rx_q));
      if (seq_rx_enable && rx_enable_q) begin
        enable_frame : assert (captured_q && frame_rx_q);
      end
      pulses_tied : assert (sts_owner_pulse == taken_q);
    end
  end

  // Reach a transfer on each side
  always_comb begin
    if (checking_q) begin
      reach_tx_transfer : cover (tx_transfer);
      reach_rx_transfer : cover (rx_transfer);
    end
  end

endmodule
