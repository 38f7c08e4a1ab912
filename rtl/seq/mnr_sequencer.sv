// Ranging sequencer

module mnr_sequencer
  import mnr_pkg::*;
#(
    localparam int MODE_WIDTH = 2,
    localparam int DUMP_WORDS_WIDTH = 16
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the operation, timing and length fields are read here.
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    // verilator lint_off UNUSEDSIGNAL
    // COUNTER_CLEAR and KEY_COMMIT act inside the register file.
    input mnr_cmd_t regs_seq_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input logic [TIME_WIDTH-1:0] time_now,

    // Register file
    output mnr_seq_state_t                     seq_regs_state,
    output logic                               seq_regs_busy,
    output logic                               seq_regs_tx_active,
    output logic                               seq_regs_rx_active,
    output mnr_events_t                        seq_regs_events,
    output logic           [     NUM_IRQS-1:0] seq_regs_irq_set,
    output logic                               seq_regs_rx_start,
    output logic                               seq_regs_counter_advance,
    output logic           [COUNTER_WIDTH-1:0] seq_regs_counter_amount,
    output mnr_events_t                        seq_regs_extra_events,
    output logic                               seq_sts_capture,

    // Ranging round status and records
    output mnr_round_status_t                           seq_regs_round_status,
    output logic                                        seq_regs_round_start,
    output logic                                        seq_regs_record_write,
    output logic              [ROUND_MESSAGE_WIDTH-1:0] seq_regs_record_message,
    output mnr_record_t                                 seq_regs_record,

    // Transmitter
    output mnr_tx_arm_t    seq_tx_arm,
    output logic           seq_tx_abort,
    input  mnr_tx_status_t tx_seq_status,
    input  logic           tx_seq_config_error,
    input  logic           tx_seq_busy,

    // Receive controller
    output logic           seq_rx_enable,
    output logic           seq_rx_reacquire,
    output logic           seq_rx_dump_start,
    // verilator lint_off UNUSEDSIGNAL
    // The end of a receive follows the result groups, so fp_done is not read.
    input  mnr_rx_event_t  rx_seq_event,
    // verilator lint_on UNUSEDSIGNAL
    input  mnr_rx_result_t rx_seq_result,
    input  logic           rx_seq_dump_done,

    // DMA
    output logic                            seq_dma_tx_start,
    output logic [PAYLOAD_LENGTH_WIDTH-1:0] seq_dma_tx_length,
    output logic                            seq_dma_dump_start,
    output logic [    DUMP_WORDS_WIDTH-1:0] seq_dma_dump_words,
    output logic                            seq_dma_rx_start,
    output logic [PAYLOAD_LENGTH_WIDTH-1:0] seq_dma_rx_length,
    output logic [  ROUND_OFFSET_WIDTH-1:0] seq_dma_buf_offset,
    output logic                            seq_dma_abort,
    input  logic                            dma_seq_dump_done,
    input  logic                            dma_seq_dump_failed,
    input  logic                            dma_seq_rx_done,
    input  logic                            dma_seq_rx_failed,
    input  logic                            dma_seq_error,
    input  logic                            dma_seq_timeout,
    input  logic                            dma_seq_rx_overrun,

    // RF control
    output logic                  seq_rf_request,
    output logic [MODE_WIDTH-1:0] seq_rf_mode,
    output logic                  seq_rf_tag,
    input  logic                  rf_seq_timeout,
    input  logic                  rf_seq_timeout_tag
);

  localparam int PAYLOAD_PERIOD_SHIFT = 14;
  localparam int PAYLOAD_BYTE_SHIFT = PAYLOAD_PERIOD_SHIFT + 3;
  localparam int TX_SLACK_CLOCKS = 64;
  localparam int FIRST_PATH_CLOCKS = 6656;
  localparam int ABORT_MIN_CLOCKS = 4;
  localparam int ABORT_MAX_CLOCKS = 32;
  localparam int ABORT_COUNT_WIDTH = 6;
  localparam int STS_PULSES_MASK = STS_PULSES_PER_BLOCK - 1;
  localparam int P_REF_MARGIN_TAPS = 62;
  localparam int DELIM_LIMIT_MAX = 4112;
  localparam int MESSAGE_COUNT_WIDTH = ROUND_MESSAGE_WIDTH + 1;

  localparam logic [TIME_WIDTH-1:0] TX_SLACK_UNITS = TIME_WIDTH'(UNITS_PER_CLOCK * TX_SLACK_CLOCKS);
  localparam logic [TIME_WIDTH-1:0] FIRST_PATH_UNITS = TIME_WIDTH'(UNITS_PER_CLOCK * FIRST_PATH_CLOCKS);

  // Spans of the operation from the configuration
  logic           [         TIME_WIDTH-1:0] slack_span_q;
  logic           [         TIME_WIDTH-1:0] window_span_q;
  logic           [         TIME_WIDTH-1:0] preamble_span_q;
  logic           [         TIME_WIDTH-1:0] round_window_span_q;
  logic           [         TIME_WIDTH-1:0] round_preamble_span_q;
  logic           [         TIME_WIDTH-1:0] delim_span_q;
  logic           [         TIME_WIDTH-1:0] header_span_q;
  logic           [         TIME_WIDTH-1:0] payload_fixed_q;
  logic           [         TIME_WIDTH-1:0] payload_span_p0;
  logic           [         TIME_WIDTH-1:0] tx_frame_span_q;
  logic           [         TIME_WIDTH-1:0] dump_span_q;
  logic           [   DUMP_WORDS_WIDTH-1:0] dump_words_q;
  logic           [         TIME_WIDTH-1:0] reply_offset_q;

  // Operation state
  mnr_seq_state_t                           state_q;
  mnr_seq_state_t                           state_d;
  logic           [         TIME_WIDTH-1:0] launch_q;
  logic           [         TIME_WIDTH-1:0] window_end_q;
  logic                                     window_open_q;
  logic                                     window_closed_q;
  logic                                     arm_pending_q;
  logic                                     sequence_frame_q;
  logic                                     dump_stream_done_q;
  logic                                     dump_write_done_q;
  logic           [  ABORT_COUNT_WIDTH-1:0] abort_count_q;
  logic                                     rf_tag_q;

  // Round state
  logic                                     round_active;
  // verilator lint_off UNUSEDSIGNAL
  // Only the bound checker reads the message index.
  logic           [ROUND_MESSAGE_WIDTH-1:0] message_index;
  // verilator lint_on UNUSEDSIGNAL
  logic                                     round_last;
  logic                                     round_transmit;
  logic                                     round_ready;
  logic           [         TIME_WIDTH-1:0] round_launch;
  logic                                     round_late;
  logic           [         TIME_WIDTH-1:0] round_open_time;
  logic                                     round_window;
  logic           [MESSAGE_COUNT_WIDTH-1:0] round_messages_left;

  // Current message results
  logic                                     record_ts_seen;
  logic                                     record_result_seen;
  mnr_record_t                              record_now;

  // Decisions of the current clock
  logic                                     deadline_hit_p0;
  logic                                     tx_late_q;
  logic                                     sts_refused_p0;
  logic                                     rx_refused_p0;
  logic                                     tx_op_p0;
  logic                                     rx_op_p0;
  logic                                     running_p0;
  logic                                     rf_own_timeout_p0;
  logic                                     fp_done_p0;
  logic                                     dump_stream_done_p0;
  logic                                     dump_write_done_p0;
  logic                                     accept_tx_p0;
  logic                                     accept_rx_p0;
  logic                                     accept_round_p0;
  logic                                     dispatch_tx_p0;
  logic                                     dispatch_rx_p0;
  logic                                     start_tx_p0;
  logic                                     start_rx_p0;
  logic                                     enable_rx_p0;
  logic                                     arm_p0;
  logic                                     end_p0;
  logic                                     fail_p0;
  logic                                     stop_p0;
  logic                                     next_p0;
  logic                                     round_end_p0;
  logic                                     record_end_p0;
  logic                                     abort_p0;
  logic                                     abort_done_p0;
  logic                                     reacquire_p0;
  logic                                     restart_rx_p0;
  logic                                     dump_p0;
  logic                                     rx_payload_p0;
  logic                                     load_p0;
  logic           [         TIME_WIDTH-1:0] load_base_p0;
  logic           [         TIME_WIDTH-1:0] load_span_p0;
  mnr_events_t                              reason_p0;
  mnr_events_t                              events_p0;
  mnr_events_t                              extra_events_p0;

  mnr_seq_spans u_spans (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .spans_seq_slack         (slack_span_q),
      .spans_seq_window        (window_span_q),
      .spans_seq_preamble      (preamble_span_q),
      .spans_seq_round_window  (round_window_span_q),
      .spans_seq_round_preamble(round_preamble_span_q),
      .spans_seq_delim         (delim_span_q),
      .spans_seq_header        (header_span_q),
      .spans_seq_payload_fixed (payload_fixed_q),
      .spans_seq_tx_frame      (tx_frame_span_q),
      .spans_seq_dump          (dump_span_q),
      .spans_seq_dump_words    (dump_words_q),
      .spans_seq_reply_offset  (reply_offset_q)
  );

  // Payload bound from the received LENGTH, valid in the header_done clock
  assign payload_span_p0 = (TIME_WIDTH'(rx_seq_result.header[PAYLOAD_LENGTH_WIDTH-1:0])
      << PAYLOAD_BYTE_SHIFT) + payload_fixed_q;

  // Deadline, receive window and launch time
  mnr_seq_timing u_timing (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .time_now                (time_now),
      .seq_timing_load         (load_p0),
      .seq_timing_load_base    (load_base_p0),
      .seq_timing_load_span    (load_span_p0),
      .seq_timing_start_tx     (start_tx_p0),
      .seq_timing_dispatch_tx  (dispatch_tx_p0),
      .seq_timing_enable_rx    (enable_rx_p0),
      .seq_timing_listening    (rx_op_p0),
      .seq_timing_window_span  (round_window ? round_window_span_q : window_span_q),
      .rx_timing_window_closed (rx_seq_event.window_closed),
      .round_timing_launch     (round_launch),
      .round_timing_late       (round_late),
      .timing_seq_deadline_hit (deadline_hit_p0),
      .timing_seq_window_open  (window_open_q),
      .timing_seq_window_closed(window_closed_q),
      .timing_seq_window_end   (window_end_q),
      .timing_seq_launch       (launch_q),
      .timing_seq_arm_pending  (arm_pending_q),
      .timing_seq_tx_late      (tx_late_q)
  );

  // Operation class
  assign tx_op_p0 = state_q == SEQ_TX_WAIT || state_q == SEQ_TX_RUN;
  assign rx_op_p0 = state_q inside {SEQ_RX_WAIT, SEQ_RX_PREAMBLE, SEQ_RX_DELIMITER, SEQ_RX_HEADER,
                                    SEQ_RX_PAYLOAD, SEQ_RX_FIRST_PATH, SEQ_DUMP};
  assign running_p0 = tx_op_p0 || rx_op_p0 || state_q == SEQ_ROUND_NEXT;

  // Own RF timeouts only
  assign rf_own_timeout_p0 = rf_seq_timeout && rf_seq_timeout_tag == rf_tag_q;

  // Refuse sequences other than whole blocks up to 4,096 pulses
  assign sts_refused_p0 = (cfg.sts_pulses & SYMBOL_COUNT_WIDTH'(STS_PULSES_MASK)) != '0 ||
      cfg.sts_pulses > SYMBOL_COUNT_WIDTH'(STS_PULSES_MAX);

  // Refuse a receive whose delimiter decision would come after the next frame
  // starts, or whose estimate could outgrow 27 bits
  // At P_REF = 0 the reference taps end on tap 8L - 1, so that case is late too.
  assign rx_refused_p0 = (regs_seq_cmd.rx_start || regs_seq_cmd.round_start) &&
      (cfg.p_ref == '0 || (TAP_WIDTH + 1)'(cfg.p_ref) + (TAP_WIDTH + 1)'(P_REF_MARGIN_TAPS) >
       (TAP_WIDTH + 1)'({cfg.code_len, 3'b000}) ||
       cfg.rx_delim_limit > SYMBOL_COUNT_WIDTH'(DELIM_LIMIT_MAX));

  // Completions that may arrive before their state
  assign fp_done_p0 = record_ts_seen && record_result_seen;
  assign dump_stream_done_p0 = rx_seq_dump_done || dump_stream_done_q;
  assign dump_write_done_p0 = (dma_seq_dump_done && !dma_seq_dump_failed) || dump_write_done_q;

  // Next state and actions
  always_comb begin
    state_d = state_q;
    accept_tx_p0 = 1'b0;
    accept_rx_p0 = 1'b0;
    accept_round_p0 = 1'b0;
    dispatch_tx_p0 = 1'b0;
    dispatch_rx_p0 = 1'b0;
    enable_rx_p0 = 1'b0;
    arm_p0 = 1'b0;
    end_p0 = 1'b0;
    fail_p0 = 1'b0;
    stop_p0 = 1'b0;
    next_p0 = 1'b0;
    round_end_p0 = 1'b0;
    abort_p0 = 1'b0;
    abort_done_p0 = 1'b0;
    reacquire_p0 = 1'b0;
    restart_rx_p0 = 1'b0;
    dump_p0 = 1'b0;
    rx_payload_p0 = 1'b0;
    load_p0 = 1'b0;
    load_base_p0 = time_now;
    load_span_p0 = '0;
    reason_p0 = '0;
    events_p0 = '0;
    extra_events_p0 = '0;

    // Commands while idle, refusals while busy
    if (regs_seq_cmd.tx_start || regs_seq_cmd.rx_start || regs_seq_cmd.round_start) begin
      if (state_q != SEQ_IDLE || regs_seq_cmd.abort || sts_refused_p0 || rx_refused_p0 ||
          (regs_seq_cmd.tx_start && regs_seq_cmd.rx_start) ||
          (regs_seq_cmd.round_start && (regs_seq_cmd.tx_start || regs_seq_cmd.rx_start))) begin
        extra_events_p0.config_error = 1'b1;
      end else begin
        accept_round_p0 = regs_seq_cmd.round_start;
        if (regs_seq_cmd.tx_start || (regs_seq_cmd.round_start && !cfg.round_responder)) begin
          accept_tx_p0 = 1'b1;
          state_d = SEQ_TX_WAIT;
        end else begin
          accept_rx_p0 = 1'b1;
          if (cfg.rx_delayed) begin
            state_d = SEQ_RX_WAIT;
            load_p0 = 1'b1;
            load_base_p0 = cfg.rx_time;
          end else begin
            enable_rx_p0 = 1'b1;
          end
        end
      end
    end

    // Abort first, then faults that end any operation
    if (running_p0 && regs_seq_cmd.abort) begin
      abort_p0 = 1'b1;
    end else if (running_p0 && dma_seq_error) begin
      reason_p0.dma_error = 1'b1;
    end else if (running_p0 && (dma_seq_timeout || rf_own_timeout_p0)) begin
      reason_p0.dma_timeout = 1'b1;
    end else if (rx_op_p0 && dma_seq_rx_overrun) begin
      reason_p0.rx_overrun = 1'b1;
    end else begin
      unique case (state_q)
        SEQ_TX_WAIT: begin
          if (arm_pending_q && tx_late_q) begin
            reason_p0.late_tx = 1'b1;
          end else if (arm_pending_q) begin
            arm_p0 = 1'b1;
            load_p0 = 1'b1;
            load_base_p0 = launch_q;
            load_span_p0 = TX_SLACK_UNITS;
          end else if (tx_seq_config_error) begin
            reason_p0.config_error = 1'b1;
          end else if (tx_seq_status.late || deadline_hit_p0) begin
            reason_p0.late_tx = 1'b1;
          end else if (tx_seq_status.started) begin
            state_d = SEQ_TX_RUN;
            load_p0 = 1'b1;
            load_base_p0 = launch_q;
            load_span_p0 = tx_frame_span_q;
          end
        end
        SEQ_TX_RUN: begin
          if (tx_seq_status.underrun || deadline_hit_p0) begin
            reason_p0.tx_underrun = 1'b1;
          end else if (tx_seq_status.done) begin
            end_p0 = 1'b1;
          end
        end
        SEQ_RX_WAIT: begin
          if (deadline_hit_p0) begin
            enable_rx_p0 = 1'b1;
          end
        end
        SEQ_RX_PREAMBLE: begin
          if (rx_seq_event.detect) begin
            state_d = SEQ_RX_DELIMITER;
            load_p0 = 1'b1;
            load_span_p0 = delim_span_q;
          end else if (rx_seq_event.window_closed || window_closed_q || deadline_hit_p0) begin
            reason_p0.rx_timeout = 1'b1;
          end
        end
        SEQ_RX_DELIMITER: begin
          if (rx_seq_event.delim_confirm) begin
            state_d = SEQ_RX_HEADER;
            load_p0 = 1'b1;
            load_span_p0 = header_span_q;
          end else if (rx_seq_event.delim_timeout || deadline_hit_p0) begin
            if (window_open_q && !rx_seq_event.window_closed) begin
              events_p0.delim_timeout = 1'b1;
              reacquire_p0 = 1'b1;
              state_d = SEQ_RX_PREAMBLE;
              load_p0 = 1'b1;
              load_base_p0 = window_end_q;
              load_span_p0 = slack_span_q;
            end else begin
              reason_p0.delim_timeout = 1'b1;
            end
          end
        end
        SEQ_RX_HEADER: begin
          if (rx_seq_event.header_done && rx_seq_event.header_ok) begin
            rx_payload_p0 = 1'b1;
            state_d = SEQ_RX_PAYLOAD;
            load_p0 = 1'b1;
            load_span_p0 = payload_span_p0;
          end else if (rx_seq_event.header_done || deadline_hit_p0) begin
            // Search again for the rest of the window, with fresh results and keystream
            if (window_open_q && !rx_seq_event.window_closed) begin
              events_p0.header_error = 1'b1;
              reacquire_p0 = 1'b1;
              restart_rx_p0 = 1'b1;
              state_d = SEQ_RX_PREAMBLE;
              load_p0 = 1'b1;
              load_base_p0 = window_end_q;
              load_span_p0 = slack_span_q;
            end else begin
              reason_p0.header_error = 1'b1;
            end
          end
        end
        SEQ_RX_PAYLOAD: begin
          if (dma_seq_rx_done && !dma_seq_rx_failed) begin
            state_d = SEQ_RX_FIRST_PATH;
            load_p0 = 1'b1;
            load_span_p0 = FIRST_PATH_UNITS;
          end else if (deadline_hit_p0) begin
            reason_p0.payload_error = 1'b1;
          end
        end
        SEQ_RX_FIRST_PATH: begin
          if (fp_done_p0) begin
            events_p0.payload_error = !record_now.payload_ok;
            events_p0.tamper = record_now.tamper;
            events_p0.unverified = record_now.unverified;
            if (round_active && cfg.tamper_policy && (record_now.tamper || record_now.unverified)) begin
              stop_p0 = 1'b1;
              reason_p0.tamper = record_now.tamper;
              reason_p0.unverified = !record_now.tamper;
            end else if (cfg.dump_enable && !round_active) begin
              dump_p0 = 1'b1;
              state_d = SEQ_DUMP;
              load_p0 = 1'b1;
              load_span_p0 = dump_span_q;
            end else begin
              end_p0 = 1'b1;
            end
          end else if (deadline_hit_p0) begin
            reason_p0.rx_timeout = 1'b1;
          end
        end
        SEQ_DUMP: begin
          if (dump_stream_done_p0 && dump_write_done_p0) begin
            end_p0 = 1'b1;
          end else if (deadline_hit_p0) begin
            reason_p0.dma_timeout = 1'b1;
          end
        end
        SEQ_ROUND_NEXT: begin
          if (round_ready) begin
            if (round_transmit) begin
              dispatch_tx_p0 = 1'b1;
              state_d = SEQ_TX_WAIT;
            end else begin
              dispatch_rx_p0 = 1'b1;
              state_d = SEQ_RX_WAIT;
              load_p0 = 1'b1;
              load_base_p0 = round_open_time;
            end
          end
        end
        SEQ_ABORT: begin
          if ((abort_count_q >= ABORT_COUNT_WIDTH'(ABORT_MIN_CLOCKS) && !tx_seq_busy) ||
              abort_count_q >= ABORT_COUNT_WIDTH'(ABORT_MAX_CLOCKS - 1)) begin
            abort_done_p0 = 1'b1;
            state_d = SEQ_IDLE;
          end
        end
        default: ;
      endcase
    end

    // Receiver enable opens the window
    if (enable_rx_p0) begin
      state_d = SEQ_RX_PREAMBLE;
      load_p0 = 1'b1;
      load_base_p0 = time_now;
      load_span_p0 = round_window ? round_preamble_span_q : preamble_span_q;
    end

    // Close the message and the round
    if (|reason_p0) begin
      fail_p0 = 1'b1;
      end_p0  = 1'b1;
    end
    next_p0 = round_active && end_p0 && !fail_p0 && !round_last;
    round_end_p0 = round_active && (abort_p0 || (end_p0 && !next_p0));
    if (end_p0) begin
      state_d = next_p0 ? SEQ_ROUND_NEXT : SEQ_IDLE;
    end
    if (abort_p0) begin
      state_d = SEQ_ABORT;
      events_p0.abort = 1'b1;
    end

    // Receive events counted on their own
    if (rx_op_p0 && state_q != SEQ_RX_WAIT && rx_seq_event.agc_restart) begin
      events_p0.agc_restart = 1'b1;
    end
    if (rf_seq_timeout && !(running_p0 && rf_own_timeout_p0)) begin
      extra_events_p0.dma_timeout = 1'b1;
    end
    events_p0 = events_p0 | reason_p0;
  end

  assign start_tx_p0 = accept_tx_p0 || dispatch_tx_p0;
  assign start_rx_p0 = accept_rx_p0 || dispatch_rx_p0;

  // State
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_frame_q <= 1'b0;
    end else if (accept_tx_p0 || accept_rx_p0) begin
      sequence_frame_q <= cfg.sts_pulses != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_stream_done_q <= 1'b0;
      dump_write_done_q  <= 1'b0;
    end else if (dump_p0 || state_q == SEQ_DUMP) begin
      dump_stream_done_q <= !dump_p0 && dump_stream_done_p0;
      dump_write_done_q  <= !dump_p0 && dump_write_done_p0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_count_q <= '0;
    end else if (abort_p0 || state_q == SEQ_ABORT) begin
      abort_count_q <= abort_p0 ? '0 : abort_count_q + 1'b1;
    end
  end

  // Tag the operation's RF requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_tag_q <= 1'b0;
    end else if (accept_tx_p0 || accept_rx_p0) begin
      rf_tag_q <= !rf_tag_q;
    end
  end

  // Collect the message results
  mnr_seq_record u_record (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_record_clear      (start_tx_p0 || start_rx_p0 || restart_rx_p0),
      .seq_record_transmit   (start_tx_p0),
      .seq_record_listen     (rx_op_p0),
      .tx_seq_status         (tx_seq_status),
      .rx_seq_result         (rx_seq_result),
      .record_seq_ts_seen    (record_ts_seen),
      .record_seq_result_seen(record_result_seen),
      .record_seq_record     (record_now)
  );

  // Keep the round state and records
  assign record_end_p0 = round_active && end_p0 && state_q != SEQ_ROUND_NEXT;

  mnr_seq_round u_round (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg                      (cfg),
      .time_now                 (time_now),
      .spans_round_reply_offset (reply_offset_q),
      .seq_round_accept         (accept_round_p0),
      .seq_round_next           (next_p0),
      .seq_round_end            (round_end_p0),
      .seq_round_abort          (abort_p0),
      .seq_round_fail           (fail_p0),
      .seq_round_reason         (reason_p0),
      .seq_round_waiting        (state_q == SEQ_ROUND_NEXT),
      .seq_round_start          (start_tx_p0 || start_rx_p0),
      .seq_round_dispatch       (dispatch_tx_p0 || dispatch_rx_p0),
      .seq_round_dispatch_rx    (dispatch_rx_p0),
      .seq_round_record_end     (record_end_p0),
      .seq_round_record_valid   (!fail_p0 || stop_p0),
      .record_round_record      (record_now),
      .round_seq_active         (round_active),
      .round_seq_message        (message_index),
      .round_seq_last           (round_last),
      .round_seq_transmit       (round_transmit),
      .round_seq_ready          (round_ready),
      .round_seq_launch         (round_launch),
      .round_seq_late           (round_late),
      .round_seq_open_time      (round_open_time),
      .round_seq_window         (round_window),
      .round_seq_messages_left  (round_messages_left),
      .round_regs_status        (seq_regs_round_status),
      .round_regs_start         (seq_regs_round_start),
      .round_regs_record_write  (seq_regs_record_write),
      .round_regs_record_message(seq_regs_record_message),
      .round_regs_record        (seq_regs_record),
      .round_dma_buf_offset     (seq_dma_buf_offset)
  );

  // Transmitter, receiver, DMA and RF requests, events and interrupts
  mnr_seq_requests u_requests (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .seq_requests_arm             (arm_p0),
      .seq_requests_abort           (abort_p0),
      .seq_requests_abort_done      (abort_done_p0),
      .seq_requests_fail            (fail_p0),
      .seq_requests_end             (end_p0),
      .seq_requests_round_end       (round_end_p0),
      .seq_requests_tx_op           (tx_op_p0),
      .seq_requests_rx_op           (rx_op_p0),
      .seq_requests_dumping         (state_q == SEQ_DUMP),
      .seq_requests_start_tx        (start_tx_p0),
      .seq_requests_start_rx        (start_rx_p0),
      .seq_requests_enable_rx       (enable_rx_p0),
      .seq_requests_rx_payload      (rx_payload_p0),
      .seq_requests_dump            (dump_p0),
      .seq_requests_reacquire       (reacquire_p0),
      .seq_requests_restart_rx      (restart_rx_p0),
      .seq_requests_sequence_frame  (sequence_frame_q),
      .seq_requests_events          (events_p0),
      .seq_requests_extra_events    (extra_events_p0),
      .round_requests_active        (round_active),
      .round_requests_messages_left (round_messages_left),
      .timing_requests_launch       (launch_q),
      .cfg_requests_tx_length       (cfg.tx_header[PAYLOAD_LENGTH_WIDTH-1:0]),
      .rx_requests_rx_length        (rx_seq_result.header[PAYLOAD_LENGTH_WIDTH-1:0]),
      .requests_tx_arm              (seq_tx_arm),
      .requests_tx_abort            (seq_tx_abort),
      .requests_rx_enable           (seq_rx_enable),
      .requests_rx_reacquire        (seq_rx_reacquire),
      .requests_rx_dump_start       (seq_rx_dump_start),
      .requests_dma_tx_start        (seq_dma_tx_start),
      .requests_dma_tx_length       (seq_dma_tx_length),
      .requests_dma_dump_start      (seq_dma_dump_start),
      .requests_dma_rx_start        (seq_dma_rx_start),
      .requests_dma_rx_length       (seq_dma_rx_length),
      .requests_dma_abort           (seq_dma_abort),
      .requests_rf_request          (seq_rf_request),
      .requests_rf_mode             (seq_rf_mode),
      .requests_regs_events         (seq_regs_events),
      .requests_regs_extra_events   (seq_regs_extra_events),
      .requests_regs_irq_set        (seq_regs_irq_set),
      .requests_regs_rx_start       (seq_regs_rx_start),
      .requests_regs_counter_advance(seq_regs_counter_advance),
      .requests_regs_counter_amount (seq_regs_counter_amount),
      .requests_sts_capture         (seq_sts_capture)
  );

  // Outputs
  assign seq_regs_state = state_q;
  assign seq_regs_busy = state_q != SEQ_IDLE;
  assign seq_regs_tx_active = state_q == SEQ_TX_RUN;
  assign seq_regs_rx_active = seq_rx_enable;

  assign seq_dma_dump_words = dump_words_q;

  assign seq_rf_tag = rf_tag_q;

endmodule
