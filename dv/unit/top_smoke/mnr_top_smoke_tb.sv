// Top-level loopback smoke test

module mnr_top_smoke_tb;
  import mnr_pkg::*;
  import mnr_tb_pkg::*;

  localparam string TestName = "top_smoke";
  localparam longint WatchdogCycles = 3_000_000;
  localparam int HistoryBits = 20;
  localparam int HistorySamples = 1 << HistoryBits;
  localparam int PreambleSymbols = 64;
  localparam int HeaderMessage = 9;
  localparam int PrefTap = 64;
  localparam int RxWindow = 1024;
  localparam int RxDelimLimit = 4112;
  localparam int PayloadShift = 9;
  localparam longint TxMarginClocks = 20_000;
  localparam longint RxDoneClocks = 200_000;
  localparam logic [63:0] DumpAddress = 64'h0002_0000;
  localparam logic [63:0] RxBufferAddress = 64'h0001_0000;
  localparam logic [63:0] TxBufferAddress = 64'h0000_1000;

  // AGC cases
  localparam int AgcOff = 0;
  localparam int AgcStartHigh = 1;
  localparam int AgcChannelJump = 2;
  localparam int AgcLateJump = 3;
  localparam int ReferenceGain = 51;
  localparam int AgcStartGain = 63;
  localparam int AgcSettleClocks = 16;
  localparam int AgcWindowLog = 7;
  localparam int AgcClipRun = 4;
  localparam int AgcClipLevel = 8;
  localparam int AgcLevelLow = 256;
  localparam int AgcLevelHigh = 1024;
  localparam int JumpDb = 12;
  localparam int JumpFrames = 4;
  localparam int CounterRxTimeout = 0;
  localparam int CounterDelimTimeout = 1;
  localparam int CounterUnverified = 5;
  localparam int DelimTimeoutBelow = 32;
  localparam int CounterAgcRestart = 11;

  // Clock and interfaces
  localparam int HalfPeriodPs = 1502;

  logic clk = 1'b0;

  always #(HalfPeriodPs) clk = ~clk;

  mnr_tb_sys_if sys (.clk(clk));
  mnr_tb_axil_if axil (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  mnr_tb_axi_if #(
      .ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) axi (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  mnr_tb_radio_if radio (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  mnr_tb_harness #(
      .ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) harness (
      .clk  (clk),
      .sys  (sys),
      .axil (axil),
      .axi  (axi),
      .radio(radio)
  );

  // Register master and memory of the shared testbench
  mnr_tb_axil_master host;
  mnr_tb_axi_memory #(AXI_ADDR_WIDTH) memory;

  always @(posedge clk) mnr_tb_log::cycle = sys.cycle;

  // Watch the design from its first reset on, because its state is random before
  logic watch = 1'b0;
  logic design_live;

  assign design_live = watch && sys.rst_n;

  // Progress and errors through the shared log
  int error_count = 0;
  int delim_limit = RxDelimLimit;

  function automatic void note(string message);
    mnr_tb_log::info(TestName, message);
  endfunction

  function automatic void fail(string reason);
    mnr_tb_log::fail(reason);
  endfunction

  function automatic void error(string message);
    error_count++;
    mnr_tb_log::error(TestName, message);
  endfunction

  // Watchdog, doubled when every receive waits for its window to close
  always @(posedge clk) begin
    if (sys.cycle >= (delim_limit < DelimTimeoutBelow ? 2 * WatchdogCycles : WatchdogCycles))
      fail($sformatf("watchdog expired after %0d clocks", sys.cycle));
  end

  // Print receive events with +trace, and engine frames with +frames too
  bit trace = 0;
  mnr_seq_state_t state_q = SEQ_IDLE;

  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && design_live) begin
      if (harness.dut.seq_regs_state != state_q)
        note($sformatf("sequencer %s", harness.dut.seq_regs_state.name()));
      state_q <= harness.dut.seq_regs_state;
      if (harness.dut.dma_tx_byte_valid && harness.dut.tx_dma_byte_ready)
        note($sformatf("transmit payload byte 0x%02h", harness.dut.dma_tx_byte));
      if (harness.dut.rx_dma_byte_valid)
        note($sformatf("receive payload byte 0x%02h", harness.dut.rx_dma_byte));
      if (harness.dut.u_rx.acq_ctl_done)
        note($sformatf(
             "acquisition decision detect %0d tap %0d frame %0d angle 0x%04h magnitude %0d",
             harness.dut.u_rx.acq_ctl_result.detect,
             harness.dut.u_rx.acq_ctl_result.peak_tap,
             harness.dut.u_rx.acq_ctl_result.frame,
             harness.dut.u_rx.acq_ctl_result.angle,
             harness.dut.u_rx.acq_ctl_result.peak_magnitude
             ));
      if (harness.dut.u_rx.acq_front_rate_load)
        note($sformatf(
             "rate load carrier %0d clock %0d jump %0d",
             $signed(
                 harness.dut.u_rx.acq_front_carrier_rate
             ),
             $signed(
                 harness.dut.u_rx.acq_front_clock_rate
             ),
             harness.dut.u_rx.acq_front_jump_offset
             ));
      if ($test$plusargs("frames") && harness.dut.u_rx.eng_ctl_frame_start[0])
        note($sformatf(
             "engine frame %0d target %0d mode %s write %0d stream %0d",
             harness.dut.u_rx.eng_ctl_frame[0],
             harness.dut.u_rx.u_ctrl.target_frame_q,
             harness.dut.u_rx.ctl_eng_mode.name(),
             harness.dut.u_rx.ctl_eng_write,
             harness.dut.u_rx.ctl_eng_stream
             ));
      if (harness.dut.u_rx.delim_ctl_decision)
        note($sformatf("delimiter decision frame %0d", harness.dut.u_rx.delim_ctl_decision_frame));
      if (harness.dut.u_rx.delim_ctl_event.candidate || harness.dut.u_rx.delim_ctl_event.confirm ||
          harness.dut.u_rx.delim_ctl_event.reject)
        note($sformatf(
             "delimiter candidate %0d confirm %0d reject %0d last frame %0d rmarker 0x%010h",
             harness.dut.u_rx.delim_ctl_event.candidate,
             harness.dut.u_rx.delim_ctl_event.confirm,
             harness.dut.u_rx.delim_ctl_event.reject,
             harness.dut.u_rx.delim_ctl_event.last_frame,
             harness.dut.u_rx.delim_ctl_event.rmarker
             ));
      if (harness.dut.u_rx.rx_seq_event != '0)
        note($sformatf("events %b", harness.dut.u_rx.rx_seq_event));
      if (harness.dut.u_rx.fp_hdr_weight_load)
        note($sformatf("weights %p", harness.dut.u_rx.fp_hdr_weight));
      if (harness.dut.u_rx.u_header.hdr_ctl_soft_valid)
        note($sformatf("header soft %0d", harness.dut.u_rx.u_header.hdr_ctl_soft));
      if (harness.dut.u_rx.hdr_result.done)
        note($sformatf(
             "header done crc %0d fields 0x%04h fault %0d",
             harness.dut.u_rx.hdr_result.crc_ok,
             harness.dut.u_rx.hdr_result.fields,
             harness.dut.u_rx.u_header.hdr_ctl_fault
             ));
      if (harness.dut.u_rx.fp_result.done)
        note($sformatf(
             "first path tap %0d fraction 0x%02h peak tap %0d peak %0d noise %0d",
             harness.dut.u_rx.fp_result.tap,
             harness.dut.u_rx.fp_result.fraction,
             harness.dut.u_rx.fp_result.peak_tap,
             harness.dut.u_rx.fp_result.peak_power,
             harness.dut.u_rx.fp_result.noise_power
             ));
      if (harness.dut.seq_regs_events != '0)
        note($sformatf("counted %b", harness.dut.seq_regs_events));
    end
  end

  // Note the time base when the timestamp group is published
  logic [TIME_WIDTH-1:0] published_time = '0;
  bit published_seen = 0;

  always @(posedge clk) begin
    if (design_live && harness.dut.u_rx.rx_seq_result.ts_valid) begin
      published_time <= harness.dut.timebase_all_now;
      published_seen <= 1;
      note("timestamp group published");
    end
    if (design_live && harness.dut.u_rx.fp_result.done) note("first path done");
    if (design_live && harness.dut.u_rx.place_acc_done)
      note("last sequence window position placed");
    if (design_live && harness.dut.u_rx.check_done) note("sequence check done");
  end

  // Record the keystream bits that each side takes
  int odd_samples = 0;
  bit tx_key_bits[$];
  bit rx_key_bits[$];

  always @(posedge clk) begin
    if (design_live && harness.dut.tx_sts_ready && harness.dut.sts_tx_valid)
      tx_key_bits.push_back(harness.dut.sts_tx_bit);
    if (design_live && harness.dut.rx_sts_ready && harness.dut.sts_rx_valid)
      rx_key_bits.push_back(harness.dut.sts_rx_bit);
    if (design_live && $test$plusargs("sequence_records") && harness.dut.u_rx.sts_trk_ref[0].valid)
      note($sformatf("sequence record %0d", harness.dut.u_rx.sts_trk_ref[0].y[1].i));
    if (design_live && $test$plusargs(
            "sequence_records"
        ) && harness.dut.u_rx.u_sts_place.active_q) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        // Declare these automatic, because a static initializer runs only once
        automatic int value = int'(harness.dut.u_rx.front_corr_lanes[0].sample[lane].i);
        automatic int magnitude = (value < 0) ? -value : value;
        if (!(magnitude == 0 || magnitude == 8 || magnitude == 38 || magnitude == 63) ||
            harness.dut.u_rx.front_corr_lanes[0].sample[lane].q != 0) begin
          if (odd_samples < 8)
            note($sformatf(
                 "derotated sample %0d,%0d is not a pulse value",
                 value,
                 harness.dut.u_rx.front_corr_lanes[0].sample[lane].q
                 ));
          odd_samples++;
        end
      end
    end
    if (design_live && $test$plusargs(
            "sequence_records"
        ) && harness.dut.u_rx.u_sts_place.active_q &&
            (harness.dut.u_rx.front_corr_label.skip ||
             harness.dut.u_rx.front_corr_label.lane[0].repeat_tap))
      note($sformatf(
           "slip in the sequence: skip %0b repeat %0b",
           harness.dut.u_rx.front_corr_label.skip,
           harness.dut.u_rx.front_corr_label.lane[0].repeat_tap
           ));
  end

  // Watch for a notch that finds a tone in the clean loopback
  int notch_finds = 0;
  logic [NUM_ANTENNAS-1:0][NOTCHES_PER_ANTENNA-1:0] notch_found_q = '0;

  always @(posedge clk) begin
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      for (int notch = 0; notch < NOTCHES_PER_ANTENNA; notch++) begin
        automatic mnr_notch_status_t status = harness.dut.u_rx.rx_regs_notch_status[antenna][notch];
        automatic logic found = design_live && harness.dut.u_rx.seq_rx_enable && status.found;
        notch_found_q[antenna][notch] <= found;
        if (found && !notch_found_q[antenna][notch]) begin
          note($sformatf(
               "antenna %0d notch %0d found a tone, FREQUENCY %0d",
               antenna,
               notch,
               $signed(
                   status.frequency
               )
               ));
          notch_finds++;
        end
      end
    end
  end

  // Measure the detector latency from the last stream entry to the rate load
  longint unsigned last_entry_cycle = 0;
  logic [NUM_LANES-1:0] last_entry_lanes = '0;

  always @(posedge clk) begin
    if (|harness.dut.u_rx.eng_acq_valid[0]) begin
      last_entry_cycle <= sys.cycle;
      last_entry_lanes <= harness.dut.u_rx.eng_acq_valid[0];
    end
    if (harness.dut.u_rx.acq_front_rate_load)
      note($sformatf(
           "rate load %0d clocks after the last stream entry (lanes %b)",
           sys.cycle - last_entry_cycle,
           last_entry_lanes
           ));
  end

  // RF port answers at once
  assign radio.rf_ready = 1'b1;

  // DAC to ADC loopback, D samples late on both antennas
  mnr_iq8_t dac_history[HistorySamples];
  int unsigned loop_delay = 3;

  // Pulse peaks on the DAC port, which all lie on the 8-sample grid of the frame
  bit peak_grid_set = 0;
  longint unsigned peak_grid_base = 0;
  int peak_off_grid = 0;
  int peak_count = 0;
  longint unsigned last_peak_index = 0;
  longint unsigned last_peak_gap = 0;
  int last_peak_sign = 1;
  longint tail_sum = 0;

  // Radio gain, 1 dB a gain index, unity at ReferenceGain
  // The gain is applied only in the AGC cases, so that the other cases keep
  // the plain loopback bit for bit.
  bit gain_model = 0;
  int applied_gain = ReferenceGain;
  int channel_db = 0;

  initial begin
    foreach (dac_history[index]) dac_history[index] = '0;
  end

  function automatic logic signed [SAMPLE_WIDTH-1:0] scale_sample(
      input logic signed [SAMPLE_WIDTH-1:0] value, input real factor);
    int scaled = int'($rtoi($floor(factor * real'(value) + 0.5)));
    if (scaled > 127) scaled = 127;
    if (scaled < -128) scaled = -128;
    return SAMPLE_WIDTH'(scaled);
  endfunction

  always @(posedge clk) begin
    longint unsigned next_index;
    mnr_iq8_t value;
    real factor;

    // Take a new gain from the port handshake for the next ADC clock
    if (radio.rf_valid && radio.rf_ready) applied_gain = int'(radio.rf_gain);
    factor = 10.0 ** (real'(applied_gain - ReferenceGain + channel_db) / 20.0);

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      dac_history[(3*sys.cycle+lane)%HistorySamples] = radio.dac_sample[lane];
      if (peak_grid_set && 3 * sys.cycle + lane > last_peak_index + 3 &&
          3 * sys.cycle + lane <= last_peak_index + 60 && last_peak_gap > 100)
        tail_sum += last_peak_sign * int'(radio.dac_sample[lane].i);
      if (radio.dac_sample[lane].i == 63 || radio.dac_sample[lane].i == -63) begin
        last_peak_gap   = 3 * sys.cycle + lane - last_peak_index;
        last_peak_index = 3 * sys.cycle + lane;
        last_peak_sign  = (radio.dac_sample[lane].i > 0) ? 1 : -1;
        if (!peak_grid_set) begin
          peak_grid_set  = 1;
          peak_grid_base = 3 * sys.cycle + lane;
        end else if ((3 * sys.cycle + lane - peak_grid_base) % 8 != 0) begin
          peak_off_grid++;
        end
        peak_count++;
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      next_index = 3 * (sys.cycle + 1) + lane;
      value = (next_index >= loop_delay) ? dac_history[(next_index-loop_delay)%HistorySamples] : '0;
      if (gain_model) begin
        value.i = scale_sample(value.i, factor);
        value.q = scale_sample(value.q, factor);
      end
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        radio.adc_sample[antenna][lane] <= value;
      end
    end
  end

  // Log AGC requests, reports and the detection of the current receive
  longint unsigned agc_request_cycles[$];
  int agc_request_gains[$];
  int agc_forced_in_estimate = 0;
  int agc_forced_after_stop = 0;
  longint unsigned detect_cycle = 0;
  bit detect_seen = 0;

  task automatic clear_agc_log();
    agc_request_cycles.delete();
    agc_request_gains.delete();
    agc_forced_in_estimate = 0;
    agc_forced_after_stop = 0;
    detect_seen = 0;
  endtask

  always @(posedge clk) begin
    if (design_live && harness.dut.u_rx.agc_rf_request) begin
      agc_request_cycles.push_back(sys.cycle);
      agc_request_gains.push_back(int'(harness.dut.u_rx.agc_rf_gain));
      note($sformatf("AGC requests gain %0d", harness.dut.u_rx.agc_rf_gain));
    end
    if (design_live && harness.dut.u_rx.u_agc.agc_ctl_forced &&
        harness.dut.u_rx.u_ctrl.state_q.name() == "CTL_ESTIMATE") begin
      agc_forced_in_estimate++;
      note("forced AGC step during accumulation");
    end
    if (design_live && harness.dut.u_rx.u_agc.agc_ctl_forced && harness.dut.u_rx.ctl_agc_stopped) begin
      agc_forced_after_stop++;
      note("forced AGC step after the estimate stopped");
    end
    if (design_live && harness.dut.u_rx.rx_seq_event.detect && !detect_seen) begin
      detect_seen  <= 1;
      detect_cycle <= sys.cycle;
      note("preamble detected");
    end
    if (gain_model && $test$plusargs(
            "agc_windows"
        ) && harness.dut.u_rx.u_agc.front_agc_window_done_q[0])
      note($sformatf(
           "AGC window power %0d clip %0d",
           harness.dut.u_rx.u_agc.front_agc_power_q[0],
           harness.dut.u_rx.u_agc.front_agc_clip_count_q[0]
           ));
  end

  // Count the write beats that land in the dump area
  int dump_words = 0;
  logic [63:0] write_bursts[$];
  int write_lengths[$];
  int write_beats_waiting = 0;
  int write_beat = 0;

  always @(posedge clk) begin
    if (design_live && axi.awvalid && axi.awready) begin
      write_bursts.push_back(64'(axi.awaddr));
      write_lengths.push_back(int'(axi.awlen) + 1);
    end
    if (design_live && axi.wvalid && axi.wready) write_beats_waiting++;
    while (write_beats_waiting > 0 && write_bursts.size() != 0) begin
      if (write_bursts[0] + 64'(8 * write_beat) >= DumpAddress) dump_words++;
      write_beats_waiting--;
      write_beat++;
      if (write_beat == write_lengths[0]) begin
        write_beat = 0;
        void'(write_bursts.pop_front());
        void'(write_lengths.pop_front());
      end
    end
  end

  // Read and write memory words by word index
  function automatic bit word_written(longint unsigned word_index);
    for (int b = 0; b < 8; b++) begin
      if (memory.mem.exists(64'(8 * word_index + b))) return 1;
    end
    return 0;
  endfunction

  function automatic logic [63:0] word_at(longint unsigned word_index);
    return word_written(word_index) ? memory.read_word(64'(8 * word_index)) : '1;
  endfunction

  function automatic void store_word(longint unsigned word_index, logic [63:0] value);
    for (int b = 0; b < 8; b++) memory.write_byte(64'(8 * word_index + b), value[8*b+:8]);
  endfunction

  function automatic void forget_word(longint unsigned word_index);
    for (int b = 0; b < 8; b++) memory.mem.delete(64'(8 * word_index + b));
  endfunction

  // Register access
  task automatic write_register(input logic [11:0] address, input logic [31:0] data);
    logic [1:0] response;
    mnr_tb_axil_status_e status;
    host.write(address, data, 4'hF, response, status, 1);
    if (status != AXIL_DONE)
      error($sformatf("write of 0x%03h ended with %s", address, status.name()));
    else if (response != 2'b00) error($sformatf("write of 0x%03h answered %0d", address, response));
  endtask

  task automatic read_register(input logic [11:0] address, output logic [31:0] data);
    logic [1:0] response;
    mnr_tb_axil_status_e status;
    host.read(address, data, response, status, 1);
    if (status != AXIL_DONE)
      error($sformatf("read of 0x%03h ended with %s", address, status.name()));
    else if (response != 2'b00) error($sformatf("read of 0x%03h answered %0d", address, response));
  endtask

  // Wait for interrupt bits, then clear them
  task automatic wait_irq(input logic [31:0] bits, input longint clocks,
                          output logic [31:0] status);
    longint unsigned limit = sys.cycle + clocks;
    status = '0;
    while ((status & bits) == 0 && sys.cycle < limit) begin
      repeat (64) @(posedge clk);
      read_register(REG_IRQ_STATUS, status);
    end
    write_register(REG_IRQ_STATUS, status);
  endtask

  // Maximal-length code of L = 31 or 127 as +1 and -1 elements
  function automatic logic [2*CODE_LEN_MAX-1:0] m_sequence(input int length);
    logic [6:0] state = 7'h01;
    logic [2*CODE_LEN_MAX-1:0] code = '0;
    for (int element = 0; element < length; element++) begin
      logic feedback;
      code[2*element+:2] = state[0] ? CODE_MINUS : CODE_PLUS;
      if (length == 31) begin
        feedback = state[0] ^ state[3];
        state = {2'b00, feedback, state[4:1]};
      end else begin
        feedback = state[0] ^ state[1];
        state = {feedback, state[6:1]};
      end
    end
    return code;
  endfunction

  int sts_pulses = 0;
  int acq_threshold = 'h1_0000;

  // Load the code and the receive settings
  task automatic configure(input int length, input bit dump, input int payload_length);
    logic [2*CODE_LEN_MAX-1:0] code = m_sequence(length);
    for (int word = 0; word < 8; word++) begin
      write_register(REG_CODE0 + 12'(4 * word), code[32*word+:32]);
    end
    write_register(REG_CODE_LEN, 32'(length));
    write_register(REG_PRE_SYMBOLS, 32'(PreambleSymbols));
    write_register(REG_STS_PULSES, 32'(sts_pulses));
    write_register(REG_TX_HEADER, 32'(HeaderMessage << PAYLOAD_LENGTH_WIDTH | payload_length));
    write_register(REG_OP_CTRL, dump ? 32'h4 : 32'h0);
    write_register(REG_P_REF, 32'(PrefTap));
    write_register(REG_RX_WINDOW, 32'(RxWindow));
    write_register(REG_RX_DELIM_LIMIT, 32'(delim_limit));
    // Shift the acquisition input so that a clean L = 127 peak stays below
    // the 9-bit limit, or the peak ties with its neighbour
    write_register(REG_ACQ_CONFIG, (length == 31) ? 32'h0000_0408 : 32'h0000_0508);
    write_register(REG_ACQ_THRESHOLD, 32'(acq_threshold));
    write_register(REG_DELIM_CONFIG, (length == 31) ? 32'h0000_A006 : 32'h0000_A008);
    write_register(REG_RAKE_SHIFT, 32'(PayloadShift << 8));
    write_register(REG_FP_CONFIG, 32'h0040_0508);
    write_register(REG_FP_NOISE_OFFSET, 32'd100);
    write_register(REG_IRQ_ENABLE, 32'h3B);
    write_register(REG_DUMP_ADDR_LO, DumpAddress[31:0]);
    write_register(REG_DUMP_ADDR_HI, DumpAddress[63:32]);
    write_register(REG_RX_BUF_ADDR_LO, RxBufferAddress[31:0]);
    write_register(REG_RX_BUF_ADDR_HI, RxBufferAddress[63:32]);
    write_register(REG_TX_BUF_ADDR_LO, TxBufferAddress[31:0]);
    write_register(REG_TX_BUF_ADDR_HI, TxBufferAddress[63:32]);
  endtask

  // Check the dumped peak taps. The delimiter symbols cancel, so each antenna
  // holds F - 8 noiseless preamble peaks of L x 63 on tap P_REF.
  task automatic check_dump(input int length, input logic [31:0] frames);
    longint expected = (longint'(frames) - DELIM_SYMBOLS) * length * 63;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      longint unsigned word_index = (longint'(DumpAddress) >> 3) + antenna * 8 * length + PrefTap;
      logic [63:0] word = word_at(word_index);
      if (longint'($signed(word[31:0])) != expected || word[63:32] != '0)
        error($sformatf(
              "L %0d: antenna %0d dump word of tap %0d is 0x%016h, expected I %0d and Q 0",
              length,
              antenna,
              PrefTap,
              word,
              expected
              ));
    end
  endtask

  // Check the sequence result, its dump and the publication latency
  // The noiseless sequence estimate holds P peaks of 63 on tap S_PRE (reset
  // value 96). The latency runs from the last sequence sample, or from the
  // end of the guard without a sequence, to the clock in which the timestamp
  // group reaches the registers.
  task automatic check_sequence(input int length, input bit dump, input logic [31:0] rx_status,
                                input logic [TIME_WIDTH-1:0] rx_stamp);
    logic [31:0] sts_first_path;
    logic [TIME_WIDTH-1:0] last_sample;
    longint latency;
    read_register(REG_RX_STS_FIRST_PATH, sts_first_path);
    last_sample = rx_stamp + TIME_WIDTH'(64 * (32 * length + 128 * sts_pulses - 1));
    latency = (longint'(time_diff(published_time, last_sample)) + 191) / 192 + 1;
    note($sformatf(
         "P %0d: RX_STS_FIRST_PATH %0d, timestamp published %0d clocks after the last %s sample",
         sts_pulses,
         sts_first_path[9:0],
         latency,
         (sts_pulses != 0) ? "sequence" : "guard"
         ));
    if (!published_seen) error($sformatf("L %0d: timestamp group never published", length));
    else if (latency > 6656)
      error($sformatf("L %0d: timestamp published %0d clocks after the last sample", length, latency
            ));
    if (!rx_status[6])
      error($sformatf("L %0d: RX_STATUS 0x%02h without TS_VALID", length, rx_status));
    if (tx_key_bits.size() != sts_pulses || rx_key_bits.size() != sts_pulses)
      error($sformatf(
            "L %0d: %0d keystream bits sent and %0d received for P %0d",
            length,
            tx_key_bits.size(),
            rx_key_bits.size(),
            sts_pulses
            ));
    foreach (tx_key_bits[p]) begin
      if (p < rx_key_bits.size() && tx_key_bits[p] != rx_key_bits[p]) begin
        error($sformatf(
              "L %0d: keystream bit %0d sent %0b, received %0b",
              length,
              p,
              tx_key_bits[p],
              rx_key_bits[p]
              ));
        break;
      end
    end
    if (sts_pulses == 0) begin
      if (rx_status[4:3] != 2'b00)
        error($sformatf(
              "L %0d: RX_STATUS 0x%02h reports a check without a sequence", length, rx_status));
      return;
    end
    if (!rx_status[3] || rx_status[4])
      error($sformatf(
            "L %0d, P %0d: RX_STATUS 0x%02h, expected STS_CHECKED and no TAMPER",
            length,
            sts_pulses,
            rx_status
            ));
    if (sts_first_path[9:0] > 10'(PrefTap + 1) || sts_first_path[9:0] < 10'(PrefTap - 2))
      error($sformatf(
            "L %0d: sequence first path on tap %0d, expected near P_REF %0d",
            length,
            sts_first_path[9:0],
            PrefTap
            ));
    if ($test$plusargs("sequence_records"))
      note($sformatf("%0d derotated samples in the sequence are not pulse values", odd_samples));
    odd_samples = 0;
    if (dump && $test$plusargs("sequence_records")) begin
      for (int u = 92; u <= 100; u++) begin
        longint unsigned word_index = (longint'(DumpAddress) >> 3) + 16 * length + u;
        logic [63:0] word = word_at(word_index);
        note($sformatf(
             "sequence dump tap %0d: I %0d Q %0d", u, $signed(word[31:0]), $signed(word[63:32])));
      end
    end
    if (dump) begin
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        longint unsigned word_index = (longint'(DumpAddress) >> 3) + 16 * length + 128 * antenna + 96;
        logic [63:0] word = word_at(word_index);
        if (longint'($signed(word[31:0])) != 63 * longint'(sts_pulses) || word[63:32] != '0)
          error($sformatf(
                "L %0d: antenna %0d sequence dump word of tap 96 is 0x%016h, expected I %0d",
                length,
                antenna,
                word,
                63 * sts_pulses
                ));
      end
    end
  endtask

  // Fill the transmit buffer with random bytes and clear the receive buffer
  task automatic load_payload(input int payload_length, output byte unsigned sent[$]);
    sent.delete();
    for (int n = 0; n < payload_length; n++) sent.push_back(byte'($urandom));
    for (int word = 0; word < (payload_length + 7) / 8 + 1; word++) begin
      logic [63:0] value;
      value = '0;
      for (int k = 0; k < 8; k++) begin
        if (8 * word + k < payload_length) value[8*k+:8] = sent[8*word+k];
      end
      store_word((longint'(TxBufferAddress) >> 3) + word, value);
      forget_word((longint'(RxBufferAddress) >> 3) + word);
    end
  endtask

  // Compare the receive buffer with the sent bytes
  task automatic check_payload(input int length, input byte unsigned sent[$]);
    foreach (sent[n]) begin
      logic [63:0] address;
      logic [ 7:0] value;
      address = RxBufferAddress + 64'(n);
      value   = memory.mem.exists(address) ? memory.mem[address] : 8'hxx;
      if (value !== sent[n]) begin
        error($sformatf(
              "L %0d: receive buffer byte %0d of %0d is 0x%02h, sent 0x%02h",
              length,
              n,
              sent.size(),
              value,
              sent[n]
              ));
        return;
      end
    end
    note($sformatf("receive buffer holds the %0d sent bytes", sent.size()));
  endtask

  // Read every event counter
  // Decide the outcome that RX_DELIM_LIMIT sets for a 64-symbol preamble
  function automatic bit delim_timeout_expected();
    if (delim_limit >= PreambleSymbols + DELIM_SYMBOLS) return 0;
    if (delim_limit < DelimTimeoutBelow) return 1;
    fail($sformatf(
         "RX_DELIM_LIMIT %0d leaves the outcome open, use below %0d or from %0d",
         delim_limit,
         DelimTimeoutBelow,
         PreambleSymbols + DELIM_SYMBOLS
         ));
    return 0;
  endfunction

  // Check a receive that the delimiter limit ended inside the window
  task automatic check_delim_timeout(input int length, input logic [31:0] irq_status,
                                     input logic [31:0] rx_status, input byte unsigned sent[$],
                                     input logic [31:0] counts_before[NUM_COUNTERS]);
    logic [31:0] counts_after[NUM_COUNTERS];
    if (!irq_status[IRQ_ERROR])
      error($sformatf(
            "L %0d: delimiter timeout without ERROR, IRQ_STATUS 0x%02h", length, irq_status));
    if (rx_status[0] || rx_status[6])
      error($sformatf("L %0d: RX_STATUS 0x%02h after a delimiter timeout", length, rx_status));
    if (published_seen)
      error($sformatf("L %0d: timestamp group published without a delimiter", length));
    if (dump_words != 0)
      error($sformatf("L %0d: dump wrote %0d words without a delimiter", length, dump_words));
    foreach (sent[index]) begin
      if (word_written((RxBufferAddress + longint'(index)) / 8))
        error($sformatf("L %0d: receive buffer written without a delimiter", length));
    end

    // Count one delimiter timeout in the window, one receive timeout at its end
    // and every forced gain step of the accumulation
    read_counters(counts_after);
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      int expected_step = (index == CounterRxTimeout || index == CounterDelimTimeout) ? 1 : 0;
      if (index == CounterAgcRestart) expected_step = agc_forced_in_estimate;
      if (counts_after[index] - counts_before[index] != 32'(expected_step))
        error($sformatf(
              "L %0d: counter 0x%03h moved by %0d, expected %0d",
              length,
              REG_COUNTER0 + 12'(4 * index),
              counts_after[index] - counts_before[index],
              expected_step
              ));
    end
  endtask

  task automatic read_counters(output logic [31:0] counts[NUM_COUNTERS]);
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      read_register(REG_COUNTER0 + 12'(4 * index), counts[index]);
    end
  endtask

  // Send one frame, play it back D samples later and check the receive
  task automatic run_case(input int length, input int delay_extra, input bit dump,
                          input int payload_length, input int agc_mode = AgcOff);
    longint frame_samples = 8 * length * (PreambleSymbols + 12) + 128 * sts_pulses + 32_768 +
        256 * (8 * payload_length + 22) + 7;
    byte unsigned sent[$];
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] rx_status;
    logic [31:0] header;
    logic [31:0] first_path;
    logic [31:0] frames;
    logic [31:0] angle;
    logic [TIME_WIDTH-1:0] tx_stamp;
    logic [TIME_WIDTH-1:0] rx_stamp;
    longint difference;
    longint expected;
    longint rx_done_clocks;
    int errors_before = error_count;
    logic [31:0] counts_before[NUM_COUNTERS];
    logic [31:0] counts_after[NUM_COUNTERS];
    dump_words = 0;
    notch_finds = 0;

    // Choose a delay past the end of the frame
    loop_delay = int'(frame_samples) + 3_000 + delay_extra;
    expected = 64 * longint'(loop_delay);
    note($sformatf(
         "case L %0d, N %0d, delay %0d samples, dump %0d, payload %0d bytes",
         length,
         PreambleSymbols,
         loop_delay,
         dump,
         payload_length
         ));
    configure(length, dump, payload_length);
    load_payload(payload_length, sent);

    // Start the radio 12 dB too high, with the AGC on
    if (agc_mode != AgcOff) begin
      note($sformatf(
           "AGC case %0d: RF_GAIN %0d, unity at %0d", agc_mode, AgcStartGain, ReferenceGain));
      write_register(REG_RF_GAIN, 32'(AgcStartGain));
      write_register(REG_RF_SETTLE, 32'(AgcSettleClocks));
      write_register(REG_AGC_CONFIG, 32'(AgcClipLevel << 16 | AgcClipRun << 8 | AgcWindowLog));
      write_register(REG_AGC_LEVELS, 32'(AgcLevelHigh << 16 | AgcLevelLow));
      write_register(REG_OP_CTRL, dump ? 32'h44 : 32'h40);
    end

    // Transmit at once
    peak_grid_set = 0;
    tail_sum = 0;
    peak_off_grid = 0;
    peak_count = 0;
    tx_key_bits.delete();
    rx_key_bits.delete();
    // Each frame advances the stored counter, so a commit before the transmit
    // and before the receive gives both ends the keystream of COUNTER_BASE.
    read_counters(counts_before);
    if (sts_pulses != 0) write_register(REG_CMD, 32'(1 << CMD_KEY_COMMIT));
    write_register(REG_CMD, 32'(1 << CMD_TX_START));
    wait_irq(32'(1 << IRQ_TX_DONE | 1 << IRQ_ERROR), frame_samples / 3 + TxMarginClocks, status);
    if (!status[IRQ_TX_DONE] || status[IRQ_ERROR]) begin
      error($sformatf("L %0d: transmit ended with IRQ_STATUS 0x%02h", length, status));
      return;
    end
    read_register(REG_TX_TS_LO, value);
    tx_stamp[31:0] = value;
    read_register(REG_TX_TS_HI, value);
    tx_stamp[39:32] = value[7:0];
    note($sformatf("transmit done, TX_TS 0x%010h", tx_stamp));
    if ($test$plusargs("sequence_records"))
      note($sformatf(
           "%0d DAC peaks, %0d off the 8-sample grid, sequence tail sum %0d",
           peak_count,
           peak_off_grid,
           tail_sum
           ));

    // Receive the loopback
    clear_agc_log();
    published_seen = 0;
    gain_model = agc_mode != AgcOff;
    channel_db = 0;
    if (sts_pulses != 0) write_register(REG_CMD, 32'(1 << CMD_KEY_COMMIT));
    write_register(REG_CMD, 32'(1 << CMD_RX_START));
    note("receive started");

    // Raise the channel gain a few frames into the accumulation
    if (agc_mode == AgcChannelJump) begin
      fork
        begin
          int frames_seen = 0;
          while (frames_seen < JumpFrames) begin
            @(posedge clk);
            if (harness.dut.u_rx.ctl_eng_mode == ENGINE_ESTIMATE && harness.dut.u_rx.eng_ctl_frame_start[0])
              frames_seen++;
          end
          channel_db = JumpDb;
          note($sformatf("channel gain raised by %0d dB", JumpDb));
        end
      join_none
    end

    // Raise it after the delimiter instead
    if (agc_mode == AgcLateJump) begin
      fork
        begin
          do @(posedge clk); while (!harness.dut.u_rx.rx_seq_event.delim_confirm);
          channel_db = JumpDb;
          note($sformatf("channel gain raised by %0d dB after the delimiter", JumpDb));
        end
      join_none
    end
    // Wait for the window to close when the delimiter limit ends the preamble
    rx_done_clocks = RxDoneClocks;
    if (delim_timeout_expected()) rx_done_clocks += longint'(RxWindow) * 8 * length / 3;
    wait_irq(32'(1 << IRQ_RX_DONE), rx_done_clocks, status);
    read_register(REG_STATUS, value);
    note($sformatf("IRQ_STATUS 0x%02h, STATUS 0x%02h", status, value));
    if (!status[IRQ_RX_DONE]) begin
      error($sformatf("L %0d: RX_DONE not raised, IRQ_STATUS 0x%02h", length, status));
      return;
    end

    // Read the results
    read_register(REG_RX_STATUS, rx_status);
    read_register(REG_RX_TS_LO, value);
    rx_stamp[31:0] = value;
    read_register(REG_RX_TS_HI, value);
    rx_stamp[39:32] = value[7:0];
    read_register(REG_RX_HEADER, header);
    read_register(REG_RX_FRAMES, frames);
    read_register(REG_RX_FIRST_PATH, first_path);
    read_register(REG_RX_ANGLE, angle);
    difference = longint'(time_diff(rx_stamp, tx_stamp));
    note($sformatf(
         "RX_STATUS 0x%02h, RX_TS 0x%010h, RX_HEADER 0x%04h, RX_FRAMES %0d, RX_FIRST_PATH tap %0d fraction %0d, RX_ANGLE %0d",
         rx_status,
         rx_stamp,
         header,
         frames,
         first_path[9:0],
         $signed(
             first_path[21:16]
         ),
         $signed(
             angle[15:0]
         )
         ));
    note($sformatf("receive minus transmit %0d units, expected %0d", difference, expected));

    // Expect a delimiter timeout when the limit ends the wait inside the preamble
    if (delim_timeout_expected()) begin
      check_delim_timeout(length, status, rx_status, sent, counts_before);
    end else begin
      // Check against the loopback
      if (difference < expected - 1 || difference > expected + 1)
        error($sformatf(
              "L %0d: receive minus transmit %0d units, expected %0d +/- 1",
              length,
              difference,
              expected
              ));
      if (!rx_status[0] || !rx_status[1] || !rx_status[2])
        error($sformatf(
              "L %0d: RX_STATUS 0x%02h without VALID, HEADER_OK and PAYLOAD_OK", length, rx_status
              ));
      if (header[15:0] != 16'(HeaderMessage << PAYLOAD_LENGTH_WIDTH | payload_length))
        error($sformatf(
              "L %0d: RX_HEADER 0x%04h, sent 0x%04h",
              length,
              header[15:0],
              16'(HeaderMessage << PAYLOAD_LENGTH_WIDTH | payload_length)
              ));
      check_payload(length, sent);
      if (frames < 16 || frames > PreambleSymbols + DELIM_SYMBOLS)
        error($sformatf(
              "L %0d: RX_FRAMES %0d outside 16 to %0d",
              length,
              frames,
              PreambleSymbols + DELIM_SYMBOLS
              ));
      if (first_path[9:0] > 10'(PrefTap + 1) || first_path[9:0] < 10'(PrefTap - 2))
        error($sformatf(
              "L %0d: first path on tap %0d, expected near P_REF %0d",
              length,
              first_path[9:0],
              PrefTap
              ));
      if (angle[15:0] != 16'h0000)
        error($sformatf("L %0d: RX_ANGLE %0d with identical antennas", length, angle[15:0]));
      if (dump && dump_words != 16 * length + 256)
        error($sformatf(
              "L %0d: dump wrote %0d words, expected %0d", length, dump_words, 16 * length + 256));
      if (dump) check_dump(length, frames);
      check_sequence(length, dump, rx_status, rx_stamp);
      if (notch_finds != 0)
        error($sformatf("L %0d: %0d notch finds in the clean loopback", length, notch_finds));

      // Check the AGC steps and the unverified flag
      if (rx_status[5] != (agc_forced_after_stop != 0))
        error($sformatf(
              "L %0d: RX_STATUS 0x%02h after %0d forced steps past the stop",
              length,
              rx_status,
              agc_forced_after_stop
              ));
      if (agc_mode == AgcOff && agc_request_cycles.size() != 0)
        error($sformatf(
              "L %0d: %0d AGC requests with AGC_ENABLE clear", length, agc_request_cycles.size()));
      if (agc_mode != AgcOff) begin
        int before_detect = 0;
        foreach (agc_request_cycles[index]) begin
          if (detect_seen && agc_request_cycles[index] < detect_cycle) before_detect++;
        end
        note($sformatf(
             "%0d AGC steps, %0d before the detection, gains %p",
             agc_request_cycles.size(),
             before_detect,
             agc_request_gains
             ));
        if (before_detect == 0) error($sformatf("L %0d: no AGC step before the detection", length));
        if (agc_mode == AgcStartHigh && before_detect != agc_request_cycles.size())
          error($sformatf("L %0d: AGC step after the detection", length));
        if (agc_mode == AgcChannelJump && agc_forced_in_estimate == 0)
          error($sformatf("L %0d: no forced AGC step during accumulation", length));
        if (agc_mode == AgcLateJump && agc_forced_after_stop == 0)
          error($sformatf("L %0d: no forced AGC step after the estimate stopped", length));
        if (agc_mode != AgcLateJump && agc_forced_after_stop != 0)
          error($sformatf("L %0d: forced AGC step after the estimate stopped", length));
      end

      // Expect one AGC_RESTART for each forced step reported during accumulation,
      // one UNVERIFIED for a frame with a forced step after the stop, and nothing else
      read_counters(counts_after);
      note($sformatf(
           "AGC_RESTART moved by %0d, UNVERIFIED by %0d",
           counts_after[CounterAgcRestart] - counts_before[CounterAgcRestart],
           counts_after[CounterUnverified] - counts_before[CounterUnverified]
           ));
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        int expected_step = 0;
        if (index == CounterAgcRestart) expected_step = agc_forced_in_estimate;
        if (index == CounterUnverified) expected_step = (agc_forced_after_stop != 0) ? 1 : 0;
        if (counts_after[index] - counts_before[index] != 32'(expected_step))
          error($sformatf(
                "L %0d: counter 0x%03h moved by %0d, expected %0d",
                length,
                REG_COUNTER0 + 12'(4 * index),
                counts_after[index] - counts_before[index],
                expected_step
                ));
      end
    end

    // Return to the plain loopback
    if (agc_mode != AgcOff) begin
      gain_model = 0;
      channel_db = 0;
      write_register(REG_OP_CTRL, 32'h0);
      write_register(REG_RF_GAIN, 32'd32);
      write_register(REG_RF_SETTLE, 32'd64);
    end
    note($sformatf(
         "case L %0d, delay %0d: %s",
         length,
         loop_delay,
         (error_count == errors_before) ? "good" : "bad"
         ));
  endtask

  // Test sequence
  initial begin
    int only_length = 0;
    bit sequence_only = 0;
    void'($value$plusargs("length=%d", only_length));
    void'($value$plusargs("delim_limit=%d", delim_limit));
    void'($value$plusargs("acq_threshold=%d", acq_threshold));
    sequence_only = $test$plusargs("sequence_only");

    // Build the register master and an always ready memory
    mnr_tb_log::test_name = TestName;
    host = new(axil, sys);
    memory = new(axi, sys);
    memory.configure_backpressure(100, 100, 0, 0);

    // Drive every input idle
    host.idle();
    memory.drive_idle();
    radio.adc_sample = '0;

    // Power up with the checkers off, then give every flop a reset edge
    $assertoff;
    sys.rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #1 sys.rst_n = 1'b0;
    watch = 1'b1;
    @(posedge clk);
    #1 $asserton;

    // Start the register master and the memory
    fork
      host.run();
      memory.run();
    join_none
    note("reset");
    repeat (5) @(posedge clk);
    sys.rst_n <= 1'b1;
    repeat (10) @(posedge clk);

    if (!sequence_only && (only_length == 0 || only_length == 31)) begin
      run_case(31, 0, 0, 0);
      run_case(31, 1, 1, 1);
      run_case(31, 2, 0, 37);
    end
    if (!sequence_only && (only_length == 0 || only_length == 127)) begin
      run_case(127, 1, 0, 37);
      run_case(127, 2, 1, 0);
      run_case(127, 0, 0, 1);
      run_case(127, 3, 0, 5, AgcStartHigh);
      run_case(127, 1, 0, 0, AgcChannelJump);
      run_case(127, 2, 0, 0, AgcLateJump);
    end

    // Sequence of 128 and 4,096 pulses
    sts_pulses = 128;
    run_case(127, 1, 1, 5);
    sts_pulses = 4096;
    run_case(31, 2, 1, 3);
    sts_pulses = 0;

    // End one wait on the delimiter limit inside the preamble
    if (!sequence_only && delim_limit == RxDelimLimit) begin
      delim_limit = DelimTimeoutBelow / 2;
      run_case(31, 0, 0, 5);
      delim_limit = RxDelimLimit;
    end

    mnr_tb_log::finish();
  end

endmodule
