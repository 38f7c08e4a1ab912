// Host register file

module mnr_regs
  import mnr_pkg::*;
#(
    localparam int KEY_WIDTH = 128,
    localparam int NONCE_WIDTH = 96,
    localparam int CODE_BITS = 2 * CODE_LEN_MAX,
    localparam int STROBE_WIDTH = AXIL_DATA_WIDTH / 8
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    // verilator lint_off UNUSEDSIGNAL
    // Protection is not checked, and address bits 1:0 are ignored because
    // every register is a whole word.
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [AXIL_ADDR_WIDTH-1:0] s_axil_awaddr,
    input  logic [                2:0] s_axil_awprot,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    input  logic [AXIL_DATA_WIDTH-1:0] s_axil_wdata,
    input  logic [   STROBE_WIDTH-1:0] s_axil_wstrb,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    output logic [                1:0] s_axil_bresp,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    input  logic [AXIL_ADDR_WIDTH-1:0] s_axil_araddr,
    input  logic [                2:0] s_axil_arprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    output logic [AXIL_DATA_WIDTH-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,

    // Time base
    input  logic [TIME_WIDTH-1:0] timebase_regs_now,
    output logic                  regs_timebase_load,
    output logic [TIME_WIDTH-1:0] regs_timebase_value,

    // Configuration, commands and tables
    output mnr_cfg_t                     regs_all_cfg,
    output mnr_cmd_t                     regs_seq_cmd,
    output logic     [    CODE_BITS-1:0] regs_acq_code,
    output logic     [    KEY_WIDTH-1:0] regs_sts_key,
    output logic     [  NONCE_WIDTH-1:0] regs_sts_nonce,
    output logic     [COUNTER_WIDTH-1:0] regs_sts_counter,

    // Sequencer status and events
    input mnr_seq_state_t                     seq_regs_state,
    input logic                               seq_regs_busy,
    input logic                               seq_regs_tx_active,
    input logic                               seq_regs_rx_active,
    input mnr_events_t                        seq_regs_events,
    input mnr_events_t                        seq_regs_extra_events,
    input logic           [     NUM_IRQS-1:0] seq_regs_irq_set,
    input logic                               seq_regs_rx_start,
    input logic                               seq_regs_sts_capture,
    input logic                               seq_regs_counter_advance,
    input logic           [COUNTER_WIDTH-1:0] seq_regs_counter_amount,
    input logic                               dma_regs_timeout_pending,

    // Ranging round status and records
    input mnr_round_status_t                           seq_regs_round_status,
    input logic                                        seq_regs_round_start,
    input logic                                        seq_regs_record_write,
    input logic              [ROUND_MESSAGE_WIDTH-1:0] seq_regs_record_message,
    input mnr_record_t                                 seq_regs_record,

    // Results
    input mnr_rx_result_t                                                rx_regs_result,
    input mnr_notch_status_t [NUM_ANTENNAS-1:0][NOTCHES_PER_ANTENNA-1:0] rx_regs_notch_status,
    // verilator lint_off UNUSEDSIGNAL
    // Only the start pulse and the timestamp are read here.
    input mnr_tx_status_t                                                tx_regs_status,
    // verilator lint_on UNUSEDSIGNAL

    // Interrupt
    output logic mnr_host_irq
);

  localparam int CODE_WORDS = 8;
  localparam int CODE_STORE_BITS = CODE_WORDS * AXIL_DATA_WIDTH;
  localparam int NUM_KEY_WORDS = KEY_WIDTH / AXIL_DATA_WIDTH;
  localparam int NUM_NONCE_WORDS = NONCE_WIDTH / AXIL_DATA_WIDTH;
  localparam int ADDRESS_LOW = 2;
  localparam int SAMPLE_UNIT_BITS = $clog2(UNITS_PER_SAMPLE);
  localparam int REGISTER_STRIDE = 4;
  localparam logic [AXIL_ADDR_WIDTH-1:0] REG_KEY_LAST = REG_KEY0 + 12'(REGISTER_STRIDE * (NUM_KEY_WORDS - 1));
  localparam logic [AXIL_ADDR_WIDTH-1:0] REG_NONCE_LAST = REG_NONCE0 +
      12'(REGISTER_STRIDE * (NUM_NONCE_WORDS - 1));
  localparam int NUM_NOTCHES = NUM_ANTENNAS * NOTCHES_PER_ANTENNA;

  // Register state
  mnr_cfg_t                                                      cfg_q;
  mnr_cmd_t                                                      cmd_q;
  logic              [   CODE_STORE_BITS-1:0]                    code_q;
  logic              [                   7:0]                    time_high_q;
  logic              [                  31:0]                    time_load_low_q;
  logic                                                          time_load_q;
  logic              [        TIME_WIDTH-1:0]                    time_load_value_q;
  mnr_rx_result_t                                                rx_result_q;
  logic              [        TIME_WIDTH-1:0]                    tx_timestamp_q;
  mnr_notch_status_t [       NUM_NOTCHES-1:0]                    notch_status_flat;
  mnr_record_t       [ROUND_MESSAGES_MAX-1:0]                    records_q;

  // Submodule outputs
  logic              [          NUM_IRQS-1:0]                    irq_status;
  logic              [          NUM_IRQS-1:0]                    irq_enable;
  logic              [      NUM_COUNTERS-1:0][COUNTER_WIDTH-1:0] counter_value;
  logic              [     COUNTER_WIDTH-1:0]                    counter_base;

  // Bus transfers
  logic                                                          ar_fire_p0;
  logic                                                          write_fire_p0;
  logic              [   AXIL_ADDR_WIDTH-1:0]                    write_address_p0;
  logic              [   AXIL_DATA_WIDTH-1:0]                    write_raw_p0;
  logic              [   AXIL_DATA_WIDTH-1:0]                    write_mask_p0;
  logic              [   AXIL_DATA_WIDTH-1:0]                    write_bits_p0;
  logic              [   AXIL_DATA_WIDTH-1:0]                    write_merged_p0;
  logic              [   AXIL_DATA_WIDTH-1:0]                    write_image_p0;
  logic                                                          write_known_p0;
  logic              [   AXIL_ADDR_WIDTH-1:0]                    read_address_p0;
  logic              [   AXIL_DATA_WIDTH-1:0]                    read_image_p0;
  logic                                                          read_known_p0;

  // Decoded write side effects
  logic                                                          write_cmd_p0;
  logic                                                          write_key_p0;
  logic                                                          write_nonce_p0;
  logic                                                          write_base_p0;
  logic              [                   1:0]                    key_word_p0;
  logic              [          NUM_IRQS-1:0]                    irq_clear_p0;
  logic                                                          irq_enable_write_p0;
  logic              [          NUM_IRQS-1:0]                    irq_set_p0;
  logic                                                          counter_clear_p0;
  logic                                                          key_commit_p0;

  mnr_regs_axil u_axil (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .axil_regs_write        (write_fire_p0),
      .axil_regs_write_address(write_address_p0),
      .axil_regs_write_data   (write_raw_p0),
      .axil_regs_write_mask   (write_mask_p0),
      .axil_regs_write_bits   (write_bits_p0),
      .axil_regs_write_merged (write_merged_p0),
      .regs_axil_write_image  (write_image_p0),
      .regs_axil_write_known  (write_known_p0),
      .axil_regs_read         (ar_fire_p0),
      .axil_regs_read_address (read_address_p0),
      .regs_axil_read_image   (read_image_p0),
      .regs_axil_read_known   (read_known_p0)
  );

  // Register images for the write merge and the read
  mnr_regs_map u_write_map (
      .regs_map_address       (write_address_p0),
      .seq_map_state          (seq_regs_state),
      .seq_map_busy           (seq_regs_busy),
      .seq_map_tx_active      (seq_regs_tx_active),
      .seq_map_rx_active      (seq_regs_rx_active),
      .seq_map_round_status   (seq_regs_round_status),
      .dma_map_timeout_pending(dma_regs_timeout_pending),
      .timebase_map_now       (timebase_regs_now[31:0]),
      .regs_map_time_high     (time_high_q),
      .regs_map_cfg           (cfg_q),
      .regs_map_code          (code_q),
      .regs_map_rx_result     (rx_result_q),
      .regs_map_tx_timestamp  (tx_timestamp_q),
      .regs_map_records       (records_q),
      .irq_map_status         (irq_status),
      .irq_map_enable         (irq_enable),
      .counters_map_value     (counter_value),
      .key_map_base           (counter_base),
      .key_map_counter        (regs_sts_counter),
      .rx_map_notch_status    (notch_status_flat),
      .map_regs_image         (write_image_p0),
      .map_regs_known         (write_known_p0)
  );

  mnr_regs_map u_read_map (
      .regs_map_address       (read_address_p0),
      .seq_map_state          (seq_regs_state),
      .seq_map_busy           (seq_regs_busy),
      .seq_map_tx_active      (seq_regs_tx_active),
      .seq_map_rx_active      (seq_regs_rx_active),
      .seq_map_round_status   (seq_regs_round_status),
      .dma_map_timeout_pending(dma_regs_timeout_pending),
      .timebase_map_now       (timebase_regs_now[31:0]),
      .regs_map_time_high     (time_high_q),
      .regs_map_cfg           (cfg_q),
      .regs_map_code          (code_q),
      .regs_map_rx_result     (rx_result_q),
      .regs_map_tx_timestamp  (tx_timestamp_q),
      .regs_map_records       (records_q),
      .irq_map_status         (irq_status),
      .irq_map_enable         (irq_enable),
      .counters_map_value     (counter_value),
      .key_map_base           (counter_base),
      .key_map_counter        (regs_sts_counter),
      .rx_map_notch_status    (notch_status_flat),
      .map_regs_image         (read_image_p0),
      .map_regs_known         (read_known_p0)
  );

  // Snapshot the upper time bits on a TIME_LO read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_high_q <= '0;
    end else if (ar_fire_p0 && read_address_p0 == REG_TIME_LO) begin
      time_high_q <= timebase_regs_now[TIME_WIDTH-1:32];
    end
  end

  // Hold TIME_LO for the load, merged with its own byte strobes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_load_low_q <= '0;
    end else if (write_fire_p0 && write_address_p0 == REG_TIME_LO) begin
      time_load_low_q <= (time_load_low_q & ~write_mask_p0) | write_bits_p0;
    end
  end

  // Load the time base from a TIME_HI write, never while busy
  // A running operation holds absolute times, so a jump under it would move
  // its launch and deadlines. The write is then answered OKAY and dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_load_q <= 1'b0;
    end else begin
      time_load_q <= write_fire_p0 && write_address_p0 == REG_TIME_HI && !seq_regs_busy;
    end
  end

  // Clear the loaded value below one sample
  // Port times are whole samples, and a load between samples would launch
  // every delayed frame early by the fraction.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_load_value_q <= '0;
    end else if (write_fire_p0 && write_address_p0 == REG_TIME_HI) begin
      time_load_value_q <= {
        write_merged_p0[7:0], time_load_low_q[31:SAMPLE_UNIT_BITS], SAMPLE_UNIT_BITS'(0)
      };
    end
  end

  assign regs_timebase_load  = time_load_q;
  assign regs_timebase_value = time_load_value_q;

  // Configuration writes
  mnr_regs_cfg u_cfg (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_cfg_write  (write_fire_p0),
      .regs_cfg_address(write_address_p0),
      .regs_cfg_data   (write_merged_p0),
      .cfg_regs_cfg    (cfg_q)
  );

  assign regs_all_cfg = cfg_q;

  // Code RAM, element 127 does not exist and stays zero
  for (genvar word = 0; word < CODE_WORDS; word++) begin : g_code_word
    localparam logic [AXIL_ADDR_WIDTH-1:0] WORD_ADDRESS = REG_CODE0 + 12'(REGISTER_STRIDE * word);
    localparam int WORD_BITS = (word == CODE_WORDS - 1) ?
        CODE_BITS - AXIL_DATA_WIDTH * (CODE_WORDS - 1) : AXIL_DATA_WIDTH;
    logic enable_p0;

    assign enable_p0 = write_fire_p0 && write_address_p0 == WORD_ADDRESS;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        code_q[AXIL_DATA_WIDTH*word+:WORD_BITS] <= '0;
      end else if (enable_p0) begin
        code_q[AXIL_DATA_WIDTH*word+:WORD_BITS] <= write_merged_p0[WORD_BITS-1:0];
      end
    end

    if (WORD_BITS < AXIL_DATA_WIDTH) begin : g_unused
      assign code_q[AXIL_DATA_WIDTH*word+WORD_BITS+:AXIL_DATA_WIDTH-WORD_BITS] = '0;
    end
  end

  assign regs_acq_code = code_q[CODE_BITS-1:0];

  // Decode commands and side effects of the write
  assign write_cmd_p0 = write_fire_p0 && write_address_p0 == REG_CMD;
  assign counter_clear_p0 = write_cmd_p0 && write_bits_p0[CMD_COUNTER_CLEAR];
  assign key_commit_p0 = write_cmd_p0 && write_bits_p0[CMD_KEY_COMMIT];
  assign irq_clear_p0 = (write_fire_p0 && write_address_p0 == REG_IRQ_STATUS) ?
      write_bits_p0[NUM_IRQS-1:0] : '0;
  assign irq_enable_write_p0 = write_fire_p0 && write_address_p0 == REG_IRQ_ENABLE;
  assign write_key_p0 = write_fire_p0 && write_address_p0 >= REG_KEY0 &&
      write_address_p0 <= REG_KEY_LAST;
  assign write_nonce_p0 = write_fire_p0 && write_address_p0 >= REG_NONCE0 &&
      write_address_p0 <= REG_NONCE_LAST;
  assign write_base_p0 = write_fire_p0 && write_address_p0 == REG_COUNTER_BASE;
  assign key_word_p0 = write_address_p0[ADDRESS_LOW+:2];

  // Command pulses in the clock after the write edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else if (write_cmd_p0 || |cmd_q) begin
      cmd_q.tx_start      <= write_cmd_p0 && write_bits_p0[CMD_TX_START];
      cmd_q.rx_start      <= write_cmd_p0 && write_bits_p0[CMD_RX_START];
      cmd_q.abort         <= write_cmd_p0 && write_bits_p0[CMD_ABORT];
      cmd_q.counter_clear <= counter_clear_p0;
      cmd_q.key_commit    <= key_commit_p0;
      cmd_q.round_start   <= write_cmd_p0 && write_bits_p0[CMD_ROUND_START];
    end
  end

  assign regs_seq_cmd = cmd_q;

  // Receive results, cleared when a receive starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_result_q <= '0;
    end else if (seq_regs_rx_start) begin
      rx_result_q <= '0;
    end else begin
      // Take the timestamp group
      if (rx_regs_result.ts_valid) begin
        rx_result_q.ts_valid          <= 1'b1;
        rx_result_q.sts_checked       <= rx_regs_result.sts_checked;
        rx_result_q.tamper            <= rx_regs_result.tamper;
        rx_result_q.unverified        <= rx_regs_result.unverified;
        rx_result_q.timestamp         <= rx_regs_result.timestamp;
        rx_result_q.fp_tap            <= rx_regs_result.fp_tap;
        rx_result_q.fp_fraction       <= rx_regs_result.fp_fraction;
        rx_result_q.peak_power        <= rx_regs_result.peak_power;
        rx_result_q.noise_power       <= rx_regs_result.noise_power;
        rx_result_q.fp_power          <= rx_regs_result.fp_power;
        rx_result_q.fit_residual      <= rx_regs_result.fit_residual;
        rx_result_q.frames            <= rx_regs_result.frames;
        rx_result_q.angle             <= rx_regs_result.angle;
        rx_result_q.carrier_rate      <= rx_regs_result.carrier_rate;
        rx_result_q.clock_rate        <= rx_regs_result.clock_rate;
        rx_result_q.timing_correction <= rx_regs_result.timing_correction;
        rx_result_q.sts_tap           <= rx_regs_result.sts_tap;
        rx_result_q.sts_power         <= rx_regs_result.sts_power;
      end

      // Take the header group
      if (rx_regs_result.valid) begin
        rx_result_q.valid      <= 1'b1;
        rx_result_q.header_ok  <= rx_regs_result.header_ok;
        rx_result_q.payload_ok <= rx_regs_result.payload_ok;
        rx_result_q.header     <= rx_regs_result.header;
      end
    end
  end

  // Notch status in register order
  assign notch_status_flat = rx_regs_notch_status;

  // Round records, cleared when a round starts
  for (genvar message = 0; message < ROUND_MESSAGES_MAX; message++) begin : g_record
    logic write_p0;

    assign write_p0 = seq_regs_record_write &&
        seq_regs_record_message == ROUND_MESSAGE_WIDTH'(message);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        records_q[message] <= '0;
      end else if (seq_regs_round_start || write_p0) begin
        records_q[message] <= seq_regs_round_start ? '0 : seq_regs_record;
      end
    end
  end

  // Transmit timestamp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_timestamp_q <= '0;
    end else if (tx_regs_status.started) begin
      tx_timestamp_q <= tx_regs_status.timestamp;
    end
  end

  // Interrupt sources, ERROR from every counted event
  always_comb begin
    irq_set_p0 = seq_regs_irq_set;
    irq_set_p0[IRQ_ERROR] = |seq_regs_events || |seq_regs_extra_events;
    irq_set_p0[IRQ_RX_TIMESTAMP] = seq_regs_irq_set[IRQ_RX_TIMESTAMP] || rx_regs_result.ts_valid;
  end

  mnr_irq u_irq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_irq_set         (irq_set_p0),
      .regs_irq_clear       (irq_clear_p0),
      .regs_irq_enable_write(irq_enable_write_p0),
      .regs_irq_enable_data (write_merged_p0[NUM_IRQS-1:0]),
      .irq_regs_status      (irq_status),
      .irq_regs_enable      (irq_enable),
      .mnr_host_irq         (mnr_host_irq)
  );

  mnr_counters u_counters (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .seq_counters_events      (seq_regs_events),
      .seq_counters_extra_events(seq_regs_extra_events),
      .regs_counters_clear      (counter_clear_p0),
      .counters_regs_value      (counter_value)
  );

  mnr_key u_key (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_key_write_key  (write_key_p0),
      .regs_key_write_nonce(write_nonce_p0),
      .regs_key_write_base (write_base_p0),
      .regs_key_word       (key_word_p0),
      .regs_key_data       (write_raw_p0),
      .regs_key_mask       (write_mask_p0),
      .regs_key_commit     (key_commit_p0),
      .seq_key_capture     (seq_regs_sts_capture),
      .seq_key_advance     (seq_regs_counter_advance),
      .seq_key_amount      (seq_regs_counter_amount),
      .key_sts_key         (regs_sts_key),
      .key_sts_nonce       (regs_sts_nonce),
      .key_sts_counter     (regs_sts_counter),
      .key_regs_base       (counter_base)
  );

endmodule
