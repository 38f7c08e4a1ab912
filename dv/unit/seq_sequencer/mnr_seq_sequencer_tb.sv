// Sequencer unit testbench

`timescale 1ns / 1ps

`include "mnr_tb_log.svh"

module mnr_seq_sequencer_tb;
  import mnr_pkg::*;

  localparam string TestName = "seq_sequencer";
  localparam int WatchdogCycles = 1_500_000;
  localparam int Unit = UNITS_PER_CLOCK;
  localparam int ArmLead = TX_LEAD_CLOCKS + TX_ARM_CLOCKS;

  // Event counter indexes in register order
  localparam int RxTimeout = 0;
  localparam int DelimTimeout = 1;
  localparam int HeaderError = 2;
  localparam int PayloadError = 3;
  localparam int LateTx = 6;
  localparam int TxUnderrun = 7;
  localparam int RxOverrun = 8;
  localparam int DmaError = 9;
  localparam int DmaTimeout = 10;
  localparam int Abort = 12;
  localparam int ConfigError = 13;

  typedef enum {
    TX_NORMAL,
    TX_SILENT,
    TX_NO_DONE,
    TX_UNDERRUN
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
  logic [TIME_WIDTH-1:0] time_jump;
  bit jump_request = 0;
  always @(posedge clk) begin
    if (jump_request) begin
      time_now <= time_jump;
      jump_request = 0;
    end else begin
      time_now <= time_now + TIME_WIDTH'(Unit);
    end
  end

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
  mnr_round_status_t round_status;
  logic round_start;
  logic record_write;
  logic [ROUND_MESSAGE_WIDTH-1:0] record_message;
  mnr_record_t record;
  logic [ROUND_OFFSET_WIDTH-1:0] dma_buf_offset;
  logic rf_tag;
  logic rf_timeout_tag;
  logic [NUM_IRQS-1:0] irq_set;
  logic rx_start;
  logic counter_advance;
  logic [COUNTER_WIDTH-1:0] counter_amount;
  mnr_tx_arm_t tx_arm;
  logic tx_abort;
  mnr_tx_status_t tx_status = '0;
  logic tx_config_error = 1'b0;
  logic tx_busy = 1'b0;
  logic rx_enable;
  logic rx_reacquire;
  logic rx_dump_start;
  mnr_rx_event_t rx_event = '0;
  mnr_rx_result_t rx_result = '0;
  logic rx_dump_done = 1'b0;
  logic dma_tx_start;
  logic [PAYLOAD_LENGTH_WIDTH-1:0] dma_tx_length;
  logic dma_dump_start;
  logic [15:0] dma_dump_words;
  logic dma_rx_start;
  logic [PAYLOAD_LENGTH_WIDTH-1:0] dma_rx_length;
  logic dma_abort;
  logic dma_dump_done = 1'b0;
  logic dma_dump_failed = 1'b0;
  logic dma_rx_done = 1'b0;
  logic dma_rx_failed = 1'b0;
  logic dma_error = 1'b0;
  logic dma_timeout = 1'b0;
  logic dma_rx_overrun = 1'b0;
  logic rf_request;
  logic [1:0] rf_mode;
  logic rf_timeout;
  logic rf_valid;
  logic rf_ready;
  logic [RF_GAIN_WIDTH-1:0] rf_gain;
  logic [1:0] rf_port_mode;
  logic rf_settle;
  logic rf_accept;
  logic rf_pending;
  logic [TIME_WIDTH-1:0] timebase_now;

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
      .tx_seq_config_error     (tx_config_error),
      .tx_seq_busy             (tx_busy),
      .seq_rx_enable           (rx_enable),
      .seq_rx_reacquire        (rx_reacquire),
      .seq_rx_dump_start       (rx_dump_start),
      .rx_seq_event            (rx_event),
      .rx_seq_result           (rx_result),
      .rx_seq_dump_done        (rx_dump_done),
      .seq_dma_tx_start        (dma_tx_start),
      .seq_dma_tx_length       (dma_tx_length),
      .seq_dma_dump_start      (dma_dump_start),
      .seq_dma_dump_words      (dma_dump_words),
      .seq_dma_rx_start        (dma_rx_start),
      .seq_dma_rx_length       (dma_rx_length),
      .seq_dma_buf_offset      (dma_buf_offset),
      .seq_dma_abort           (dma_abort),
      .dma_seq_dump_done       (dma_dump_done),
      .dma_seq_dump_failed     (dma_dump_failed),
      .dma_seq_rx_done         (dma_rx_done),
      .dma_seq_rx_failed       (dma_rx_failed),
      .dma_seq_error           (dma_error),
      .dma_seq_timeout         (dma_timeout),
      .dma_seq_rx_overrun      (dma_rx_overrun),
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

  mnr_timebase u_timebase (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_timebase_load (1'b0),
      .regs_timebase_value('0),
      .timebase_all_now   (timebase_now)
  );

  // Counted events and interrupts
  int none[$];
  int counts[NUM_COUNTERS];
  int irqs[NUM_IRQS];
  int base_counts[NUM_COUNTERS];
  int base_irqs[NUM_IRQS];
  int reacquires;
  int captures;
  int rx_starts;
  int tx_aborts;
  int dma_aborts;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        if (events[index]) counts[index]++;
        if (extra_events[index]) counts[index]++;
      end
      for (int index = 0; index < NUM_IRQS; index++) if (irq_set[index]) irqs[index]++;
      if (rx_reacquire) reacquires++;
      if (sts_capture) captures++;
      if (rx_start) rx_starts++;
      if (tx_abort) tx_aborts++;
      if (dma_abort) dma_aborts++;
    end
  end

  // RF port with random ready, or stalled
  bit rf_stall = 0;
  always @(posedge clk) rf_ready <= !rf_stall && ($urandom_range(0, 99) < 50);

  // Transmitter stand-in, late rule and start from the specification
  tx_mode_t tx_mode = TX_NORMAL;
  int tx_run_clocks = 200;
  longint unsigned arm_cycle;
  logic [TIME_WIDTH-1:0] arm_launch;
  int arms;
  logic [TIME_WIDTH-1:0] start_time;

  initial begin
    forever begin
      @(posedge clk);
      tx_status <= '0;
      if (!rst_n || !tx_arm.arm) continue;
      arm_cycle  = cycle;
      arm_launch = tx_arm.launch_time;
      arms++;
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
          arm_launch, time_now
      ) >= TIME_WIDTH'(Unit * (TX_LEAD_CLOCKS + 1))) begin
        @(posedge clk);
        tx_status <= '0;
        if (tx_abort) break;
      end
      if (tx_abort) begin
        tx_busy <= 1'b0;
        continue;
      end
      start_time = time_now;
      tx_status.started   <= 1'b1;
      tx_status.timestamp <= arm_launch;
      if (tx_mode == TX_NO_DONE) begin
        @(posedge clk);
        tx_status <= '0;
        wait_abort();
        continue;
      end
      for (int clock = 0; clock < tx_run_clocks; clock++) begin
        @(posedge clk);
        tx_status <= '0;
        if (tx_abort) break;
      end
      if (!tx_abort) begin
        if (tx_mode == TX_UNDERRUN) tx_status.underrun <= 1'b1;
        else tx_status.done <= 1'b1;
      end
      tx_busy <= 1'b0;
    end
  end

  task automatic wait_abort();
    do @(posedge clk); while (!tx_abort && rst_n);
    repeat (2) @(posedge clk);
    tx_busy <= 1'b0;
  endtask

  // DMA stand-in for the receive payload and the dump
  int dma_delay = 40;
  bit dma_silent = 0;
  bit dma_fail = 0;

  initial begin
    forever begin
      @(posedge clk);
      if (dma_rx_start && !dma_silent) begin
        fork
          begin
            repeat (dma_delay) @(posedge clk);
            if (state == SEQ_RX_PAYLOAD) begin
              dma_rx_done   <= 1'b1;
              dma_rx_failed <= dma_fail;
              @(posedge clk);
              dma_rx_done   <= 1'b0;
              dma_rx_failed <= 1'b0;
              if (dma_fail) begin
                dma_error <= 1'b1;
                @(posedge clk);
                dma_error <= 1'b0;
              end
            end
          end
        join_none
      end
      if (dma_dump_start && !dma_silent) begin
        fork
          begin
            repeat (dma_delay) @(posedge clk);
            rx_dump_done <= 1'b1;
            @(posedge clk);
            rx_dump_done <= 1'b0;
            repeat (5) @(posedge clk);
            dma_dump_done <= 1'b1;
            @(posedge clk);
            dma_dump_done <= 1'b0;
          end
        join_none
      end
    end
  end

  // Helpers
  function automatic void snapshot();
    base_counts = counts;
    base_irqs   = irqs;
    reacquires  = 0;
    captures    = 0;
    rx_starts   = 0;
    tx_aborts   = 0;
    dma_aborts  = 0;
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

  task automatic command(mnr_cmd_t bits, output longint unsigned clock,
                         output logic [TIME_WIDTH-1:0] at);

    // Configuration reaches the sequencer through a two-clock pipeline
    repeat (3) @(posedge clk);
    cmd <= bits;
    @(posedge clk);
    clock = cycle;
    at = time_now;
    cmd <= '0;
    #1;
    at = time_now - TIME_WIDTH'(Unit);
  endtask

  task automatic start(bit transmit, output longint unsigned clock,
                       output logic [TIME_WIDTH-1:0] at);
    mnr_cmd_t bits = '0;
    if (transmit) bits.tx_start = 1'b1;
    else bits.rx_start = 1'b1;
    command(bits, clock, at);
  endtask

  task automatic wait_state(mnr_seq_state_t want, int limit, string name);
    int waited = 0;
    while (state != want) begin
      @(posedge clk);
      #1;
      if (++waited > limit) begin
        mnr_tb_log::error(name, $sformatf("state %0d not reached, at %0d", want, state));
        return;
      end
    end
  endtask

  task automatic pulse(string which);
    @(posedge clk);
    case (which)
      "detect": rx_event.detect <= 1'b1;
      "window_closed": rx_event.window_closed <= 1'b1;
      "confirm": rx_event.delim_confirm <= 1'b1;
      "delim_timeout": rx_event.delim_timeout <= 1'b1;
      "header_ok": begin
        rx_event.header_done <= 1'b1;
        rx_event.header_ok   <= 1'b1;
      end
      "header_bad": rx_event.header_done <= 1'b1;
      "fp_done": begin
        rx_event.fp_done   <= 1'b1;
        rx_result.ts_valid <= 1'b1;
        rx_result.valid    <= 1'b1;
      end
      "overrun": dma_rx_overrun <= 1'b1;
      default: mnr_tb_log::error("tb", {"unknown pulse ", which});
    endcase
    @(posedge clk);
    rx_event <= '0;
    rx_result.ts_valid <= 1'b0;
    rx_result.valid <= 1'b0;
    dma_rx_overrun <= 1'b0;
  endtask

  task automatic settle(int clocks);
    repeat (clocks) @(posedge clk);
    #1;
  endtask

  function automatic void default_config();
    cfg = '0;
    cfg.code_len = 7'd31;
    cfg.p_ref = 10'd64;
    cfg.pre_symbols = 13'd16;
    cfg.rx_window = 16'd4;
    cfg.rx_delim_limit = 13'd8;
    cfg.rx_buf_len = 11'd10;
    cfg.rf_gain = 6'd32;
    cfg.rf_settle = 16'd10;
    cfg.acq_block = 6'd1;
    cfg.bus_timeout = 16'd100;
    cfg.tx_header = 16'd0;
  endfunction

  // Bound of one symbol period and the receive slack, in units
  function automatic longint symbol_units();
    return 512 * longint'(cfg.code_len);
  endfunction

  function automatic longint slack_units();
    return 4 * (longint'(cfg.acq_block) + 2) * symbol_units();
  endfunction

  // Run the receive stand-in from enable to the dump
  task automatic receive_frame(int header_length, bit payload_ok);
    wait_state(SEQ_RX_PREAMBLE, 10, "receive");
    settle(50);
    pulse("detect");
    settle(100);
    pulse("confirm");
    settle(100);
    rx_result.header <= 16'(header_length);
    rx_result.payload_ok <= payload_ok;
    pulse("header_ok");
  endtask

  // Scenarios
  task automatic scenario_immediate_tx();
    longint unsigned clock;
    logic [TIME_WIDTH-1:0] at;
    mnr_tb_log::info(TestName, "immediate transmit, arming clock and launch time");
    default_config();
    cfg.tx_header = 16'd77;
    snapshot();
    start(1, clock, at);
    settle(4);
    if (arms != 1) mnr_tb_log::error("immediate_tx", "not armed");
    else begin
      if (arm_cycle != clock + TX_ARM_CLOCKS) begin
        mnr_tb_log::error("immediate_tx", $sformatf(
                          "armed %0d clocks after the command", arm_cycle - clock));
      end
      if (arm_launch != at + TIME_WIDTH'(Unit * ArmLead)) begin
        mnr_tb_log::error("immediate_tx", "launch time is not now + 192 (lead + arm)");
      end
    end
    if (dma_tx_length != 10'd77) mnr_tb_log::error("immediate_tx", "payload length to the DMA");
    wait_state(SEQ_TX_RUN, 20, "immediate_tx");
    if (!tx_active) mnr_tb_log::error("immediate_tx", "TX_ACTIVE low while sending");
    wait_state(SEQ_IDLE, 400, "immediate_tx");
    settle(2);
    expect_outcome("immediate_tx", none, {IRQ_TX_DONE});
    arms = 0;
  endtask

  // Delayed launch at lead - 1, lead and lead + 1, then across the wrap and 2^39 ahead
  task automatic delayed_tx(string name, longint offset_units, bit late, bit jump_near_wrap);
    longint unsigned clock;
    logic [TIME_WIDTH-1:0] at;
    default_config();
    cfg.tx_delayed = 1'b1;
    if (jump_near_wrap) begin
      @(posedge clk);
      time_jump = '0 - TIME_WIDTH'(Unit * 50);
      jump_request = 1;
      settle(2);
    end
    snapshot();

    // The launch is set relative to the time of the command clock
    repeat (3) @(posedge clk);
    cfg.tx_time = time_now + TIME_WIDTH'(Unit) + TIME_WIDTH'(offset_units);
    cmd.tx_start <= 1'b1;
    @(posedge clk);
    clock = cycle;
    cmd <= '0;
    settle(4);
    if (late && arms != 0) mnr_tb_log::error(name, "a late request was armed");
    if (!late && arm_cycle != clock + TX_ARM_CLOCKS) mnr_tb_log::error(name, "arming clock");
    wait_state(SEQ_IDLE, 3000, name);
    settle(2);
    if (late) expect_outcome(name, {LateTx}, {IRQ_TX_DONE});
    else expect_outcome(name, none, {IRQ_TX_DONE});
    if (!late && time_diff(start_time, cfg.tx_time) >= 0)
      mnr_tb_log::error(name, "started after the launch");
    arms = 0;
  endtask

  task automatic scenario_delayed_tx();
    mnr_tb_log::info(TestName, "delayed transmit at the late boundary and across the wrap");
    delayed_tx("late_minus", longint'(Unit) * (ArmLead - 1), 1, 0);
    delayed_tx("late_equal", longint'(Unit) * ArmLead, 0, 0);
    delayed_tx("late_plus", longint'(Unit) * (ArmLead + 1), 0, 0);
    delayed_tx("wrap", longint'(Unit) * 400, 0, 1);
    delayed_tx("half_range", (longint'(1) << 39) + longint'(Unit), 1, 0);
    delayed_tx("past", -longint'(Unit) * 1000, 1, 0);
  endtask

  // Transmitter that never answers, or never finishes
  task automatic scenario_tx_bounds();
    longint unsigned clock;
    logic [TIME_WIDTH-1:0] at;
    logic [TIME_WIDTH-1:0] bound;
    mnr_tb_log::info(TestName, "transmit exit bounds with a silent transmitter");
    default_config();
    tx_mode = TX_SILENT;
    snapshot();
    start(1, clock, at);
    bound = at + TIME_WIDTH'(Unit * ArmLead) + TIME_WIDTH'(Unit * 64);
    wait_state(SEQ_IDLE, 200, "tx_silent");
    if (time_diff(time_now, bound) < 0 || time_diff(time_now, bound) >= TIME_WIDTH'(Unit)) begin
      mnr_tb_log::error("tx_silent", $sformatf(
                        "left the wait %0d units from the bound", time_diff(time_now, bound)));
    end
    settle(4);
    expect_outcome("tx_silent", {LateTx}, {IRQ_TX_DONE});
    if (tx_aborts != 1 || dma_aborts != 1) mnr_tb_log::error("tx_silent", "abort pulses");

    // Started but never done, bounded by the frame length
    tx_mode = TX_NO_DONE;
    snapshot();
    start(1, clock, at);
    bound = at + TIME_WIDTH'(Unit * ArmLead) + TIME_WIDTH'(64 * (8 * 31 * (16 + 12) + 32768 +
                                                                256 * 22 + 7) + Unit * 64);
    wait_state(SEQ_TX_RUN, 30, "tx_no_done");
    wait_state(SEQ_IDLE, 20000, "tx_no_done");
    if (time_diff(time_now, bound) < 0 || time_diff(time_now, bound) >= TIME_WIDTH'(Unit)) begin
      mnr_tb_log::error("tx_no_done", $sformatf(
                        "left the frame %0d units from the bound", time_diff(time_now, bound)));
    end
    settle(4);
    expect_outcome("tx_no_done", {TxUnderrun}, {IRQ_TX_DONE});

    // Underrun reported by the transmitter
    tx_mode = TX_UNDERRUN;
    snapshot();
    start(1, clock, at);
    wait_state(SEQ_IDLE, 1000, "tx_underrun");
    settle(2);
    expect_outcome("tx_underrun", {TxUnderrun}, {IRQ_TX_DONE});
    tx_mode = TX_NORMAL;
    arms = 0;
  endtask

  // Whole receive with dump, then a frame-check failure without dump
  task automatic scenario_receive();
    longint unsigned clock;
    logic [TIME_WIDTH-1:0] at;
    mnr_tb_log::info(TestName, "receive with payload, first path and dump");
    default_config();
    cfg.rx_window   = 16'd40;
    cfg.dump_enable = 1'b1;
    snapshot();
    start(0, clock, at);
    settle(1);
    if (!rx_enable || !rx_active)
      mnr_tb_log::error("receive", "receiver not enabled in the next clock");
    receive_frame(37, 1);
    wait_state(SEQ_RX_PAYLOAD, 5, "receive");
    settle(1);
    if (dma_rx_length != 10'd37) mnr_tb_log::error("receive", "receive length to the DMA");
    pulse("fp_done");
    wait_state(SEQ_DUMP, 200, "receive");
    if (rx_enable) mnr_tb_log::error("receive", "receiver still enabled in the dump");
    if (dma_dump_words != 16'(16 * 31 + 256)) mnr_tb_log::error("receive", "dump word count");
    if (!busy) mnr_tb_log::error("receive", "BUSY low in the dump");

    // A start during the dump is refused
    command('{tx_start: 1'b0, rx_start: 1'b1, default: 1'b0}, clock, at);
    wait_state(SEQ_IDLE, 200, "receive");
    settle(2);
    expect_outcome("receive", {ConfigError}, {IRQ_RX_DONE, IRQ_DUMP_DONE});

    mnr_tb_log::info(TestName, "receive with a frame-check error");
    cfg.dump_enable = 1'b0;
    snapshot();
    start(0, clock, at);
    receive_frame(3, 0);
    settle(20);
    pulse("fp_done");
    wait_state(SEQ_IDLE, 200, "payload_error");
    settle(2);
    expect_outcome("payload_error", {PayloadError}, {IRQ_RX_DONE});
  endtask

  // Receive side that never decides
  task automatic scenario_hard_deadline();
    longint unsigned clock;
    logic [TIME_WIDTH-1:0] at;
    logic [TIME_WIDTH-1:0] enable_time;
    logic [TIME_WIDTH-1:0] bound;
    mnr_tb_log::info(TestName, "hard deadline with a silent receive path");
    default_config();
    snapshot();
    start(0, clock, at);
    enable_time = time_now;
    bound = enable_time + TIME_WIDTH'(symbol_units() * cfg.rx_window + slack_units());
    wait_state(SEQ_IDLE, 5000, "hard_deadline");
    if (time_diff(time_now, bound) < 0 || time_diff(time_now, bound) >= TIME_WIDTH'(Unit)) begin
      mnr_tb_log::error("hard_deadline", $sformatf(
                        "left %0d units from the bound", time_diff(time_now, bound)));
    end
    settle(2);
    expect_outcome("hard_deadline", {RxTimeout}, {IRQ_RX_DONE});

    // Window closed by the receive path
    snapshot();
    start(0, clock, at);
    settle(30);
    pulse("window_closed");
    wait_state(SEQ_IDLE, 5, "window_closed");
    settle(2);
    expect_outcome("window_closed", {RxTimeout}, {IRQ_RX_DONE});
  endtask

  // Delimiter timeout inside and outside the window
  task automatic scenario_delimiter();
    longint unsigned clock;
    logic [TIME_WIDTH-1:0] at;
    logic [TIME_WIDTH-1:0] bound;
    mnr_tb_log::info(TestName, "delimiter timeout returns to acquisition inside the window");
    default_config();
    cfg.rx_window = 16'd40;
    snapshot();
    start(0, clock, at);
    settle(100);
    pulse("detect");
    settle(100);
    pulse("delim_timeout");
    settle(2);
    if (state != SEQ_RX_PREAMBLE || !rx_enable || reacquires != 1) begin
      mnr_tb_log::error("delim_inside", "did not return to acquisition");
    end
    settle(50);
    pulse("window_closed");
    wait_state(SEQ_IDLE, 5, "delim_inside");
    settle(2);
    expect_outcome("delim_inside", {DelimTimeout, RxTimeout}, {IRQ_RX_DONE});

    mnr_tb_log::info(TestName, "delimiter timeout after the window end");
    cfg.rx_window = 16'd2;
    snapshot();
    start(0, clock, at);
    settle(50);
    pulse("detect");
    settle(300);
    pulse("delim_timeout");
    wait_state(SEQ_IDLE, 5, "delim_outside");
    settle(2);
    expect_outcome("delim_outside", {DelimTimeout}, {IRQ_RX_DONE});
    if (reacquires != 0) mnr_tb_log::error("delim_outside", "reacquired after the window");

    mnr_tb_log::info(TestName, "delimiter hard deadline, then the preamble deadline");
    cfg.rx_window = 16'd100;
    cfg.rx_delim_limit = 13'd4;
    snapshot();
    start(0, clock, at);
    bound = time_now + TIME_WIDTH'(symbol_units() * cfg.rx_window + slack_units());
    settle(40);
    @(posedge clk);
    rx_event.detect <= 1'b1;
    @(posedge clk);
    rx_event <= '0;
    at = time_now;
    wait_state(SEQ_RX_DELIMITER, 3, "delim_deadline");
    wait_state(SEQ_RX_PREAMBLE, 3000, "delim_deadline");
    if (time_diff(
            time_now, at + TIME_WIDTH'(symbol_units() * cfg.rx_delim_limit + slack_units())
        ) < 0)
      mnr_tb_log::error("delim_deadline", "left the delimiter wait early");
    wait_state(SEQ_IDLE, 20000, "delim_deadline");
    if (time_diff(time_now, bound) < 0 || time_diff(time_now, bound) >= TIME_WIDTH'(Unit)) begin
      mnr_tb_log::error("delim_deadline", "preamble deadline after reacquisition");
    end
    settle(2);
    expect_outcome("delim_deadline", {DelimTimeout, RxTimeout}, {IRQ_RX_DONE});
  endtask

  // Later receive states that never finish
  task automatic scenario_receive_bounds();
    longint unsigned clock;
    logic [TIME_WIDTH-1:0] at;
    mnr_tb_log::info(TestName, "header, payload, first-path and dump exit bounds");
    default_config();
    cfg.rx_window = 16'd40;

    // Header never decided
    snapshot();
    start(0, clock, at);
    settle(20);
    pulse("detect");
    settle(20);
    pulse("confirm");
    wait_state(SEQ_IDLE, 15000, "header_silent");
    settle(2);
    expect_outcome("header_silent", {HeaderError}, {IRQ_RX_DONE});

    // Header CRC error inside the window returns with fresh results and keystream
    snapshot();
    start(0, clock, at);
    settle(20);
    pulse("detect");
    settle(20);
    pulse("confirm");
    settle(20);
    pulse("header_bad");
    settle(2);
    if (state != SEQ_RX_PREAMBLE || !rx_enable || reacquires != 1 || captures != 2 ||
        rx_starts != 2) begin
      mnr_tb_log::error("header_bad", $sformatf(
                        "no return: state %0d, %0d returns, %0d captures, %0d result clears",
                        state,
                        reacquires,
                        captures,
                        rx_starts
                        ));
    end
    settle(20);
    pulse("window_closed");
    wait_state(SEQ_IDLE, 5, "header_bad");
    settle(2);
    expect_outcome("header_bad", {HeaderError, RxTimeout}, {IRQ_RX_DONE});

    // Header CRC error after the window end
    cfg.rx_window = 16'd2;
    snapshot();
    start(0, clock, at);
    settle(50);
    pulse("detect");
    settle(20);
    pulse("confirm");
    settle(300);
    pulse("header_bad");
    wait_state(SEQ_IDLE, 5, "header_late");
    settle(2);
    expect_outcome("header_late", {HeaderError}, {IRQ_RX_DONE});
    if (reacquires != 0 || captures != 1)
      mnr_tb_log::error("header_late", "returned after the window");
    cfg.rx_window = 16'd40;

    // Payload DMA never done
    dma_silent = 1;
    snapshot();
    start(0, clock, at);
    receive_frame(5, 1);
    wait_state(SEQ_IDLE, 12000, "payload_silent");
    settle(2);
    expect_outcome("payload_silent", {PayloadError}, {IRQ_RX_DONE});
    dma_silent = 0;

    // First path never done
    snapshot();
    start(0, clock, at);
    receive_frame(5, 1);
    wait_state(SEQ_RX_FIRST_PATH, 200, "fp_silent");
    wait_state(SEQ_IDLE, 6700, "fp_silent");
    settle(2);
    expect_outcome("fp_silent", {RxTimeout}, {IRQ_RX_DONE});

    // Dump never done
    cfg.dump_enable = 1'b1;
    snapshot();
    start(0, clock, at);
    receive_frame(5, 1);
    settle(10);
    dma_silent = 1;
    pulse("fp_done");
    wait_state(SEQ_DUMP, 100, "dump_silent");
    wait_state(SEQ_IDLE, 4 * (16 * 31 + 256) + 100 + 10, "dump_silent");
    settle(2);
    expect_outcome("dump_silent", {DmaTimeout}, {IRQ_RX_DONE});
    dma_silent = 0;
    cfg.dump_enable = 1'b0;

    // DMA error and overrun in the payload
    dma_fail = 1;
    snapshot();
    start(0, clock, at);
    receive_frame(5, 1);
    wait_state(SEQ_IDLE, 200, "dma_error");
    settle(2);
    expect_outcome("dma_error", {DmaError}, {IRQ_RX_DONE});
    dma_fail   = 0;

    dma_silent = 1;
    snapshot();
    start(0, clock, at);
    receive_frame(5, 1);
    settle(10);
    pulse("overrun");
    wait_state(SEQ_IDLE, 5, "overrun");
    settle(2);
    expect_outcome("overrun", {RxOverrun}, {IRQ_RX_DONE});
    dma_silent = 0;
  endtask

  // Delayed receive enabled on the first clock at or past RX_TIME
  task automatic scenario_delayed_rx();
    longint unsigned clock;
    logic [TIME_WIDTH-1:0] at;
    mnr_tb_log::info(TestName, "delayed receive start");
    default_config();
    cfg.rx_delayed = 1'b1;
    cfg.rx_time = time_now + TIME_WIDTH'(Unit * 500 + 100);
    snapshot();
    start(0, clock, at);
    if (state != SEQ_RX_WAIT) mnr_tb_log::error("delayed_rx", "not waiting");
    do begin
      @(posedge clk);
      #1;
    end while (!rx_enable);
    if (time_diff(
            time_now, cfg.rx_time
        ) < 0 || time_diff(
            time_now, cfg.rx_time
        ) >= TIME_WIDTH'(Unit)) begin
      mnr_tb_log::error("delayed_rx", $sformatf(
                        "enabled %0d units after RX_TIME", time_diff(time_now, cfg.rx_time)));
    end
    settle(20);
    pulse("window_closed");
    wait_state(SEQ_IDLE, 5, "delayed_rx");
    settle(2);
    expect_outcome("delayed_rx", {RxTimeout}, {IRQ_RX_DONE});
  endtask

  // Abort from every state
  task automatic abort_now(string name, bit transmit);
    longint unsigned clock;
    logic [TIME_WIDTH-1:0] at;
    int waited = 0;
    command('{abort: 1'b1, default: 1'b0}, clock, at);
    #1;
    if (state != SEQ_ABORT) mnr_tb_log::error(name, "abort state not entered");
    if (rx_enable) mnr_tb_log::error(name, "receiver still enabled");
    while (state != SEQ_IDLE) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (waited > 63) mnr_tb_log::error(name, $sformatf("idle after %0d clocks", waited + 1));
    settle(3);
    expect_outcome(name, {Abort}, {IRQ_ABORT_DONE});
    if (tx_aborts != 1 || dma_aborts != 1)
      mnr_tb_log::error(name, "abort pulses to the transmitter and DMA");
    if (rf_port_mode != 2'd0 && !rf_pending) mnr_tb_log::error(name, "radio not turned off");
    if (transmit) arms = 0;
  endtask

  task automatic scenario_abort();
    longint unsigned clock;
    logic [TIME_WIDTH-1:0] at;
    mnr_tb_log::info(TestName, "abort in every state");
    default_config();
    cfg.rx_window = 16'd40;

    // Before arming, no arm may follow
    snapshot();
    @(posedge clk);
    cmd <= '{tx_start: 1'b1, default: 1'b0};
    @(posedge clk);
    cmd <= '{abort: 1'b1, default: 1'b0};
    @(posedge clk);
    cmd <= '0;
    settle(3);
    if (arms != 0) mnr_tb_log::error("abort_arming", "armed after the abort");
    wait_state(SEQ_IDLE, 70, "abort_arming");
    settle(3);
    expect_outcome("abort_arming", {Abort}, {IRQ_ABORT_DONE});

    // Waiting for a far launch
    cfg.tx_delayed = 1'b1;
    cfg.tx_time = time_now + TIME_WIDTH'(Unit * 5000);
    snapshot();
    start(1, clock, at);
    settle(10);
    abort_now("abort_tx_wait", 1);
    cfg.tx_delayed = 1'b0;

    // Sending
    tx_run_clocks  = 2000;
    snapshot();
    start(1, clock, at);
    wait_state(SEQ_TX_RUN, 30, "abort_tx_run");
    settle(10);
    abort_now("abort_tx_run", 1);
    tx_run_clocks = 200;

    // Waiting for the receive start
    cfg.rx_delayed = 1'b1;
    cfg.rx_time = time_now + TIME_WIDTH'(Unit * 5000);
    snapshot();
    start(0, clock, at);
    settle(10);
    abort_now("abort_rx_wait", 0);
    cfg.rx_delayed = 1'b0;

    // Each receive state
    snapshot();
    start(0, clock, at);
    settle(10);
    abort_now("abort_preamble", 0);

    snapshot();
    start(0, clock, at);
    settle(10);
    pulse("detect");
    settle(5);
    abort_now("abort_delimiter", 0);

    snapshot();
    start(0, clock, at);
    settle(10);
    pulse("detect");
    settle(5);
    pulse("confirm");
    settle(5);
    abort_now("abort_header", 0);

    dma_silent = 1;
    snapshot();
    start(0, clock, at);
    receive_frame(5, 1);
    settle(5);
    abort_now("abort_payload", 0);
    dma_silent = 0;

    snapshot();
    start(0, clock, at);
    receive_frame(5, 1);
    wait_state(SEQ_RX_FIRST_PATH, 100, "abort_first_path");
    settle(5);
    abort_now("abort_first_path", 0);

    cfg.dump_enable = 1'b1;
    snapshot();
    start(0, clock, at);
    receive_frame(5, 1);
    settle(10);
    dma_silent = 1;
    pulse("fp_done");
    wait_state(SEQ_DUMP, 100, "abort_dump");
    settle(5);
    abort_now("abort_dump", 0);
    dma_silent = 0;
    cfg.dump_enable = 1'b0;

    // Abort while idle does nothing
    snapshot();
    command('{abort: 1'b1, default: 1'b0}, clock, at);
    settle(5);
    expect_outcome("abort_idle", none, none);
  endtask

  // Refused commands
  task automatic scenario_refusals();
    longint unsigned clock;
    logic [TIME_WIDTH-1:0] at;
    mnr_tb_log::info(TestName, "commands while busy and unsupported settings");
    default_config();
    cfg.rx_window = 16'd40;
    snapshot();
    start(0, clock, at);
    settle(10);
    start(1, clock, at);
    settle(2);
    if (state != SEQ_RX_PREAMBLE || arms != 0)
      mnr_tb_log::error("busy_tx", "busy command disturbed the receive");
    pulse("window_closed");
    wait_state(SEQ_IDLE, 5, "busy_tx");
    settle(2);
    expect_outcome("busy_tx", {ConfigError, RxTimeout}, {IRQ_RX_DONE});

    cfg.sts_pulses = 13'd100;
    snapshot();
    start(1, clock, at);
    cfg.sts_pulses = 13'd4224;
    start(0, clock, at);
    settle(4);
    if (state != SEQ_IDLE || arms != 0)
      mnr_tb_log::error("sts", "started with a sequence of no whole blocks or over 4,096");
    expect_outcome("sts", {ConfigError, ConfigError}, none);
    cfg.sts_pulses = '0;

    snapshot();
    command('{tx_start: 1'b1, rx_start: 1'b1, default: 1'b0}, clock, at);
    settle(4);
    if (state != SEQ_IDLE) mnr_tb_log::error("both", "started with two start bits");
    expect_outcome("both", {ConfigError}, none);
  endtask

  // Stalled RF port
  task automatic scenario_rf_stall();
    longint unsigned clock;
    logic [TIME_WIDTH-1:0] at;
    mnr_tb_log::info(TestName, "stalled RF port ends the operation after BUS_TIMEOUT");
    default_config();
    cfg.rx_window = 16'd40;
    cfg.bus_timeout = 16'd50;
    rf_stall = 1;
    snapshot();
    start(0, clock, at);
    wait_state(SEQ_IDLE, 60, "rf_stall");
    settle(2);
    expect_outcome("rf_stall", {DmaTimeout}, {IRQ_RX_DONE});
    rf_stall = 0;
    settle(20);
    if (rf_pending || rf_port_mode != 2'd0)
      mnr_tb_log::error("rf_stall", "radio not off after the stall");

    // The off request of one receive times out while the next one waits
    mnr_tb_log::info(TestName, "RF timeout of the previous operation's request");
    snapshot();
    start(0, clock, at);
    settle(30);
    rf_stall = 1;
    settle(2);
    pulse("window_closed");
    wait_state(SEQ_IDLE, 5, "rf_previous");
    cfg.rx_delayed = 1'b1;
    cfg.rx_time = time_now + TIME_WIDTH'(Unit * 2000);
    start(0, clock, at);
    settle(80);
    if (state != SEQ_RX_WAIT)
      mnr_tb_log::error("rf_previous", "the previous request's timeout ended the next receive");
    rf_stall = 0;
    command('{abort: 1'b1, default: 1'b0}, clock, at);
    wait_state(SEQ_IDLE, 40, "rf_previous");
    settle(2);
    expect_outcome("rf_previous", {RxTimeout, DmaTimeout, Abort}, {IRQ_RX_DONE, IRQ_ABORT_DONE});
    cfg.rx_delayed = 1'b0;
  endtask

  // Counter advances
  int advances;
  always @(posedge clk) if (rst_n && counter_advance) advances++;

  // Commit in a chosen clock after the command of an operation that never starts
  task automatic unstarted_commit(string name, bit transmit, int commit_delay);
    default_config();
    cfg.sts_pulses = SYMBOL_COUNT_WIDTH'(128);
    cfg.tx_delayed = transmit;
    cfg.rx_delayed = !transmit;
    settle(4);
    advances = 0;

    // Send the command
    repeat (3) @(posedge clk);
    if (transmit) begin
      cfg.tx_time = time_now - TIME_WIDTH'(Unit * 100);
      cmd.tx_start <= 1'b1;
    end else begin
      cfg.rx_time = time_now + TIME_WIDTH'(Unit * 5000);
      cmd.rx_start <= 1'b1;
    end
    @(posedge clk);
    cmd <= '0;

    // Commit, then abort a receive that is still waiting
    repeat (commit_delay - 1) @(posedge clk);
    cmd.key_commit <= 1'b1;
    @(posedge clk);
    cmd <= '0;
    if (!transmit) begin
      settle(20);
      cmd.abort <= 1'b1;
      @(posedge clk);
      cmd <= '0;
    end

    // Expect exactly one advance
    wait_state(SEQ_IDLE, 500, name);
    settle(6);
    if (advances != 1)
      mnr_tb_log::error(name, $sformatf("%0d counter advances, expected 1", advances));
    else mnr_tb_log::info(name, "advance kept");
  endtask

  task automatic scenario_commit_advance();
    mnr_tb_log::info(TestName, "commit before the capture clock of an unstarted operation");
    unstarted_commit("late_tx_commit_1", 1, 1);
    unstarted_commit("late_tx_commit_2", 1, 2);
    unstarted_commit("waiting_rx_commit", 0, 10);
    cfg.rx_delayed = 1'b0;
  endtask

  // Settle level after each accepted request
  int settle_clocks;
  always @(posedge clk) if (rf_settle) settle_clocks++;

  // Watchdog and run
  initial begin
    mnr_tb_log::test_name = TestName;
    wait (cycle >= longint'(WatchdogCycles));
    mnr_tb_log::fail("watchdog expired");
  end

  initial begin
    default_config();

    // Make a falling edge, because the reset is asynchronous
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    #1;
    if (timebase_now != '0) mnr_tb_log::error("timebase", "not zero after reset");
    settle(10);
    if (timebase_now != TIME_WIDTH'(Unit * 10)) mnr_tb_log::error("timebase", "wrong count");

    scenario_immediate_tx();
    scenario_delayed_tx();
    scenario_tx_bounds();
    scenario_receive();
    scenario_hard_deadline();
    scenario_delimiter();
    scenario_receive_bounds();
    scenario_delayed_rx();
    scenario_abort();
    scenario_refusals();
    scenario_rf_stall();
    scenario_commit_advance();
    mnr_tb_log::info(TestName, $sformatf("RF settle level seen for %0d clocks", settle_clocks));
    mnr_tb_log::finish();
  end

endmodule
