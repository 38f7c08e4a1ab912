// Figures testbench

module mnr_figures_tb;
  import mnr_pkg::*;

  localparam string TestName = "figures";
  localparam int AxiAddrWidth = 40;
  localparam int StimulusBits = NUM_ANTENNAS * NUM_LANES * 2 * ADC_WIDTH;
  localparam int CodeWords = 8;
  localparam int ResetCycles = 8;
  localparam int StartDelayCycles = 24;
  localparam int DrainCycles = 20_000;
  localparam int ResultRegisters = 6;

  // Plusargs with their defaults
  string stimulus = "";
  longint unsigned watchdog = 10_000_000;
  int restart = 0;
  int delim_shift = 12;
  int acq_alpha = 'h400;
  int acq_threshold = 'h400;
  int acq_block = 8;
  int acq_shift = 4;
  int cfar = 1;
  int rx_window = 1024;
  int rx_delim_limit = 4112;
  int code_len = 127;
  logic [31:0] code_word[CodeWords];

  // Clock and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #1.502ns clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Design ports
  mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] adc_sample = '0;
  mnr_iq8_t [NUM_LANES-1:0] dac_sample;
  logic dac_enable;
  logic rf_valid;
  logic [RF_GAIN_WIDTH-1:0] rf_gain;
  logic [1:0] rf_mode;
  logic host_irq;

  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [AXIL_ADDR_WIDTH-1:0] s_axil_awaddr = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [AXIL_DATA_WIDTH-1:0] s_axil_wdata = '0;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [AXIL_ADDR_WIDTH-1:0] s_axil_araddr = '0;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  logic [AXIL_DATA_WIDTH-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  logic m_axi_awvalid;
  logic [AXI_ID_WIDTH-1:0] m_axi_awid;
  logic [AxiAddrWidth-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic [AXI_DATA_WIDTH-1:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid = 1'b0;
  logic m_axi_bready;
  logic [AXI_ID_WIDTH-1:0] m_axi_bid = '0;
  logic m_axi_arvalid;
  logic [AXI_ID_WIDTH-1:0] m_axi_arid;
  logic [AxiAddrWidth-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rready;

  mnr_top #(
      .AXI_ADDR_WIDTH(AxiAddrWidth)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .adc_mnr_sample(adc_sample),
      .mnr_dac_sample(dac_sample),
      .mnr_dac_enable(dac_enable),
      .mnr_rf_valid  (rf_valid),
      .rf_mnr_ready  (1'b1),
      .mnr_rf_gain   (rf_gain),
      .mnr_rf_mode   (rf_mode),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (4'hF),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b1),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b1),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (2'b00),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b0),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     ('0),
      .m_axi_rdata   ('0),
      .m_axi_rresp   (2'b00),
      .m_axi_rlast   (1'b0),
      .mnr_host_irq  (host_irq)
  );

  // Finish with one verdict line
  task automatic finish(input bit passed, input string reason);
    if (passed) begin
      $display("TEST PASSED %s", TestName);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s", TestName, reason);
      $fatal(1, "%s", reason);
    end
  endtask

  // Stop a run that never ends
  always @(posedge clk) begin
    if (cycle > watchdog) finish(1'b0, $sformatf("watchdog at cycle %0d", cycle));
  end

  // Answer write bursts, one response per WLAST
  int pending_responses = 0;

  always @(negedge clk) begin
    if (m_axi_bvalid && m_axi_bready) pending_responses--;
    if (m_axi_wvalid && m_axi_wlast) pending_responses++;
    if (m_axi_awvalid) m_axi_bid = m_axi_awid;
    m_axi_bvalid = pending_responses > 0;
  end

  // Refuse reads, which no receive issues
  always @(negedge clk) begin
    if (rst_n && m_axi_arvalid) finish(1'b0, "unexpected AXI read request");
  end

  // Write one register
  task automatic reg_write(input logic [AXIL_ADDR_WIDTH-1:0] address, input logic [31:0] data);
    logic address_taken;
    logic data_taken;
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = address;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = data;
    while (s_axil_awvalid || s_axil_wvalid) begin
      @(posedge clk);
      address_taken = s_axil_awvalid && s_axil_awready;
      data_taken = s_axil_wvalid && s_axil_wready;
      @(negedge clk);
      if (address_taken) s_axil_awvalid = 1'b0;
      if (data_taken) s_axil_wvalid = 1'b0;
    end
    s_axil_bready = 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  // Read one register and the cycle of its AR handshake
  task automatic reg_read(input logic [AXIL_ADDR_WIDTH-1:0] address, output logic [31:0] data,
                          output longint unsigned handshake);
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = address;
    do @(posedge clk); while (!s_axil_arready);
    handshake = cycle;
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  // Stream the stimulus, one line a clock
  int stimulus_file = 0;
  bit streaming = 1'b0;
  bit stream_done = 1'b0;
  longint unsigned stream_first = 0;
  longint unsigned stream_lines = 0;

  always @(negedge clk) begin
    logic [StimulusBits-1:0] word;
    if (streaming && !stream_done) begin
      if ($fscanf(stimulus_file, "%h", word) == 1) begin
        adc_sample = word;
        if (stream_lines == 0) stream_first = cycle;
        stream_lines++;
      end else begin
        adc_sample  = '0;
        stream_done = 1'b1;
      end
    end
  end

  // Configure, start and watch the receive
  initial begin
    automatic string header_line;
    automatic logic [31:0] value;
    automatic logic [31:0] time_low;
    automatic logic [31:0] time_high;
    automatic logic [31:0] results[ResultRegisters];
    automatic longint unsigned handshake;
    automatic longint unsigned time_cycle;
    automatic longint unsigned last_change[ResultRegisters];
    automatic longint unsigned detect_cycle = 0;
    automatic longint unsigned preamble_cycles = 0;
    automatic longint unsigned last_poll = 0;
    automatic longint unsigned end_cycle = 0;
    automatic logic [3:0] state = SEQ_IDLE;
    automatic logic [3:0] previous_state = SEQ_IDLE;
    automatic int detections = 0;
    automatic int starts = 0;
    automatic
    logic [AXIL_ADDR_WIDTH-1:0]
    result_address[ResultRegisters] = '{
        REG_RX_STATUS,
        REG_RX_TS_LO,
        REG_RX_TS_HI,
        REG_RX_FIRST_PATH,
        REG_RX_PEAK_POWER,
        REG_RX_ANGLE
    };

    // Read the plusargs
    if (!$value$plusargs("stimulus=%s", stimulus)) finish(1'b0, "no +stimulus file given");
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("restart=%d", restart));
    void'($value$plusargs("delim_shift=%d", delim_shift));
    void'($value$plusargs("acq_alpha=%d", acq_alpha));
    void'($value$plusargs("acq_threshold=%d", acq_threshold));
    void'($value$plusargs("acq_block=%d", acq_block));
    void'($value$plusargs("acq_shift=%d", acq_shift));
    void'($value$plusargs("cfar=%d", cfar));
    void'($value$plusargs("rx_window=%d", rx_window));
    void'($value$plusargs("rx_delim_limit=%d", rx_delim_limit));
    void'($value$plusargs("code_len=%d", code_len));
    for (int word = 0; word < CodeWords; word++) begin
      code_word[word] = '0;
      void'($value$plusargs($sformatf("code%0d=%%h", word), code_word[word]));
    end

    // Open the stimulus past its header line
    stimulus_file = $fopen(stimulus, "r");
    if (stimulus_file == 0) finish(1'b0, $sformatf("cannot open %s", stimulus));
    if ($fgets(header_line, stimulus_file) == 0 || header_line.substr(0, 8) != "# mnr_adc")
      finish(1'b0, $sformatf("%s has no mnr_adc header", stimulus));

    // Pulse the reset, whose falling edge must come after time zero
    #1ps rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (ResetCycles) @(negedge clk);
    $display("[figures] cycle %0d reset released, stimulus %s", cycle, stimulus);

    // Load the code and the receive settings
    for (int word = 0; word < CodeWords; word++) begin
      reg_write(REG_CODE0 + 12'(4 * word), code_word[word]);
    end
    reg_write(REG_CODE_LEN, 32'(code_len));
    reg_write(REG_OP_CTRL, 32'((1 << 4) | (cfar << 5)));
    reg_write(REG_ACQ_CONFIG, 32'(acq_block | (acq_shift << 8)));
    reg_write(REG_ACQ_ALPHA, 32'(acq_alpha));
    reg_write(REG_ACQ_THRESHOLD, 32'(acq_threshold));
    reg_write(REG_DELIM_CONFIG, 32'(delim_shift | (160 << 8)));
    reg_write(REG_RX_WINDOW, 32'(rx_window));
    reg_write(REG_RX_DELIM_LIMIT, 32'(rx_delim_limit));
    reg_write(REG_IRQ_ENABLE, 32'h3F);

    // Tie cycles to the time base
    @(negedge clk);
    reg_read(REG_TIME_LO, time_low, time_cycle);
    reg_read(REG_TIME_HI, time_high, handshake);

    // Start the stimulus, then the receive
    streaming = 1'b1;
    repeat (StartDelayCycles) @(negedge clk);
    reg_write(REG_CMD, 32'(1 << CMD_RX_START));
    starts++;
    $display("[figures] cycle %0d receive started, stream from cycle %0d", cycle, stream_first);

    // Poll the state, and the results from the header on
    for (int index = 0; index < ResultRegisters; index++) begin
      results[index] = '0;
      last_change[index] = 0;
    end
    forever begin
      reg_read(REG_STATUS, value, handshake);
      previous_state = state;
      state = value[3:0];
      if (previous_state == SEQ_RX_PREAMBLE && !stream_done)
        preamble_cycles += handshake - last_poll;
      last_poll = handshake;
      if (previous_state == SEQ_RX_PREAMBLE && state == SEQ_RX_DELIMITER) begin
        detections++;
        if (detect_cycle == 0) detect_cycle = handshake;
        $display("[figures] cycle %0d detection %0d", handshake, detections);
      end
      if (state >= SEQ_RX_HEADER && state <= SEQ_DUMP) begin
        for (int index = 0; index < ResultRegisters; index++) begin
          reg_read(result_address[index], value, handshake);
          if (value != results[index]) last_change[index] = handshake;
          results[index] = value;
        end
      end
      if (state == SEQ_IDLE && previous_state != SEQ_IDLE) begin
        $display("[figures] cycle %0d receive %0d ended", handshake, starts);
        if (restart == 0 || stream_done) break;
        reg_write(REG_CMD, 32'(1 << CMD_RX_START));
        starts++;
      end
      if (stream_done && end_cycle == 0) end_cycle = cycle;
      if (end_cycle != 0 && cycle > end_cycle + longint'(DrainCycles)) break;
    end

    // Read the final results and the counters
    for (int index = 0; index < ResultRegisters; index++) begin
      reg_read(result_address[index], value, handshake);
      if (value != results[index]) last_change[index] = handshake;
      results[index] = value;
    end
    $write("FIGURE stream_first=%0d time_cycle=%0d time_lo=%0d time_hi=%0d", stream_first,
           time_cycle, time_low, time_high);
    $write(" lines=%0d starts=%0d detections=%0d detect_cycle=%0d preamble_cycles=%0d",
           stream_lines, starts, detections, detect_cycle, preamble_cycles);
    $write(" state=%0d rx_status=%0d ts_lo=%0d ts_hi=%0d first_path=%0d peak=%0d angle=%0d", state,
           results[0], results[1], results[2], results[3], results[4], results[5]);
    $write(" status_cycle=%0d ts_cycle=%0d quality_cycle=%0d angle_cycle=%0d", last_change[0],
           last_change[1] > last_change[2] ? last_change[1] : last_change[2], last_change[4],
           last_change[5]);
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      reg_read(REG_COUNTER0 + 12'(4 * counter), value, handshake);
      $write(" counter%0d=%0d", counter, value);
    end
    $write("\n");
    $fclose(stimulus_file);
    finish(1'b1, "");
  end

endmodule
