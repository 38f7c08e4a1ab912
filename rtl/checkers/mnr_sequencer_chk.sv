// Sequencer checker

module mnr_sequencer_chk
  import mnr_pkg::*;
(
    input logic                                         clk,
    // The reset only disables the properties and is checked in reset.
    // verilator lint_off SYNCASYNCNET
    input logic                                         rst_n,
    // verilator lint_on SYNCASYNCNET
    // Only the fields behind the bounds are read, and only ABORT of the commands.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_cfg_t                                     cfg,
    input mnr_cmd_t                                     regs_seq_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input logic              [          TIME_WIDTH-1:0] time_now,
    input mnr_seq_state_t                               state_q,
    input logic                                         accept_tx_p0,
    input mnr_events_t                                  reason_p0,
    // Only the ABORT event is read.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_events_t                                  events_p0,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                         seq_regs_busy,
    input mnr_tx_arm_t                                  seq_tx_arm,
    input logic                                         seq_rx_enable,
    input logic                                         seq_dma_tx_start,
    input logic                                         seq_dma_rx_start,
    input logic              [PAYLOAD_LENGTH_WIDTH-1:0] seq_dma_rx_length,
    input logic                                         seq_dma_dump_start,
    input logic              [            NUM_IRQS-1:0] seq_regs_irq_set,
    // Only the start pulse and the timestamp, and the timestamp group.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_tx_status_t                               tx_seq_status,
    input mnr_rx_result_t                               rx_seq_result,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                         round_q,
    input logic              [ ROUND_MESSAGE_WIDTH-1:0] message_q,
    input logic                                         round_window_q,
    input logic                                         record_write,
    // Only the direction and the flags of a record are read.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_record_t                                  record,
    // verilator lint_on UNUSEDSIGNAL
    // Only the closing flags of the round status are read.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_round_status_t                            round_status
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int ENTRY_CLOCKS = 3;
  localparam int TX_SLACK_CLOCKS = 64;
  localparam int FIRST_PATH_CLOCKS = 6656;
  localparam int ABORT_STATE_CLOCKS = 32;
  localparam int ABORT_CLOCKS = 64;
  localparam longint SYMBOL_UNITS = 512;
  localparam int ARM_LEAD_CLOCKS = TX_LEAD_CLOCKS + TX_ARM_CLOCKS;
  localparam int LATE_WATCH_CLOCKS = TX_ARM_CLOCKS + TX_SLACK_CLOCKS;
  localparam int ROUND_NEXT_CLOCKS = 4;

  mnr_seq_state_t previous_state_q;
  logic [31:0] clocks_q;
  logic [TIME_WIDTH-1:0] entry_time_q;
  logic [TIME_WIDTH-1:0] enable_time_q;
  logic [TIME_WIDTH-1:0] command_time_q;
  logic [TIME_WIDTH-1:0] launch_q;
  logic late_q;
  logic [7:0] abort_clocks_q;
  logic abort_open_q;
  logic rx_enable_q;
  logic lock_seen_q;
  logic [TIME_WIDTH-1:0] last_timestamp_q;
  logic [TIME_WIDTH-1:0] open_time;
  logic [TIME_WIDTH-1:0] reply_launch;
  logic from_round_q;
  logic within_bound;

  logic entered;
  logic [31:0] clocks;
  logic [TIME_WIDTH-1:0] entry_time;
  logic [TIME_WIDTH-1:0] decision_time;
  longint length_l;
  longint slack_units;
  logic [TIME_WIDTH-1:0] base;
  longint span;

  // Time and clocks since the state was entered
  assign entered = state_q != previous_state_q;
  assign clocks = entered ? '0 : clocks_q;
  assign entry_time = entered ? time_now : entry_time_q;
  assign decision_time = entry_time - TIME_WIDTH'(UNITS_PER_CLOCK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_state_q <= SEQ_IDLE;
      clocks_q <= '0;
      entry_time_q <= '0;
    end else begin
      previous_state_q <= state_q;
      clocks_q <= clocks + 1'b1;
      entry_time_q <= entry_time;
    end
  end

  // Launch time and late rule from the command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_time_q <= '0;
      launch_q <= '0;
      late_q <= 1'b0;
    end else if (accept_tx_p0) begin
      command_time_q <= time_now;
      launch_q <= cfg.tx_delayed ? {cfg.tx_time[TIME_WIDTH-1:6], 6'd0} :
          time_now + TIME_WIDTH'(UNITS_PER_CLOCK * ARM_LEAD_CLOCKS);
      late_q <= cfg.tx_delayed && time_diff(
          {cfg.tx_time[TIME_WIDTH-1:6], 6'd0}, time_now
      ) < TIME_WIDTH'(UNITS_PER_CLOCK * ARM_LEAD_CLOCKS);
    end else if (entered && state_q == SEQ_TX_WAIT && previous_state_q == SEQ_ROUND_NEXT) begin
      command_time_q <= decision_time;
      launch_q <= reply_launch;
      late_q <= time_diff(
          reply_launch, decision_time
      ) < TIME_WIDTH'(UNITS_PER_CLOCK * ARM_LEAD_CLOCKS);
    end
  end

  // Latest message timestamp of the round, and the next message's times
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_timestamp_q <= '0;
    end else if (state_q inside {SEQ_TX_WAIT, SEQ_TX_RUN} && tx_seq_status.started) begin
      last_timestamp_q <= tx_seq_status.timestamp;
    end else if (rx_enable_q && rx_seq_result.ts_valid) begin
      last_timestamp_q <= rx_seq_result.timestamp;
    end
  end

  always_comb begin
    logic [TIME_WIDTH-1:0] offset;
    offset = TIME_WIDTH'(64 * 8) * TIME_WIDTH'(cfg.code_len) *
        (TIME_WIDTH'(cfg.pre_symbols) + TIME_WIDTH'(8)) + TIME_WIDTH'(192) +
        TIME_WIDTH'(cfg.tx_ant_delay);
    open_time = last_timestamp_q + TIME_WIDTH'(cfg.round_rx_delay);
    reply_launch = last_timestamp_q + TIME_WIDTH'(cfg.round_reply_delay) - offset + TIME_WIDTH'(63);
    reply_launch[5:0] = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      from_round_q <= 1'b0;
    end else if (entered) begin
      from_round_q <= previous_state_q == SEQ_ROUND_NEXT;
    end
  end

  // Time of the receiver enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_enable_q   <= 1'b0;
      enable_time_q <= '0;
    end else begin
      rx_enable_q <= seq_rx_enable;
      if (seq_rx_enable && !rx_enable_q) begin
        enable_time_q <= time_now;
      end
    end
  end

  // Exit bound of each timed state, as a base time and a span after it
  always_comb begin
    length_l = longint'(cfg.code_len);
    slack_units = 4 * (longint'(cfg.acq_block) + 2) * SYMBOL_UNITS * length_l;
    base = time_now;
    span = '0;
    unique case (state_q)
      SEQ_TX_WAIT: begin
        base = late_q ? command_time_q : launch_q;
        span = late_q ? longint'(UNITS_PER_CLOCK * LATE_WATCH_CLOCKS) :
            longint'(UNITS_PER_CLOCK * TX_SLACK_CLOCKS);
      end
      SEQ_TX_RUN: begin
        base = launch_q;
        span = 64 * (8 * length_l * (longint'(cfg.pre_symbols) + 12) +
            128 * longint'(cfg.sts_pulses) + 32768 +
            256 * (8 * longint'(cfg.tx_header[9:0]) + 22) + 7) +
            UNITS_PER_CLOCK * TX_SLACK_CLOCKS;
      end
      SEQ_RX_WAIT: begin
        base = (entered ? previous_state_q == SEQ_ROUND_NEXT : from_round_q) ? open_time :
            cfg.rx_time;
        span = 0;
      end
      SEQ_RX_PREAMBLE: begin
        base = enable_time_q;
        span = SYMBOL_UNITS * length_l * (round_window_q ? longint'(cfg.round_rx_window) :
            longint'(cfg.rx_window)) + slack_units;
      end
      SEQ_RX_DELIMITER: begin
        base = decision_time;
        span = SYMBOL_UNITS * length_l * longint'(cfg.rx_delim_limit) + slack_units;
      end
      SEQ_RX_HEADER: begin
        base = decision_time;
        span = 64 * (32 * length_l + 128 * longint'(cfg.sts_pulses) + 32768) + slack_units;
      end
      SEQ_RX_PAYLOAD: begin
        base = decision_time;
        span = 16384 * (8 * longint'(seq_dma_rx_length) + 22) + slack_units +
            UNITS_PER_CLOCK * longint'(cfg.bus_timeout);
      end
      SEQ_RX_FIRST_PATH: begin
        base = decision_time;
        span = UNITS_PER_CLOCK * FIRST_PATH_CLOCKS;
      end
      SEQ_DUMP: begin
        base = decision_time;
        span = UNITS_PER_CLOCK * (4 * (16 * length_l + 256) + longint'(cfg.bus_timeout));
      end
      default: ;
    endcase
  end

  assign within_bound = longint'(time_diff(time_now, base)) < span;

  // Every timed state leaves by the clock that reaches its bound
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == SEQ_TX_WAIT && clocks >= ENTRY_CLOCKS |-> within_bound)
  else $error("seq: SEQ_TX_WAIT past its bound (late %0d, launch %0h)", late_q, launch_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == SEQ_TX_RUN && clocks >= ENTRY_CLOCKS |-> within_bound)
  else $error("seq: SEQ_TX_RUN past the frame length (launch %0h)", launch_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == SEQ_RX_WAIT && clocks >= ENTRY_CLOCKS |-> within_bound)
  else $error("seq: SEQ_RX_WAIT past the start time %0h", base);

  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == SEQ_RX_PREAMBLE && clocks >= ENTRY_CLOCKS |-> within_bound)
  else $error("seq: SEQ_RX_PREAMBLE past the window and slack");

  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == SEQ_RX_DELIMITER && clocks >= ENTRY_CLOCKS |-> within_bound)
  else $error("seq: SEQ_RX_DELIMITER past the delimiter limit and slack");

  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == SEQ_RX_HEADER && clocks >= ENTRY_CLOCKS |-> within_bound)
  else $error("seq: SEQ_RX_HEADER past the sequence and header length");

  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == SEQ_RX_PAYLOAD && clocks >= ENTRY_CLOCKS |-> within_bound)
  else $error("seq: SEQ_RX_PAYLOAD past the payload length and bus timeout");

  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == SEQ_RX_FIRST_PATH && clocks >= ENTRY_CLOCKS |-> within_bound)
  else $error("seq: SEQ_RX_FIRST_PATH past 6,656 clocks");

  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == SEQ_DUMP && clocks >= ENTRY_CLOCKS |-> within_bound)
  else $error("seq: SEQ_DUMP past the dump length and bus timeout");

  // Leave an unarmed transmit wait within two clocks
  logic armed_q;
  logic armed;

  assign armed = !entered && (armed_q || seq_tx_arm.arm);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= armed;
    end
  end

  tx_wait_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == SEQ_TX_WAIT && clocks >= 2 |-> armed)
  else $error("seq: SEQ_TX_WAIT held past two clocks without an arm");

  round_next_bound :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == SEQ_ROUND_NEXT |-> clocks < 3)
  else $error("seq: SEQ_ROUND_NEXT longer than three clocks");

  abort_minimum :
  assert property (@(posedge clk) disable iff (!rst_n)
                   previous_state_q == SEQ_ABORT && entered |-> clocks_q >= 3)
  else $error("seq: SEQ_ABORT left before four clocks");

  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == SEQ_ROUND_NEXT |-> clocks < ROUND_NEXT_CLOCKS)
  else $error("seq: SEQ_ROUND_NEXT longer than %0d clocks", ROUND_NEXT_CLOCKS);

  // Reply launch from the received timestamp, and one interrupt per round
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_tx_arm.arm && round_q && message_q != '0 |->
                   seq_tx_arm.launch_time == reply_launch)
  else $error("seq: reply launch %0h, expected %0h", seq_tx_arm.launch_time, reply_launch);

  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_regs_irq_set[IRQ_ROUND_DONE] |-> !round_q && !round_status.active &&
                   (round_status.complete != round_status.failed))
  else $error("seq: ROUND_DONE without a closed round status");

  assert property (@(posedge clk) disable iff (!rst_n)
                   round_q |-> !seq_regs_irq_set[IRQ_TX_DONE] && !seq_regs_irq_set[IRQ_RX_DONE])
  else $error("seq: single-operation interrupt inside a round");

  assert property (@(posedge clk) disable iff (!rst_n) record_write |-> $past(round_q))
  else $error("seq: record written outside a round");

  // Loss of lock in the header group of the running message
  // The flag clears only where no message runs, or on the return after a
  // header error, so at the record write it still holds what the message
  // collected up to and including its end clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_seen_q <= 1'b0;
    end else if (state_q inside {SEQ_IDLE, SEQ_ROUND_NEXT, SEQ_ABORT} ||
                 (previous_state_q == SEQ_RX_HEADER && state_q == SEQ_RX_PREAMBLE)) begin
      lock_seen_q <= 1'b0;
    end else if (state_q inside {SEQ_RX_WAIT, SEQ_RX_PREAMBLE, SEQ_RX_DELIMITER, SEQ_RX_HEADER,
                                 SEQ_RX_PAYLOAD, SEQ_RX_FIRST_PATH} &&
                 rx_seq_result.valid && rx_seq_result.lock_lost) begin
      lock_seen_q <= 1'b1;
    end
  end

  a_record_lock_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
                   record_write |-> record.lock_lost == (!record.transmit && lock_seen_q))
  else
    $error(
        "seq: record LOCK_LOST %0b, header group of the message had %0b",
        record.lock_lost,
        lock_seen_q
    );

  a_record_lock_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
                   record_write && record.lock_lost |-> !record.payload_ok)
  else $error("seq: record with LOCK_LOST and PAYLOAD_OK");

  c_record_lock_valid :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_write && record.lock_lost && record.valid);

  c_record_lock_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_write && record.lock_lost && !record.valid);

  // Abort ends within its bounds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_open_q   <= 1'b0;
      abort_clocks_q <= '0;
    end else if (regs_seq_cmd.abort && state_q != SEQ_IDLE && !abort_open_q) begin
      abort_open_q   <= 1'b1;
      abort_clocks_q <= '0;
    end else if (abort_open_q) begin
      abort_open_q   <= state_q != SEQ_IDLE;
      abort_clocks_q <= abort_clocks_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == SEQ_ABORT |-> clocks < ABORT_STATE_CLOCKS)
  else $error("seq: abort state too long");

  assert property (@(posedge clk) disable iff (!rst_n)
                   abort_open_q |-> abort_clocks_q < 8'(ABORT_CLOCKS))
  else $error("seq: abort did not reach idle within 64 clocks");

  // Arming exactly TX_ARM_CLOCKS after the command clock
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept_tx_p0 |-> ##TX_ARM_CLOCKS (seq_tx_arm.arm || state_q != SEQ_TX_WAIT))
  else $error("seq: transmitter not armed two clocks after the command");

  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_tx_arm.arm |-> state_q == SEQ_TX_WAIT && seq_tx_arm.launch_time == launch_q &&
                   seq_tx_arm.launch_time[5:0] == '0 && seq_dma_tx_start)
  else $error("seq: arm with a wrong launch time or outside the wait state");

  assert property (@(posedge clk) disable iff (!rst_n) seq_tx_arm.arm |=> !seq_tx_arm.arm)
  else $error("seq: arm longer than one clock");

  // One reason per frame, and none with an abort
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(reason_p0))
  else $error("seq: more than one reason for one frame");

  assert property (@(posedge clk) disable iff (!rst_n) events_p0.abort |-> reason_p0 == '0)
  else $error("seq: abort counted with another reason");

  // Status and enables follow the state
  assert property (@(posedge clk) disable iff (!rst_n) seq_regs_busy == (state_q != SEQ_IDLE))
  else $error("seq: BUSY does not match the state");

  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_rx_enable |-> state_q inside {SEQ_RX_PREAMBLE, SEQ_RX_DELIMITER,
                                                     SEQ_RX_HEADER, SEQ_RX_PAYLOAD,
                                                     SEQ_RX_FIRST_PATH})
  else $error("seq: receiver enabled outside a receive state");

  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_dma_rx_start |-> state_q == SEQ_RX_PAYLOAD)
  else $error("seq: receive DMA outside the payload state");

  assert property (@(posedge clk) disable iff (!rst_n) seq_dma_dump_start |-> state_q == SEQ_DUMP)
  else $error("seq: dump outside the dump state");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !(seq_regs_irq_set[IRQ_ABORT_DONE] &&
                     (seq_regs_irq_set[IRQ_TX_DONE] || seq_regs_irq_set[IRQ_RX_DONE])))
  else $error("seq: abort and completion raised together");

  // Keep the exit reason of the clock before
  logic previous_clean_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_clean_q <= 1'b0;
    end else begin
      previous_clean_q <= reason_p0 == '0;
    end
  end

  // Cover operation starts
  c_idle_to_tx_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_IDLE && state_q == SEQ_TX_WAIT);

  c_idle_to_rx_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_IDLE && state_q == SEQ_RX_WAIT);

  c_idle_to_rx_preamble :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_IDLE && state_q == SEQ_RX_PREAMBLE);

  // Cover transmit exits
  c_tx_wait_to_tx_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_TX_WAIT && state_q == SEQ_TX_RUN);

  c_tx_run_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_TX_RUN && previous_clean_q &&
      state_q inside {SEQ_IDLE, SEQ_ROUND_NEXT});

  // Cover receive exits
  c_rx_wait_to_rx_preamble :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_RX_WAIT && state_q == SEQ_RX_PREAMBLE);

  c_rx_preamble_to_rx_delimiter :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_RX_PREAMBLE && state_q == SEQ_RX_DELIMITER);

  c_rx_preamble_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == SEQ_RX_PREAMBLE && reason_p0.rx_timeout);

  c_rx_delimiter_to_rx_header :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_RX_DELIMITER && state_q == SEQ_RX_HEADER);

  c_rx_delimiter_to_rx_preamble :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_RX_DELIMITER && state_q == SEQ_RX_PREAMBLE);

  c_rx_header_to_rx_preamble :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_RX_HEADER && state_q == SEQ_RX_PREAMBLE);

  c_rx_header_to_rx_payload :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_RX_HEADER && state_q == SEQ_RX_PAYLOAD);

  c_rx_payload_to_rx_first_path :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_RX_PAYLOAD && state_q == SEQ_RX_FIRST_PATH);

  c_rx_first_path_to_dump :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_RX_FIRST_PATH && state_q == SEQ_DUMP);

  c_rx_first_path_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_RX_FIRST_PATH && previous_clean_q &&
      state_q inside {SEQ_IDLE, SEQ_ROUND_NEXT});

  c_rx_first_path_policy_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == SEQ_RX_FIRST_PATH && (reason_p0.tamper || reason_p0.unverified));

  c_dump_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_DUMP && previous_clean_q && state_q == SEQ_IDLE);

  // Cover round steps
  c_round_next_to_tx_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_ROUND_NEXT && state_q == SEQ_TX_WAIT);

  c_round_next_to_rx_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_ROUND_NEXT && state_q == SEQ_RX_WAIT);

  // Cover aborts
  c_tx_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q inside {SEQ_TX_WAIT, SEQ_TX_RUN} && state_q == SEQ_ABORT);

  c_rx_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q inside {SEQ_RX_WAIT, SEQ_RX_PREAMBLE, SEQ_RX_DELIMITER, SEQ_RX_HEADER,
                             SEQ_RX_PAYLOAD, SEQ_RX_FIRST_PATH, SEQ_DUMP} &&
      state_q == SEQ_ABORT);

  c_abort_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      previous_state_q == SEQ_ABORT && state_q == SEQ_IDLE);

endmodule

bind mnr_sequencer mnr_sequencer_chk u_sequencer_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg               (cfg),
    .regs_seq_cmd      (regs_seq_cmd),
    .time_now          (time_now),
    .state_q           (state_q),
    .accept_tx_p0      (accept_tx_p0),
    .reason_p0         (reason_p0),
    .events_p0         (events_p0),
    .seq_regs_busy     (seq_regs_busy),
    .seq_tx_arm        (seq_tx_arm),
    .seq_rx_enable     (seq_rx_enable),
    .seq_dma_tx_start  (seq_dma_tx_start),
    .seq_dma_rx_start  (seq_dma_rx_start),
    .seq_dma_rx_length (seq_dma_rx_length),
    .seq_dma_dump_start(seq_dma_dump_start),
    .seq_regs_irq_set  (seq_regs_irq_set),
    .tx_seq_status     (tx_seq_status),
    .rx_seq_result     (rx_seq_result),
    .round_q           (round_active),
    .message_q         (message_index),
    .round_window_q    (round_window),
    .record_write      (seq_regs_record_write),
    .record            (seq_regs_record),
    .round_status      (seq_regs_round_status)
);
