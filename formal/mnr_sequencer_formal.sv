// Sequencer state bound proof

module mnr_sequencer_formal
  import mnr_pkg::*;
#(
    localparam int MODE_WIDTH = 2,
    localparam int DUMP_WORDS_WIDTH = 16
) (
    input logic                            clk,
    input logic                            rst_n,
    input mnr_cfg_t                        cfg,
    input mnr_cmd_t                        regs_seq_cmd,
    input logic                            time_load,
    input logic           [TIME_WIDTH-1:0] time_value,
    input mnr_tx_status_t                  tx_seq_status,
    input logic                            tx_seq_config_error,
    input logic                            tx_seq_busy,
    input mnr_rx_event_t                   rx_seq_event,
    input mnr_rx_result_t                  rx_seq_result,
    input logic                            rx_seq_dump_done,
    input logic                            dma_seq_dump_done,
    input logic                            dma_seq_dump_failed,
    input logic                            dma_seq_rx_done,
    input logic                            dma_seq_rx_failed,
    input logic                            dma_seq_error,
    input logic                            dma_seq_timeout,
    input logic                            dma_seq_rx_overrun,
    input logic                            rf_seq_timeout,
    input logic                            rf_seq_timeout_tag
);

  localparam int ENTRY_CLOCKS = 3;
  localparam int START_CLOCKS = 3;
  localparam int TX_SLACK_CLOCKS = 64;
  localparam int FIRST_PATH_CLOCKS = 6656;
  localparam int ABORT_STATE_CLOCKS = 32;
  localparam int ABORT_MIN_CLOCKS = 4;
  localparam int ROUND_NEXT_CLOCKS = 3;
  localparam int UNARMED_CLOCKS = 2;
  localparam logic [TIME_WIDTH-1:0] SPAN_LIMIT = TIME_WIDTH'(64'h40_0000_0000);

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
  logic [1:0] started_q;
  logic checking_q;
  mnr_cfg_t cfg_q;
  mnr_seq_state_t previous_state_q;
  logic [7:0] clocks_q;
  logic [7:0] clocks;
  logic entered;
  logic [TIME_WIDTH-1:0] entry_time_q;
  logic [TIME_WIDTH-1:0] entry_time;
  logic [TIME_WIDTH-1:0] decision_time;
  logic [TIME_WIDTH-1:0] enable_time_q;
  logic rx_enable_q;
  logic round_receive_q;
  logic round_receive;
  logic armed_q;
  logic armed;
  logic [TIME_WIDTH-1:0] base;
  longint span;
  logic within_bound;
  logic time_loaded_q;
  logic reacquired_q;
  logic reacquired;
  longint window_units;
  logic [TIME_WIDTH-1:0] enable_base;
  logic [TIME_WIDTH-1:0] enable_time;
  logic [11*TIME_WIDTH-1:0] spans_q;
  logic [TIME_WIDTH-1:0] deadline_base;
  longint deadline_limit;
  logic timed_state;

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
      .tx_seq_status           (tx_seq_status),
      .tx_seq_config_error     (tx_seq_config_error),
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

  // Start in reset
  mnr_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Step the time base, loaded by the host only while idle
  // A load takes a register write, so it never meets a command.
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

  // Hold the configuration, and give no command before the spans are ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      checking_q <= 1'b0;
      cfg_q <= '0;
    end else begin
      started_q <= started_q + 2'(started_q != 2'(START_CLOCKS));
      checking_q <= 1'b1;
      cfg_q <= cfg;
    end
  end

  always_comb begin
    if (rst_n && started_q != '0) begin
      assume (cfg == cfg_q);
    end
    if (rst_n && started_q != 2'(START_CLOCKS)) begin
      assume (regs_seq_cmd == '0);
    end
  end

  // Time each state from its entry
  assign entered = seq_regs_state != previous_state_q;
  assign clocks = entered ? '0 : clocks_q;
  assign entry_time = entered ? time_now : entry_time_q;
  assign decision_time = entry_time - TIME_WIDTH'(UNITS_PER_CLOCK);
  assign armed = !entered && (armed_q || seq_tx_arm.arm);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_state_q <= SEQ_IDLE;
      clocks_q <= '1;
      entry_time_q <= '0;
      armed_q <= 1'b0;
    end else begin
      previous_state_q <= seq_regs_state;
      clocks_q <= clocks + 8'(clocks != '1);
      entry_time_q <= entry_time;
      armed_q <= armed;
    end
  end

  // Keep the receiver enable time and the window of the receive
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_enable_q   <= 1'b0;
      enable_time_q <= '0;
    end else begin
      rx_enable_q   <= seq_rx_enable;
      enable_time_q <= enable_time;
    end
  end

  assign enable_time = seq_rx_enable && !rx_enable_q ? time_now : enable_time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_receive_q <= 1'b0;
    end else begin
      round_receive_q <= round_receive;
    end
  end

  assign round_receive = entered && previous_state_q inside {SEQ_IDLE, SEQ_ROUND_NEXT} &&
      seq_regs_state inside {SEQ_TX_WAIT, SEQ_RX_WAIT, SEQ_RX_PREAMBLE} ?
      previous_state_q == SEQ_ROUND_NEXT && seq_regs_state != SEQ_TX_WAIT : round_receive_q;

  // Bound of the current state, on the spans of the configuration
  // mnr_seq_spans is cut from this proof, and its outputs are held constant.
  // mnr_seq_spans_formal proves them equal to the bounds of the specification.
  always_comb begin
    base = time_now;
    span = '0;
    unique case (seq_regs_state)
      SEQ_TX_WAIT: begin
        base = seq_tx_arm.launch_time;
        span = longint'(UNITS_PER_CLOCK * TX_SLACK_CLOCKS);
      end
      SEQ_TX_RUN: begin
        base = seq_tx_arm.launch_time;
        span = longint'(u_seq.tx_frame_span_q);
      end
      SEQ_RX_WAIT: begin
        base = round_receive ? u_seq.u_timing.deadline_base_q : cfg.rx_time;
        span = 0;
      end
      SEQ_RX_PREAMBLE: begin
        base = enable_time;
        span = longint'(round_receive ? u_seq.round_preamble_span_q : u_seq.preamble_span_q) -
            UNITS_PER_CLOCK;
      end
      SEQ_RX_DELIMITER: begin
        base = decision_time;
        span = longint'(u_seq.delim_span_q);
      end
      SEQ_RX_HEADER: begin
        base = decision_time;
        span = longint'(u_seq.header_span_q);
      end
      SEQ_RX_PAYLOAD: begin
        base = decision_time;
        span = (longint'(seq_dma_rx_length) << 17) + longint'(u_seq.payload_fixed_q);
      end
      SEQ_RX_FIRST_PATH: begin
        base = decision_time;
        span = UNITS_PER_CLOCK * FIRST_PATH_CLOCKS;
      end
      SEQ_DUMP: begin
        base = decision_time;
        span = longint'(u_seq.dump_span_q);
      end
      default: ;
    endcase
  end

  assign within_bound = longint'(time_diff(time_now, base)) < span;

  // Tie the sequencer's deadline and counters to the bookkeeping
  // These only strengthen the induction step and say nothing new.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_loaded_q <= 1'b0;
      reacquired_q  <= 1'b0;
    end else begin
      time_loaded_q <= time_load;
      reacquired_q  <= reacquired;
    end
  end

  assign reacquired = entered ? previous_state_q inside {SEQ_RX_DELIMITER, SEQ_RX_HEADER} &&
      seq_regs_state == SEQ_RX_PREAMBLE : reacquired_q;

  always_comb begin
    window_units = longint'(round_receive ? u_seq.round_window_span_q : u_seq.window_span_q) -
        UNITS_PER_CLOCK;
    enable_base = enable_time - TIME_WIDTH'(UNITS_PER_CLOCK);
    timed_state = 1'b1;
    deadline_base = decision_time;
    deadline_limit = span;
    unique case (seq_regs_state)
      SEQ_TX_WAIT: deadline_base = seq_tx_arm.launch_time;
      SEQ_TX_RUN: deadline_base = seq_tx_arm.launch_time;
      SEQ_RX_WAIT: deadline_base = base;
      SEQ_RX_PREAMBLE: begin
        deadline_base  = reacquired ? enable_time + TIME_WIDTH'(window_units) : enable_base;
        deadline_limit = reacquired ? longint'(u_seq.slack_span_q) : span + UNITS_PER_CLOCK;
      end
      SEQ_RX_DELIMITER, SEQ_RX_HEADER, SEQ_RX_PAYLOAD, SEQ_RX_FIRST_PATH, SEQ_DUMP: ;
      default: timed_state = 1'b0;
    endcase
  end

  // Hold the cut spans
  always_ff @(posedge clk) begin
    spans_q <= {
      u_seq.slack_span_q,
      u_seq.window_span_q,
      u_seq.preamble_span_q,
      u_seq.round_window_span_q,
      u_seq.round_preamble_span_q,
      u_seq.delim_span_q,
      u_seq.header_span_q,
      u_seq.payload_fixed_q,
      u_seq.tx_frame_span_q,
      u_seq.dump_span_q,
      u_seq.reply_offset_q
    };
  end

  always_comb begin
    if (rst_n && started_q != '0) begin
      assume (spans_q == {u_seq.slack_span_q, u_seq.window_span_q, u_seq.preamble_span_q,
                          u_seq.round_window_span_q, u_seq.round_preamble_span_q,
                          u_seq.delim_span_q, u_seq.header_span_q, u_seq.payload_fixed_q,
                          u_seq.tx_frame_span_q, u_seq.dump_span_q, u_seq.reply_offset_q});
    end
  end

  // Keep the relations between the spans that mnr_seq_spans_formal proves
  always_comb begin
    if (rst_n) begin
      assume (u_seq.slack_span_q < SPAN_LIMIT && u_seq.window_span_q < SPAN_LIMIT &&
            u_seq.preamble_span_q < SPAN_LIMIT && u_seq.round_window_span_q < SPAN_LIMIT &&
            u_seq.round_preamble_span_q < SPAN_LIMIT && u_seq.delim_span_q < SPAN_LIMIT &&
            u_seq.header_span_q < SPAN_LIMIT && u_seq.payload_fixed_q < SPAN_LIMIT &&
            u_seq.tx_frame_span_q < SPAN_LIMIT && u_seq.dump_span_q < SPAN_LIMIT);
      assume (u_seq.window_span_q >= TIME_WIDTH'(UNITS_PER_CLOCK) &&
            u_seq.round_window_span_q >= TIME_WIDTH'(UNITS_PER_CLOCK));
      assume (u_seq.preamble_span_q == u_seq.window_span_q + u_seq.slack_span_q &&
            u_seq.round_preamble_span_q == u_seq.round_window_span_q + u_seq.slack_span_q);
    end
  end

  always_comb begin
    if (checking_q) begin
      state_valid : assert (seq_regs_state <= SEQ_ROUND_NEXT);
      round_window_tied : assert (u_seq.round_window == round_receive);
      arm_pending_tied : assert (u_seq.arm_pending_q == (seq_regs_state == SEQ_TX_WAIT && entered));
      clocks_counted : assert (clocks_q != '0);
      arm_clock : assert (seq_tx_arm.arm == (seq_regs_state == SEQ_TX_WAIT && clocks == 8'd1));
      if (seq_regs_state == SEQ_TX_WAIT && clocks >= 8'd2) begin
        armed_kept : assert (armed_q);
      end
      loaded_tied : assert (!u_seq.u_timing.deadline_loaded_q || entered || seq_tx_arm.arm);
      if (!u_seq.u_timing.deadline_loaded_q && !time_loaded_q) begin
        near_tied :
        assert (u_seq.u_timing.deadline_near_q == (time_diff(
            time_now - TIME_WIDTH'(UNITS_PER_CLOCK), u_seq.u_timing.deadline_base_q
        ) >= u_seq.u_timing.deadline_limit_q));
      end
      if (timed_state && !(seq_regs_state == SEQ_TX_WAIT && !armed) && !(entered && !u_seq.u_timing.deadline_loaded_q)) begin
        deadline_base_tied : assert (u_seq.u_timing.deadline_base_q == deadline_base);
        deadline_limit_tied :
        assert (u_seq.u_timing.deadline_limit_q == TIME_WIDTH'(deadline_limit - 2 * UNITS_PER_CLOCK));
      end
      if (seq_regs_state inside {SEQ_RX_PREAMBLE, SEQ_RX_DELIMITER, SEQ_RX_HEADER, SEQ_RX_PAYLOAD,
                                 SEQ_RX_FIRST_PATH, SEQ_DUMP}) begin
        window_end_tied : assert (u_seq.window_end_q == enable_time + TIME_WIDTH'(window_units));
      end
      if (seq_regs_state == SEQ_ROUND_NEXT) begin
        step_tied : assert (u_seq.u_round.step_q == 2'(clocks));
      end
      if (seq_regs_state == SEQ_ABORT) begin
        abort_count_tied : assert (u_seq.abort_count_q == 6'(clocks));
      end
      enable_tied :
      assert (seq_rx_enable == (seq_regs_state inside {SEQ_RX_PREAMBLE, SEQ_RX_DELIMITER,
                                                              SEQ_RX_HEADER, SEQ_RX_PAYLOAD,
                                                              SEQ_RX_FIRST_PATH}));
      previous_enable_tied :
      assert (rx_enable_q == (previous_state_q inside {SEQ_RX_PREAMBLE,
          SEQ_RX_DELIMITER, SEQ_RX_HEADER, SEQ_RX_PAYLOAD, SEQ_RX_FIRST_PATH}));
      state_tied : assert (previous_state_q == u_seq.state_q || entered);
    end
  end

  // Leave every timed state by its bound
  always_comb begin
    if (checking_q) begin
      if (seq_regs_state == SEQ_TX_WAIT && clocks >= 8'(UNARMED_CLOCKS)) begin
        tx_wait_armed : assert (armed);
      end
      if (seq_regs_state == SEQ_TX_WAIT && armed && clocks >= 8'(ENTRY_CLOCKS)) begin
        tx_wait_bound : assert (within_bound);
      end
      if (seq_regs_state == SEQ_TX_RUN && clocks >= 8'(ENTRY_CLOCKS)) begin
        tx_run_bound : assert (within_bound);
      end
      if (seq_regs_state == SEQ_RX_WAIT && clocks >= 8'(ENTRY_CLOCKS)) begin
        rx_wait_bound : assert (within_bound);
      end
      if (seq_regs_state == SEQ_RX_PREAMBLE && clocks >= 8'(ENTRY_CLOCKS)) begin
        rx_preamble_bound : assert (within_bound);
      end
      if (seq_regs_state == SEQ_RX_DELIMITER && clocks >= 8'(ENTRY_CLOCKS)) begin
        rx_delimiter_bound : assert (within_bound);
      end
      if (seq_regs_state == SEQ_RX_HEADER && clocks >= 8'(ENTRY_CLOCKS)) begin
        rx_header_bound : assert (within_bound);
      end
      if (seq_regs_state == SEQ_RX_PAYLOAD && clocks >= 8'(ENTRY_CLOCKS)) begin
        rx_payload_bound : assert (within_bound);
      end
      if (seq_regs_state == SEQ_RX_FIRST_PATH && clocks >= 8'(ENTRY_CLOCKS)) begin
        rx_first_path_bound : assert (within_bound);
      end
      if (seq_regs_state == SEQ_DUMP && clocks >= 8'(ENTRY_CLOCKS)) begin
        dump_bound : assert (within_bound);
      end
    end
  end

  // Leave the clock-timed states
  always_comb begin
    if (checking_q) begin
      if (seq_regs_state == SEQ_ROUND_NEXT) begin
        round_next_bound : assert (clocks < 8'(ROUND_NEXT_CLOCKS));
      end
      if (seq_regs_state == SEQ_ABORT) begin
        abort_bound : assert (clocks < 8'(ABORT_STATE_CLOCKS));
      end
      if (previous_state_q == SEQ_ABORT && entered) begin
        abort_minimum : assert (clocks_q >= 8'(ABORT_MIN_CLOCKS - 1));
      end
    end
  end

  // Reach the exits of every state
  always_comb begin
    if (checking_q) begin
      reach_busy : cover (seq_regs_busy);
      reach_started : cover (1'b1);
      reach_tx_run : cover (previous_state_q == SEQ_TX_WAIT && seq_regs_state == SEQ_TX_RUN);
      reach_tx_run_timeout : cover (previous_state_q == SEQ_TX_RUN && seq_regs_events.tx_underrun);
      reach_reacquire :
      cover (previous_state_q == SEQ_RX_DELIMITER && seq_regs_state == SEQ_RX_PREAMBLE);
      reach_header_reacquire :
      cover (previous_state_q == SEQ_RX_HEADER && seq_regs_state == SEQ_RX_PREAMBLE);
      reach_payload : cover (previous_state_q == SEQ_RX_HEADER && seq_regs_state == SEQ_RX_PAYLOAD);
      reach_dump : cover (previous_state_q == SEQ_RX_FIRST_PATH && seq_regs_state == SEQ_DUMP);
      reach_round_receive :
      cover (previous_state_q == SEQ_ROUND_NEXT && seq_regs_state == SEQ_RX_WAIT);
      reach_abort_idle : cover (previous_state_q == SEQ_ABORT && seq_regs_state == SEQ_IDLE);
    end
  end

endmodule
