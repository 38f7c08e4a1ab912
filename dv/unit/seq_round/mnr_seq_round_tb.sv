// Ranging round unit testbench

`timescale 1ns / 1ps

`include "mnr_tb_log.svh"

module mnr_seq_round_tb;
  import mnr_pkg::*;

  localparam string TestName = "seq_round";
  localparam int WatchdogCycles = 2_000_000;
  localparam int Unit = UNITS_PER_CLOCK;
  localparam int AbortLimitClocks = 64;
  localparam longint ReplyDelay = 500_000;
  localparam int TxRunClocks = 200;
  localparam int StepClocks = 30;
  // Eight symbol periods of L = 31 last 661 clocks, so a header held this long
  // after the confirmation ends after the window
  localparam int WindowPassClocks = 700;

  // Event counter indexes in register order
  localparam int RxTimeout = 0;
  localparam int DelimTimeout = 1;
  localparam int HeaderError = 2;
  localparam int PayloadError = 3;
  localparam int Tamper = 4;
  localparam int Unverified = 5;
  localparam int LateTx = 6;
  localparam int DmaError = 9;
  localparam int Abort = 12;

  typedef enum {
    RX_GOOD,
    RX_CLOSED,
    RX_SILENT,
    RX_NO_DELIMITER,
    RX_HEADER_BAD,
    RX_NO_RESULT,
    RX_TAMPER,
    RX_UNVERIFIED,
    RX_LOCK_HEADER,
    RX_LOCK_HEADER_DMA,
    RX_LOCK_PAYLOAD,
    RX_HEADER_RETURN,
    RX_LOCK_RETURN
  } rx_kind_t;

  typedef enum {
    TX_NORMAL,
    TX_SILENT
  } tx_mode_t;

  // Clock, reset and time
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  always #5 clk = ~clk;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    mnr_tb_log::cycle = cycle;
  end

  logic [TIME_WIDTH-1:0] time_now = '0;
  always @(posedge clk) time_now <= time_now + TIME_WIDTH'(Unit);

  // Design ports
  mnr_cfg_t cfg;
  mnr_cmd_t cmd = '0;
  mnr_seq_state_t state;
  logic busy;
  logic tx_active;
  logic rx_active;
  mnr_events_t events;
  mnr_events_t extra_events;
  logic sts_capture;
  logic [NUM_IRQS-1:0] irq_set;
  logic rx_start;
  logic counter_advance;
  logic [COUNTER_WIDTH-1:0] counter_amount;
  mnr_round_status_t round_status;
  logic round_start;
  logic record_write;
  logic [ROUND_MESSAGE_WIDTH-1:0] record_message;
  mnr_record_t record;
  mnr_tx_arm_t tx_arm;
  logic tx_abort;
  mnr_tx_status_t tx_status = '0;
  logic tx_busy = 1'b0;
  logic rx_enable;
  logic rx_reacquire;
  logic rx_dump_start;
  mnr_rx_event_t rx_event = '0;
  mnr_rx_result_t rx_result = '0;
  logic dma_tx_start;
  logic [PAYLOAD_LENGTH_WIDTH-1:0] dma_tx_length;
  logic dma_dump_start;
  logic [15:0] dma_dump_words;
  logic dma_rx_start;
  logic [PAYLOAD_LENGTH_WIDTH-1:0] dma_rx_length;
  logic [ROUND_OFFSET_WIDTH-1:0] dma_buf_offset;
  logic dma_abort;
  logic dma_rx_done = 1'b0;
  logic dma_error = 1'b0;
  logic rf_request;
  logic [1:0] rf_mode;
  logic rf_tag;
  logic rf_timeout;
  logic rf_timeout_tag;
  logic rf_valid;
  logic rf_ready;
  logic [RF_GAIN_WIDTH-1:0] rf_gain;
  logic [1:0] rf_port_mode;
  logic rf_settle;
  logic rf_accept;
  logic rf_pending;

  mnr_sequencer u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .regs_seq_cmd            (cmd),
      .time_now                (time_now),
      .seq_regs_state          (state),
      .seq_regs_busy           (busy),
      .seq_regs_tx_active      (tx_active),
      .seq_regs_rx_active      (rx_active),
      .seq_regs_events         (events),
      .seq_regs_irq_set        (irq_set),
      .seq_regs_rx_start       (rx_start),
      .seq_regs_counter_advance(counter_advance),
      .seq_regs_counter_amount (counter_amount),
      .seq_regs_extra_events   (extra_events),
      .seq_sts_capture         (sts_capture),
      .seq_regs_round_status   (round_status),
      .seq_regs_round_start    (round_start),
      .seq_regs_record_write   (record_write),
      .seq_regs_record_message (record_message),
      .seq_regs_record         (record),
      .seq_tx_arm              (tx_arm),
      .seq_tx_abort            (tx_abort),
      .tx_seq_status           (tx_status),
      .tx_seq_config_error     (1'b0),
      .tx_seq_busy             (tx_busy),
      .seq_rx_enable           (rx_enable),
      .seq_rx_reacquire        (rx_reacquire),
      .seq_rx_dump_start       (rx_dump_start),
      .rx_seq_event            (rx_event),
      .rx_seq_result           (rx_result),
      .rx_seq_dump_done        (1'b0),
      .seq_dma_tx_start        (dma_tx_start),
      .seq_dma_tx_length       (dma_tx_length),
      .seq_dma_dump_start      (dma_dump_start),
      .seq_dma_dump_words      (dma_dump_words),
      .seq_dma_rx_start        (dma_rx_start),
      .seq_dma_rx_length       (dma_rx_length),
      .seq_dma_buf_offset      (dma_buf_offset),
      .seq_dma_abort           (dma_abort),
      .dma_seq_dump_done       (1'b0),
      .dma_seq_dump_failed     (1'b0),
      .dma_seq_rx_done         (dma_rx_done),
      .dma_seq_rx_failed       (1'b0),
      .dma_seq_error           (dma_error),
      .dma_seq_timeout         (1'b0),
      .dma_seq_rx_overrun      (1'b0),
      .seq_rf_request          (rf_request),
      .seq_rf_mode             (rf_mode),
      .seq_rf_tag              (rf_tag),
      .rf_seq_timeout          (rf_timeout),
      .rf_seq_timeout_tag      (rf_timeout_tag)
  );

  mnr_rf_ctrl u_rf (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .seq_rf_request    (rf_request),
      .seq_rf_mode       (rf_mode),
      .seq_rf_tag        (rf_tag),
      .agc_rf_request    (1'b0),
      .agc_rf_gain       ('0),
      .mnr_rf_valid      (rf_valid),
      .rf_mnr_ready      (rf_ready),
      .mnr_rf_gain       (rf_gain),
      .mnr_rf_mode       (rf_port_mode),
      .rf_all_settle     (rf_settle),
      .rf_all_accept     (rf_accept),
      .rf_all_pending    (rf_pending),
      .rf_seq_timeout    (rf_timeout),
      .rf_seq_timeout_tag(rf_timeout_tag)
  );

  always @(posedge clk) rf_ready <= ($urandom_range(0, 99) < 50);

  // Counted events, interrupts, records and advances
  int none[$];
  int counts[NUM_COUNTERS];
  int irqs[NUM_IRQS];
  int base_counts[NUM_COUNTERS];
  int base_irqs[NUM_IRQS];
  longint advance_total;
  int records_written;
  int record_clears;
  mnr_record_t records[ROUND_MESSAGES_MAX];
  bit lock_expected[ROUND_MESSAGES_MAX];
  logic [ROUND_OFFSET_WIDTH-1:0] offsets[$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        if (events[index]) counts[index]++;
        if (extra_events[index]) counts[index]++;
      end
      for (int index = 0; index < NUM_IRQS; index++) if (irq_set[index]) irqs[index]++;
      if (counter_advance) advance_total += longint'(counter_amount);
      if (round_start) begin
        record_clears++;
        foreach (records[index]) records[index] = '0;
      end
      if (record_write) begin
        records_written++;
        records[record_message] = record;
      end
      if (dma_tx_start || dma_rx_start) offsets.push_back(dma_buf_offset);
    end
  end

  // Check ROUND_STATUS.MESSAGE in every clock
  // MESSAGE is 0 from the first busy clock after ROUND_START and steps by one
  // in the first clock of SEQ_ROUND_NEXT. Checking every clock catches a step
  // that comes late or never, which the end value alone does not show.
  int expected_message = 0;
  int message_steps = 0;
  int message_errors = 0;
  bit message_matched = 1'b1;
  mnr_seq_state_t previous_state = SEQ_IDLE;
  bit previous_round_start = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      expected_message = 0;
      previous_state = SEQ_IDLE;
      previous_round_start = 1'b0;
    end else begin
      if (state != SEQ_IDLE && previous_state == SEQ_IDLE && previous_round_start) begin
        expected_message = 0;
      end else if (state == SEQ_ROUND_NEXT && previous_state != SEQ_ROUND_NEXT) begin
        expected_message++;
        message_steps++;
      end

      if (int'(round_status.message) != expected_message) begin
        if (message_matched) begin
          message_errors++;
          mnr_tb_log::error("message", $sformatf(
                            "ROUND_STATUS.MESSAGE %0d in state %s, expected %0d",
                            round_status.message,
                            state.name(),
                            expected_message
                            ));
        end
        message_matched = 1'b0;
      end else begin
        message_matched = 1'b1;
      end

      previous_state = state;
      previous_round_start = cmd.round_start;
    end
  end

  // Launch and timestamp offset of the own transmitter, from the specification
  function automatic longint tx_offset_units();
    return 64 * 8 * longint'(cfg.code_len) * (longint'(cfg.pre_symbols) + 8) + 192 +
        longint'(cfg.tx_ant_delay);
  endfunction

  // Transmitter stand-in, late rule and start from the specification
  tx_mode_t tx_mode = TX_NORMAL;
  int arms;
  logic [TIME_WIDTH-1:0] arm_launches[$];
  logic [TIME_WIDTH-1:0] tx_timestamps[$];

  initial begin
    forever begin
      @(posedge clk);
      tx_status <= '0;
      if (!rst_n || !tx_arm.arm) continue;
      arms++;
      arm_launches.push_back(tx_arm.launch_time);
      tx_busy <= 1'b1;
      if (time_diff(tx_arm.launch_time, time_now) < TIME_WIDTH'(Unit * TX_LEAD_CLOCKS)) begin
        @(posedge clk);
        tx_status.late <= 1'b1;
        tx_busy <= 1'b0;
        continue;
      end
      if (tx_mode == TX_SILENT) begin
        wait_abort();
        continue;
      end
      while (time_diff(
          tx_arm.launch_time, time_now
      ) >= TIME_WIDTH'(Unit * (TX_LEAD_CLOCKS + 1))) begin
        @(posedge clk);
        tx_status <= '0;
        if (tx_abort) break;
      end
      if (tx_abort) begin
        tx_busy <= 1'b0;
        continue;
      end
      tx_status.started   <= 1'b1;
      tx_status.timestamp <= arm_launches[$] + TIME_WIDTH'(tx_offset_units());
      tx_timestamps.push_back(arm_launches[$] + TIME_WIDTH'(tx_offset_units()));
      for (int clock = 0; clock < TxRunClocks; clock++) begin
        @(posedge clk);
        tx_status <= '0;
        if (tx_abort) break;
      end
      if (!tx_abort) tx_status.done <= 1'b1;
      tx_busy <= 1'b0;
    end
  end

  task automatic wait_abort();
    do @(posedge clk); while (!tx_abort && rst_n);
    repeat (2) @(posedge clk);
    tx_busy <= 1'b0;
  endtask

  // Receive path stand-in, one planned frame per receiver enable
  rx_kind_t rx_plan[$];

  // Clocks a failing header waits after the confirmation, past the window when large
  int header_hold = 0;
  logic [TIME_WIDTH-1:0] rx_timestamps[$];
  logic [TIME_WIDTH-1:0] enable_times[$];
  logic rx_enable_q = 1'b0;

  always @(posedge clk) rx_enable_q <= rx_enable;

  task automatic rx_wait(int clocks, output bit stopped);
    stopped = 0;
    repeat (clocks) begin
      @(posedge clk);
      rx_event <= '0;
      rx_result.ts_valid <= 1'b0;
      rx_result.valid <= 1'b0;
      if (!rx_enable) begin
        stopped = 1;
        return;
      end
    end
  endtask

  task automatic rx_frame(rx_kind_t kind);
    bit stopped;
    logic [TIME_WIDTH-1:0] rmarker;
    rx_wait(StepClocks, stopped);
    if (stopped) return;
    if (kind == RX_SILENT) begin
      do rx_wait(1, stopped); while (!stopped);
      return;
    end
    if (kind == RX_CLOSED) begin
      rx_event.window_closed <= 1'b1;
      rx_wait(1, stopped);
      return;
    end
    rx_event.detect <= 1'b1;
    rx_wait(StepClocks, stopped);
    if (stopped || kind == RX_NO_DELIMITER) begin
      do rx_wait(1, stopped); while (!stopped);
      return;
    end
    rx_event.delim_confirm <= 1'b1;
    rmarker = time_now - TIME_WIDTH'($urandom_range(0, 5000));
    rx_wait(StepClocks, stopped);
    if (stopped) return;
    if (kind inside {RX_HEADER_BAD, RX_LOCK_HEADER, RX_LOCK_HEADER_DMA}) begin
      rx_wait(header_hold, stopped);
      if (stopped) return;
    end
    if (kind inside {RX_LOCK_HEADER, RX_LOCK_HEADER_DMA, RX_LOCK_RETURN}) begin
      lock_in_header(kind, rmarker);
    end else begin
      if (kind == RX_HEADER_RETURN) begin
        rx_result.timestamp <= rmarker;
        rx_result.ts_valid  <= 1'b1;
        rx_result.fp_power  <= 32'(rmarker);
        rx_timestamps.push_back(rmarker);
        rx_wait(3, stopped);
        if (stopped) return;
      end
      rx_event.header_done <= 1'b1;
      rx_event.header_ok <= !(kind inside {RX_HEADER_BAD, RX_HEADER_RETURN});
      rx_result.header <= 16'd5;
      rx_wait(1, stopped);
    end
    if (stopped || kind inside {RX_HEADER_BAD, RX_LOCK_HEADER, RX_LOCK_HEADER_DMA}) return;

    // Search on with the enable held, as after the sequencer's return, and
    // present the next planned frame with the results cleared
    if (kind inside {RX_HEADER_RETURN, RX_LOCK_RETURN}) begin
      rx_timestamps.pop_back();
      rx_result.lock_lost <= 1'b0;
      rx_frame(rx_plan.pop_front());
      return;
    end

    // Payload DMA, then the result groups
    repeat (10) @(posedge clk);
    dma_rx_done <= 1'b1;
    @(posedge clk);
    dma_rx_done <= 1'b0;
    if (kind == RX_NO_RESULT) begin
      do rx_wait(1, stopped); while (!stopped);
      return;
    end
    rx_wait(StepClocks, stopped);
    if (stopped) return;
    rx_result.timestamp <= rmarker;
    rx_result.ts_valid <= 1'b1;
    rx_result.tamper <= kind == RX_TAMPER;
    rx_result.unverified <= kind == RX_UNVERIFIED;
    rx_result.sts_checked <= kind != RX_UNVERIFIED;
    rx_result.fp_power <= 32'(rmarker);
    rx_result.angle <= 16'(rmarker);
    rx_result.fp_tap <= 10'(rmarker);
    rx_timestamps.push_back(rmarker);
    rx_wait(3, stopped);
    if (stopped) return;
    rx_result.valid <= 1'b1;
    rx_result.header_ok <= 1'b1;
    rx_result.payload_ok <= kind != RX_LOCK_PAYLOAD;
    rx_result.lock_lost <= kind == RX_LOCK_PAYLOAD;
    rx_event.fp_done <= 1'b1;
    rx_wait(1, stopped);
  endtask

  // Loss of lock before the header result, as the receive path presents it
  // The timestamp group goes out first, and the header end comes with the
  // header group in one clock. LOCK_LOST stays high on the port afterwards,
  // as the receive path holds it until the next enable.
  task automatic lock_in_header(rx_kind_t kind, logic [TIME_WIDTH-1:0] rmarker);
    bit stopped;
    rx_result.timestamp <= rmarker;
    rx_result.ts_valid <= 1'b1;
    rx_result.tamper <= 1'b0;
    rx_result.unverified <= 1'b0;
    rx_result.sts_checked <= 1'b1;
    rx_result.fp_power <= 32'(rmarker);
    rx_result.angle <= 16'(rmarker);
    rx_result.fp_tap <= 10'(rmarker);
    rx_timestamps.push_back(rmarker);
    rx_wait(3, stopped);
    if (stopped) return;
    rx_event.header_done <= 1'b1;
    rx_event.header_ok <= 1'b0;
    rx_result.valid <= 1'b1;
    rx_result.header_ok <= 1'b0;
    rx_result.payload_ok <= 1'b0;
    rx_result.lock_lost <= 1'b1;
    rx_result.header <= '0;
    dma_error <= kind == RX_LOCK_HEADER_DMA;
    @(posedge clk);
    dma_error <= 1'b0;
    rx_event <= '0;
    rx_result.valid <= 1'b0;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n || !rx_enable || rx_enable_q) continue;
      enable_times.push_back(time_now);
      if (rx_plan.size() == 0) begin
        mnr_tb_log::error("rx", "receiver enabled without a planned frame");
        continue;
      end
      rx_frame(rx_plan.pop_front());
    end
  end

  // Helpers
  function automatic void snapshot();
    base_counts = counts;
    base_irqs = irqs;
    advance_total = 0;
    records_written = 0;
    record_clears = 0;
    arms = 0;
    arm_launches.delete();
    tx_timestamps.delete();
    rx_timestamps.delete();
    enable_times.delete();
    offsets.delete();
    rx_plan.delete();
    foreach (lock_expected[index]) lock_expected[index] = 1'b0;
  endfunction

  function automatic void expect_outcome(string name, int counted[$], int raised[$]);
    int want[NUM_COUNTERS];
    bit want_irq[NUM_IRQS];
    foreach (counted[index]) want[counted[index]]++;
    foreach (raised[index]) want_irq[raised[index]] = 1;
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      if (counts[index] - base_counts[index] != want[index]) begin
        mnr_tb_log::error(name, $sformatf(
                          "counter %0d moved by %0d, expected %0d",
                          index,
                          counts[index] - base_counts[index],
                          want[index]
                          ));
      end
    end
    for (int index = 0; index < NUM_IRQS; index++) begin
      int raised_count = irqs[index] - base_irqs[index];
      if (index == IRQ_ERROR) continue;
      if ((raised_count != 0) != want_irq[index] || raised_count > 1) begin
        mnr_tb_log::error(name, $sformatf("interrupt %0d raised %0d times", index, raised_count));
      end
    end
  endfunction

  function automatic void expect_status(string name, bit complete, int message, int cause);
    if (round_status.active || round_status.complete != complete ||
        round_status.failed != !complete || int'(round_status.message) != message ||
        (!complete && int'(round_status.cause) != cause)) begin
      mnr_tb_log::error(name, $sformatf(
                        "round status active %0d complete %0d failed %0d message %0d cause %0d",
                        round_status.active,
                        round_status.complete,
                        round_status.failed,
                        round_status.message,
                        round_status.cause
                        ));
    end
  endfunction

  function automatic void expect_advance(string name, int messages);
    if (advance_total != 32 * messages) begin
      mnr_tb_log::error(name, $sformatf(
                        "counter advanced by %0d blocks, expected %0d", advance_total, 32 * messages
                        ));
    end
  endfunction

  task automatic settle(int clocks);
    repeat (clocks) @(posedge clk);
    #1;
  endtask

  task automatic wait_idle(string name, int limit);
    int waited = 0;
    while (busy) begin
      @(posedge clk);
      #1;
      if (++waited > limit) begin
        mnr_tb_log::error(name, $sformatf("still busy in state %0d", state));
        return;
      end
    end
  endtask

  task automatic issue(mnr_cmd_t bits);
    repeat (3) @(posedge clk);
    cmd <= bits;
    @(posedge clk);
    cmd <= '0;
    #1;
  endtask

  function automatic void default_config();
    cfg = '0;
    cfg.code_len = 7'd31;
    cfg.p_ref = 10'd64;
    cfg.pre_symbols = 13'd16;
    cfg.sts_pulses = 13'd128;
    cfg.rx_window = 16'd8;
    cfg.round_rx_window = 16'd8;
    cfg.rx_delim_limit = 13'd8;
    cfg.rx_buf_len = 11'd10;
    cfg.rf_gain = 6'd32;
    cfg.rf_settle = 16'd10;
    cfg.acq_block = 6'd1;
    cfg.bus_timeout = 16'd100;
    cfg.tx_header = 16'd5;
    cfg.tx_ant_delay = 16'd100;
    cfg.round_reply_delay = 32'(ReplyDelay);
    cfg.round_rx_delay = 32'd0;
    cfg.round_buf_stride = 16'h0100;
  endfunction

  // Message m is sent by the initiator when m is even
  function automatic bit own_transmit(bit responder, int message);
    return (message % 2 == 0) != responder;
  endfunction

  // Times of a completed round against the descriptor
  function automatic void check_times(string name, bit responder, int messages);
    int tx_index = 0;
    int rx_index = 0;
    logic [TIME_WIDTH-1:0] previous = '0;
    for (int message = 0; message < messages; message++) begin
      logic [TIME_WIDTH-1:0] stamp;
      if (own_transmit(responder, message)) begin
        if (tx_index >= tx_timestamps.size()) begin
          mnr_tb_log::error(name, $sformatf("message %0d never sent", message));
          return;
        end
        stamp = tx_timestamps[tx_index];
        if (message != 0) begin
          longint reply = longint'(time_diff(stamp, previous));
          if (reply < ReplyDelay || reply >= ReplyDelay + UNITS_PER_SAMPLE) begin
            mnr_tb_log::error(name, $sformatf(
                              "message %0d replied after %0d units, expected %0d to %0d",
                              message,
                              reply,
                              ReplyDelay,
                              ReplyDelay + UNITS_PER_SAMPLE - 1
                              ));
          end
          if (arm_launches[tx_index][5:0] != '0) begin
            mnr_tb_log::error(name, "reply launch not sample aligned");
          end
        end
        tx_index++;
      end else begin
        if (rx_index >= rx_timestamps.size()) begin
          mnr_tb_log::error(name, $sformatf("message %0d never received", message));
          return;
        end
        stamp = rx_timestamps[rx_index];

        // The receiver of a later message is enabled from the first clock at or past its time
        if (message != 0) begin
          longint opened = longint'(time_diff(
              enable_times[rx_index], previous + TIME_WIDTH'(cfg.round_rx_delay)
          ));
          if (opened < 0 || opened >= Unit) begin
            mnr_tb_log::error(name, $sformatf(
                              "message %0d window opened %0d units after its time", message, opened
                              ));
          end
        end
        rx_index++;
      end
      if (records[message].lock_lost != lock_expected[message] ||
          records[message].payload_ok == lock_expected[message] && !own_transmit(
              responder, message
          )) begin
        mnr_tb_log::error(name, $sformatf(
                          "record %0d: LOCK_LOST %0d PAYLOAD_OK %0d, expected %0d %0d",
                          message,
                          records[message].lock_lost,
                          records[message].payload_ok,
                          lock_expected[message],
                          !lock_expected[message]
                          ));
      end
      if (records[message].timestamp != stamp || !records[message].valid ||
          records[message].transmit != own_transmit(
              responder, message
          )) begin
        mnr_tb_log::error(name, $sformatf(
                          "record %0d: timestamp %0h valid %0d transmit %0d, expected %0h",
                          message,
                          records[message].timestamp,
                          records[message].valid,
                          records[message].transmit,
                          stamp
                          ));
      end
      previous = stamp;
    end

    // Buffers step by the stride for every message
    foreach (offsets[index]) begin
      if (offsets[index] != ROUND_OFFSET_WIDTH'(index * int'(cfg.round_buf_stride))) begin
        mnr_tb_log::error(name, $sformatf("message %0d buffer offset %0h", index, offsets[index]));
      end
    end
  endfunction

  // Whole rounds in every role
  task automatic scenario_complete();
    string name;
    for (int role = 0; role < 4; role++) begin
      bit responder = role[0];
      bit double_sided = role[1];
      int messages = double_sided ? 3 : 2;
      name = $sformatf(
          "complete_%s_%s",
          responder ? "responder" : "initiator",
          double_sided ? "double" : "single"
      );
      mnr_tb_log::info(TestName, {name, ": every message of the round"});
      default_config();
      cfg.round_responder = responder;
      cfg.round_double_sided = double_sided;
      snapshot();
      for (int message = 0; message < messages; message++) begin
        if (!own_transmit(responder, message)) rx_plan.push_back(RX_GOOD);
      end
      issue('{round_start: 1'b1, default: 1'b0});
      wait_idle(name, 60_000);
      settle(2);
      expect_outcome(name, none, {IRQ_ROUND_DONE});
      expect_status(name, 1, messages - 1, 0);
      expect_advance(name, messages);
      check_times(name, responder, messages);
      if (records_written != messages || record_clears != 1) begin
        mnr_tb_log::error(name, $sformatf(
                          "%0d records written, %0d clears", records_written, record_clears));
      end
    end
  endtask

  // A message lost in each receive position, and the other receive failures
  task automatic run_failure(string name, bit responder, bit double_sided, int lost, rx_kind_t kind,
                             int cause, int counted[$], int limit);
    int messages = double_sided ? 3 : 2;
    mnr_tb_log::info(TestName, {name, ": round ends with its cause"});
    default_config();
    cfg.round_responder = responder;
    cfg.round_double_sided = double_sided;
    cfg.tamper_policy = 1'b1;
    header_hold = WindowPassClocks;
    snapshot();
    for (int message = 0; message <= lost; message++) begin
      if (!own_transmit(responder, message)) rx_plan.push_back(message == lost ? kind : RX_GOOD);
    end
    issue('{round_start: 1'b1, default: 1'b0});
    wait_idle(name, limit);
    settle(2);
    expect_outcome(name, counted, {IRQ_ROUND_DONE});
    expect_status(name, 0, lost, cause);
    expect_advance(name, messages);
    if (records_written != lost + 1) begin
      mnr_tb_log::error(name, $sformatf("%0d records written", records_written));
    end
    for (int message = 0; message < lost; message++) begin
      if (!records[message].valid || records[message].lock_lost) begin
        mnr_tb_log::error(name, $sformatf(
                          "record %0d of a finished message: valid %0d LOCK_LOST %0d",
                          message,
                          records[message].valid,
                          records[message].lock_lost
                          ));
      end
    end
    if (records[lost].valid != (kind inside {RX_TAMPER, RX_UNVERIFIED})) begin
      mnr_tb_log::error(name, $sformatf("record %0d valid %0d", lost, records[lost].valid));
    end
    check_lost_lock(name, lost, kind inside {RX_LOCK_HEADER, RX_LOCK_HEADER_DMA});
    header_hold = 0;
  endtask

  // A header error inside the receive window returns to acquisition, and the
  // next frame of the same window completes the round
  task automatic run_return(string name, bit responder, rx_kind_t kind);
    int messages = 3;
    int lost = responder ? 0 : 1;
    mnr_tb_log::info(TestName, {name, ": message returns to acquisition and completes"});
    default_config();
    cfg.round_responder = responder;
    cfg.round_double_sided = 1'b1;
    snapshot();
    for (int message = 0; message < messages; message++) begin
      if (!own_transmit(responder, message)) begin
        if (message == lost) rx_plan.push_back(kind);
        rx_plan.push_back(RX_GOOD);
      end
    end
    issue('{round_start: 1'b1, default: 1'b0});
    wait_idle(name, 60_000);
    settle(2);
    expect_outcome(name, {HeaderError}, {IRQ_ROUND_DONE});
    expect_status(name, 1, messages - 1, 0);
    expect_advance(name, messages);
    check_times(name, responder, messages);
    if (records_written != messages) begin
      mnr_tb_log::error(name, $sformatf("%0d records written", records_written));
    end
  endtask

  // Header group of a loss of lock in the record of the failed message
  function automatic void check_lost_lock(string name, int lost, bit lock);
    mnr_record_t record = records[lost];
    if (record.lock_lost != lock) begin
      mnr_tb_log::error(name, $sformatf(
                        "record %0d LOCK_LOST %0d, expected %0d", lost, record.lock_lost, lock));
    end
    if (!lock) return;
    if (record.header_ok || record.payload_ok || !record.sts_checked || record.transmit ||
        rx_timestamps.size() == 0 || record.timestamp != rx_timestamps[$]) begin
      mnr_tb_log::error(name, $sformatf(
                        "record %0d: HEADER_OK %0d PAYLOAD_OK %0d STS_CHECKED %0d timestamp %0h",
                        lost,
                        record.header_ok,
                        record.payload_ok,
                        record.sts_checked,
                        record.timestamp
                        ));
    end
  endfunction

  task automatic scenario_lost();
    run_failure("lost_poll", 1, 1, 0, RX_CLOSED, RxTimeout, {RxTimeout}, 20_000);
    run_failure("lost_response", 0, 1, 1, RX_CLOSED, RxTimeout, {RxTimeout}, 20_000);
    run_failure("lost_final", 1, 1, 2, RX_CLOSED, RxTimeout, {RxTimeout}, 40_000);
    run_failure("lost_response_single", 0, 0, 1, RX_CLOSED, RxTimeout, {RxTimeout}, 20_000);
    run_failure("silent_response", 0, 1, 1, RX_SILENT, RxTimeout, {RxTimeout}, 40_000);
    run_failure("no_delimiter", 1, 1, 2, RX_NO_DELIMITER, DelimTimeout, {DelimTimeout}, 60_000);
    run_failure("header_error", 0, 1, 1, RX_HEADER_BAD, HeaderError, {HeaderError}, 20_000);
    run_failure("no_first_path", 1, 0, 0, RX_NO_RESULT, RxTimeout, {RxTimeout}, 20_000);
    run_failure("tamper_stops", 1, 1, 0, RX_TAMPER, Tamper, {Tamper}, 20_000);
    run_failure("unverified_stops", 0, 1, 1, RX_UNVERIFIED, Unverified, {Unverified}, 20_000);
    run_failure("lock_header", 0, 1, 1, RX_LOCK_HEADER, HeaderError, {HeaderError}, 20_000);
    run_failure("lock_header_poll", 1, 1, 0, RX_LOCK_HEADER, HeaderError, {HeaderError}, 20_000);
    run_failure("lock_header_dma_error", 1, 1, 2, RX_LOCK_HEADER_DMA, DmaError, {DmaError}, 60_000);
    run_return("header_error_return", 0, RX_HEADER_RETURN);
    run_return("lock_header_return", 1, RX_LOCK_RETURN);
  endtask

  // A loss of lock in the payload keeps the message and the round going
  // The poll loses lock and the final is clean, while the port still shows the
  // poll's LOCK_LOST until the final's header group.
  task automatic scenario_lock_payload();
    string name = "lock_payload";
    mnr_tb_log::info(TestName, {name, ": LOCK_LOST in a valid record, round goes on"});
    default_config();
    cfg.round_responder = 1'b1;
    cfg.round_double_sided = 1'b1;
    cfg.tamper_policy = 1'b1;
    snapshot();
    rx_plan.push_back(RX_LOCK_PAYLOAD);
    rx_plan.push_back(RX_GOOD);
    lock_expected[0] = 1'b1;
    issue('{round_start: 1'b1, default: 1'b0});
    wait_idle(name, 60_000);
    settle(2);
    expect_outcome(name, {PayloadError}, {IRQ_ROUND_DONE});
    expect_status(name, 1, 2, 0);
    expect_advance(name, 3);
    if (!records[0].header_ok) mnr_tb_log::error(name, "record 0 lost HEADER_OK");
    check_times(name, 1, 3);
  endtask

  // Without the policy bit a tampered poll is flagged and answered
  task automatic scenario_tamper_flag();
    string name = "tamper_flag";
    mnr_tb_log::info(TestName, {name, ": flagged frame, round goes on"});
    default_config();
    cfg.round_responder = 1'b1;
    snapshot();
    rx_plan.push_back(RX_TAMPER);
    issue('{round_start: 1'b1, default: 1'b0});
    wait_idle(name, 60_000);
    settle(2);
    expect_outcome(name, {Tamper}, {IRQ_ROUND_DONE});
    expect_status(name, 1, 1, 0);
    if (!records[0].tamper || !records[0].valid) mnr_tb_log::error(name, "record 0 not flagged");
    check_times(name, 1, 2);
  endtask

  // Reply time already passed when the poll is done
  task automatic scenario_late_reply();
    string name = "late_reply";
    mnr_tb_log::info(TestName, {name, ": LATE_TX on the reply"});
    default_config();
    cfg.round_responder = 1'b1;
    cfg.round_double_sided = 1'b1;
    cfg.round_reply_delay = 32'(tx_offset_units() + 64 * Unit);
    snapshot();
    rx_plan.push_back(RX_GOOD);
    issue('{round_start: 1'b1, default: 1'b0});
    wait_idle(name, 20_000);
    settle(2);
    expect_outcome(name, {LateTx}, {IRQ_ROUND_DONE});
    expect_status(name, 0, 1, LateTx);
    expect_advance(name, 3);
    if (arms != 0) mnr_tb_log::error(name, "a late reply was armed");
  endtask

  // Transmitter that never starts, left by the launch bound
  task automatic scenario_tx_bound();
    string name = "tx_bound";
    mnr_tb_log::info(TestName, {name, ": reply never started"});
    default_config();
    cfg.round_responder = 1'b1;
    tx_mode = TX_SILENT;
    snapshot();
    rx_plan.push_back(RX_GOOD);
    issue('{round_start: 1'b1, default: 1'b0});
    wait_idle(name, 20_000);
    settle(2);
    tx_mode = TX_NORMAL;
    expect_outcome(name, {LateTx}, {IRQ_ROUND_DONE});
    expect_status(name, 0, 1, LateTx);
    expect_advance(name, 2);
  endtask

  // Abort in every state of a double-sided round
  task automatic abort_in(mnr_seq_state_t target, int occurrence, bit responder);
    string name = $sformatf("abort_%s_%0d", target.name(), occurrence);
    int seen = 0;
    int waited = 0;
    int clocks = 0;
    mnr_seq_state_t previous = SEQ_IDLE;
    mnr_tb_log::info(TestName, {name, ": abort returns to idle"});
    default_config();
    cfg.round_responder = responder;
    cfg.round_double_sided = 1'b1;
    snapshot();
    repeat (2) rx_plan.push_back(RX_GOOD);
    issue('{round_start: 1'b1, default: 1'b0});

    // Wait for the state, then abort within its first clock
    forever begin
      if (state == target && previous != target) seen++;
      if (seen == occurrence) break;
      previous = state;
      @(posedge clk);
      #1;
      if (++waited > 60_000) begin
        mnr_tb_log::error(name, "state never reached");
        return;
      end
    end
    cmd = '{abort: 1'b1, default: 1'b0};
    @(posedge clk);
    #1;
    cmd = '0;
    while (busy) begin
      @(posedge clk);
      #1;
      clocks++;
      if (clocks > AbortLimitClocks) break;
    end
    if (clocks > AbortLimitClocks) begin
      mnr_tb_log::error(name, $sformatf("not idle within %0d clocks", AbortLimitClocks));
      wait_idle(name, 10_000);
    end
    settle(40);
    rx_plan.delete();
    expect_outcome(name, {Abort}, {IRQ_ABORT_DONE});
    expect_status(name, 0, int'(round_status.message), 12);
    expect_advance(name, 3);
    if (rx_enable || rf_port_mode != 2'd0 && !rf_pending) begin
      mnr_tb_log::error(name, "receiver or radio left on");
    end
  endtask

  task automatic scenario_abort();
    abort_in(SEQ_TX_WAIT, 1, 0);
    abort_in(SEQ_TX_RUN, 1, 0);
    abort_in(SEQ_ROUND_NEXT, 1, 0);
    abort_in(SEQ_RX_WAIT, 1, 0);
    abort_in(SEQ_RX_PREAMBLE, 1, 0);
    abort_in(SEQ_RX_DELIMITER, 1, 0);
    abort_in(SEQ_RX_HEADER, 1, 0);
    abort_in(SEQ_RX_PAYLOAD, 1, 0);
    abort_in(SEQ_RX_FIRST_PATH, 1, 0);
    abort_in(SEQ_ROUND_NEXT, 2, 0);
    abort_in(SEQ_TX_WAIT, 2, 0);
    abort_in(SEQ_TX_RUN, 2, 0);
    abort_in(SEQ_RX_PREAMBLE, 1, 1);
    abort_in(SEQ_ROUND_NEXT, 1, 1);
    abort_in(SEQ_TX_WAIT, 1, 1);
    abort_in(SEQ_RX_WAIT, 1, 1);
    abort_in(SEQ_RX_FIRST_PATH, 2, 1);
  endtask

  // Refused round starts
  task automatic scenario_refusals();
    string name = "round_refused";
    mnr_tb_log::info(TestName, {name, ": start while busy, with another start, bad sequence"});
    default_config();
    cfg.round_responder = 1'b1;
    snapshot();
    rx_plan.push_back(RX_CLOSED);
    issue('{round_start: 1'b1, default: 1'b0});
    issue('{round_start: 1'b1, default: 1'b0});
    wait_idle(name, 20_000);
    issue('{round_start: 1'b1, tx_start: 1'b1, default: 1'b0});
    cfg.sts_pulses = 13'd192;
    issue('{round_start: 1'b1, default: 1'b0});
    settle(4);
    if (busy) mnr_tb_log::error(name, "a refused round started");
    expect_outcome(name, {13, 13, 13, RxTimeout}, {IRQ_ROUND_DONE});
  endtask

  // Watchdog and run
  initial begin
    mnr_tb_log::test_name = TestName;
    wait (cycle >= longint'(WatchdogCycles));
    mnr_tb_log::fail("watchdog expired");
  end

  initial begin
    default_config();
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    settle(10);

    scenario_complete();
    scenario_lost();
    scenario_tamper_flag();
    scenario_lock_payload();
    scenario_late_reply();
    scenario_tx_bound();
    scenario_abort();
    scenario_refusals();

    // Report the MESSAGE checks, which must have seen steps inside rounds
    mnr_tb_log::info(TestName, $sformatf(
                     "ROUND_STATUS.MESSAGE checked in every clock, %0d steps, %0d mismatches",
                     message_steps,
                     message_errors
                     ));
    if (message_steps == 0) mnr_tb_log::error("message", "no MESSAGE step was seen");
    mnr_tb_log::finish();
  end

endmodule
