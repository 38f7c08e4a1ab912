// Menorca-UWB top

module mnr_top
  import mnr_pkg::*;
#(
    parameter int AXI_ADDR_WIDTH = 40
) (
    input logic clk,
    input logic rst_n,

    // ADC ports
    input mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] adc_mnr_sample,

    // DAC port
    output mnr_iq8_t [NUM_LANES-1:0] mnr_dac_sample,
    output logic                     mnr_dac_enable,

    // RF control port
    output logic                     mnr_rf_valid,
    input  logic                     rf_mnr_ready,
    output logic [RF_GAIN_WIDTH-1:0] mnr_rf_gain,
    output logic [              1:0] mnr_rf_mode,

    // AXI4-Lite register slave
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [AXIL_ADDR_WIDTH-1:0] s_axil_awaddr,
    input  logic [                2:0] s_axil_awprot,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    input  logic [AXIL_DATA_WIDTH-1:0] s_axil_wdata,
    input  logic [                3:0] s_axil_wstrb,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    output logic [                1:0] s_axil_bresp,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    input  logic [AXIL_ADDR_WIDTH-1:0] s_axil_araddr,
    input  logic [                2:0] s_axil_arprot,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    output logic [AXIL_DATA_WIDTH-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,

    // AXI4 master
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    output logic [  AXI_ID_WIDTH-1:0] m_axi_awid,
    output logic [AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    output logic [               7:0] m_axi_awlen,
    output logic [               2:0] m_axi_awsize,
    output logic [               1:0] m_axi_awburst,
    output logic [               3:0] m_axi_awcache,
    output logic [               2:0] m_axi_awprot,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    output logic [AXI_DATA_WIDTH-1:0] m_axi_wdata,
    output logic [               7:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready,
    input  logic [  AXI_ID_WIDTH-1:0] m_axi_bid,
    input  logic [               1:0] m_axi_bresp,
    output logic                      m_axi_arvalid,
    input  logic                      m_axi_arready,
    output logic [  AXI_ID_WIDTH-1:0] m_axi_arid,
    output logic [AXI_ADDR_WIDTH-1:0] m_axi_araddr,
    output logic [               7:0] m_axi_arlen,
    output logic [               2:0] m_axi_arsize,
    output logic [               1:0] m_axi_arburst,
    output logic [               3:0] m_axi_arcache,
    output logic [               2:0] m_axi_arprot,
    input  logic                      m_axi_rvalid,
    output logic                      m_axi_rready,
    input  logic [  AXI_ID_WIDTH-1:0] m_axi_rid,
    input  logic [AXI_DATA_WIDTH-1:0] m_axi_rdata,
    input  logic [               1:0] m_axi_rresp,
    input  logic                      m_axi_rlast,

    // Interrupt
    output logic mnr_host_irq
);

  localparam int MODE_WIDTH = 2;
  localparam int DUMP_WORDS_WIDTH = 16;
  localparam int STS_PULSE_WIDTH = $clog2(STS_PULSES_MAX + 1);

  // Reset release
  logic rst_n_sync;

  mnr_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // Time base
  logic [TIME_WIDTH-1:0] timebase_all_now;
  logic regs_timebase_load;
  logic [TIME_WIDTH-1:0] regs_timebase_value;

  mnr_timebase u_timebase (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .regs_timebase_load (regs_timebase_load),
      .regs_timebase_value(regs_timebase_value),
      .timebase_all_now   (timebase_all_now)
  );

  // Register file
  mnr_cfg_t regs_all_cfg;
  mnr_cmd_t regs_seq_cmd;
  logic [2*CODE_LEN_MAX-1:0] regs_acq_code;
  logic [127:0] regs_sts_key;
  logic [95:0] regs_sts_nonce;
  logic [COUNTER_WIDTH-1:0] regs_sts_counter;
  mnr_seq_state_t seq_regs_state;
  logic seq_regs_busy;
  logic seq_regs_tx_active;
  logic seq_regs_rx_active;
  mnr_events_t seq_regs_events;
  mnr_events_t seq_regs_extra_events;
  logic seq_sts_capture;
  mnr_round_status_t seq_regs_round_status;
  logic seq_regs_round_start;
  logic seq_regs_record_write;
  logic [ROUND_MESSAGE_WIDTH-1:0] seq_regs_record_message;
  mnr_record_t seq_regs_record;
  logic [NUM_IRQS-1:0] seq_regs_irq_set;
  logic seq_regs_rx_start;
  logic seq_regs_counter_advance;
  logic [COUNTER_WIDTH-1:0] seq_regs_counter_amount;
  logic dma_seq_timeout_pending;
  mnr_rx_result_t rx_seq_result;
  mnr_notch_status_t [NUM_ANTENNAS-1:0][NOTCHES_PER_ANTENNA-1:0] rx_regs_notch_status;
  mnr_tx_status_t tx_seq_status;

  mnr_regs u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .s_axil_awvalid          (s_axil_awvalid),
      .s_axil_awready          (s_axil_awready),
      .s_axil_awaddr           (s_axil_awaddr),
      .s_axil_awprot           (s_axil_awprot),
      .s_axil_wvalid           (s_axil_wvalid),
      .s_axil_wready           (s_axil_wready),
      .s_axil_wdata            (s_axil_wdata),
      .s_axil_wstrb            (s_axil_wstrb),
      .s_axil_bvalid           (s_axil_bvalid),
      .s_axil_bready           (s_axil_bready),
      .s_axil_bresp            (s_axil_bresp),
      .s_axil_arvalid          (s_axil_arvalid),
      .s_axil_arready          (s_axil_arready),
      .s_axil_araddr           (s_axil_araddr),
      .s_axil_arprot           (s_axil_arprot),
      .s_axil_rvalid           (s_axil_rvalid),
      .s_axil_rready           (s_axil_rready),
      .s_axil_rdata            (s_axil_rdata),
      .s_axil_rresp            (s_axil_rresp),
      .timebase_regs_now       (timebase_all_now),
      .regs_timebase_load      (regs_timebase_load),
      .regs_timebase_value     (regs_timebase_value),
      .regs_all_cfg            (regs_all_cfg),
      .regs_seq_cmd            (regs_seq_cmd),
      .regs_acq_code           (regs_acq_code),
      .regs_sts_key            (regs_sts_key),
      .regs_sts_nonce          (regs_sts_nonce),
      .regs_sts_counter        (regs_sts_counter),
      .seq_regs_state          (seq_regs_state),
      .seq_regs_busy           (seq_regs_busy),
      .seq_regs_tx_active      (seq_regs_tx_active),
      .seq_regs_rx_active      (seq_regs_rx_active),
      .seq_regs_events         (seq_regs_events),
      .seq_regs_extra_events   (seq_regs_extra_events),
      .seq_regs_irq_set        (seq_regs_irq_set),
      .seq_regs_rx_start       (seq_regs_rx_start),
      .seq_regs_sts_capture    (seq_sts_capture),
      .seq_regs_counter_advance(seq_regs_counter_advance),
      .seq_regs_counter_amount (seq_regs_counter_amount),
      .dma_regs_timeout_pending(dma_seq_timeout_pending),
      .seq_regs_round_status   (seq_regs_round_status),
      .seq_regs_round_start    (seq_regs_round_start),
      .seq_regs_record_write   (seq_regs_record_write),
      .seq_regs_record_message (seq_regs_record_message),
      .seq_regs_record         (seq_regs_record),
      .rx_regs_result          (rx_seq_result),
      .rx_regs_notch_status    (rx_regs_notch_status),
      .tx_regs_status          (tx_seq_status),
      .mnr_host_irq            (mnr_host_irq)
  );

  // Sequencer
  mnr_tx_arm_t seq_tx_arm;
  logic seq_tx_abort;
  logic tx_seq_config_error;
  logic tx_seq_busy;
  logic seq_rx_enable;
  logic seq_rx_reacquire;
  logic seq_rx_dump_start;
  mnr_rx_event_t rx_seq_event;
  logic rx_seq_dump_done;
  logic seq_dma_tx_start;
  logic [PAYLOAD_LENGTH_WIDTH-1:0] seq_dma_tx_length;
  logic seq_dma_dump_start;
  logic [DUMP_WORDS_WIDTH-1:0] seq_dma_dump_words;
  logic seq_dma_rx_start;
  logic [PAYLOAD_LENGTH_WIDTH-1:0] seq_dma_rx_length;
  logic [ROUND_OFFSET_WIDTH-1:0] seq_dma_buf_offset;
  logic seq_dma_abort;
  logic dma_seq_dump_done;
  logic dma_seq_dump_failed;
  logic dma_seq_rx_done;
  logic dma_seq_rx_failed;
  logic dma_seq_error;
  logic dma_seq_timeout;
  logic dma_seq_rx_overrun;
  logic seq_rf_request;
  logic [MODE_WIDTH-1:0] seq_rf_mode;
  logic seq_rf_tag;
  logic rf_seq_timeout;
  logic rf_seq_timeout_tag;

  mnr_sequencer u_sequencer (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .cfg                     (regs_all_cfg),
      .regs_seq_cmd            (regs_seq_cmd),
      .time_now                (timebase_all_now),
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

  // RF control port, shared by the sequencer and the AGC
  logic agc_rf_request;
  logic [RF_GAIN_WIDTH-1:0] agc_rf_gain;
  logic rf_all_accept;
  logic rf_all_settle;
  logic rf_all_pending;

  mnr_rf_ctrl u_rf_ctrl (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .cfg               (regs_all_cfg),
      .seq_rf_request    (seq_rf_request),
      .seq_rf_mode       (seq_rf_mode),
      .seq_rf_tag        (seq_rf_tag),
      .agc_rf_request    (agc_rf_request),
      .agc_rf_gain       (agc_rf_gain),
      .mnr_rf_valid      (mnr_rf_valid),
      .rf_mnr_ready      (rf_mnr_ready),
      .mnr_rf_gain       (mnr_rf_gain),
      .mnr_rf_mode       (mnr_rf_mode),
      .rf_all_settle     (rf_all_settle),
      .rf_all_accept     (rf_all_accept),
      .rf_all_pending    (rf_all_pending),
      .rf_seq_timeout    (rf_seq_timeout),
      .rf_seq_timeout_tag(rf_seq_timeout_tag)
  );

  // Sequence keystream, one AES core for transmit and receive
  logic sts_owner_valid;
  logic sts_owner_bit;
  logic [STS_PULSE_WIDTH-1:0] sts_owner_pulse;
  logic owner_sts_ready;
  logic sts_tx_valid;
  logic sts_tx_bit;
  logic tx_sts_ready;
  logic sts_rx_valid;
  logic sts_rx_bit;
  logic [STS_PULSE_WIDTH-1:0] sts_rx_pulse;
  logic rx_sts_ready;

  mnr_sts_keystream u_sts_keystream (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .regs_sts_key    (regs_sts_key),
      .regs_sts_nonce  (regs_sts_nonce),
      .regs_sts_counter(regs_sts_counter),
      .seq_sts_capture (seq_sts_capture),
      .seq_sts_abort   (seq_dma_abort),
      .client_sts_ready(owner_sts_ready),
      .sts_client_valid(sts_owner_valid),
      .sts_client_bit  (sts_owner_bit),
      .sts_client_pulse(sts_owner_pulse)
  );

  mnr_sts_owner u_sts_owner (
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

  // Transmitter
  logic dma_tx_byte_valid;
  logic [7:0] dma_tx_byte;
  logic tx_dma_byte_ready;

  mnr_tx u_tx (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .cfg                (regs_all_cfg),
      .reg_tx_code        (regs_acq_code),
      .time_now           (timebase_all_now),
      .seq_tx_arm         (seq_tx_arm),
      .seq_tx_abort       (seq_tx_abort),
      .dma_tx_byte_valid  (dma_tx_byte_valid),
      .dma_tx_byte        (dma_tx_byte),
      .tx_dma_byte_ready  (tx_dma_byte_ready),
      .sts_tx_valid       (sts_tx_valid),
      .sts_tx_bit         (sts_tx_bit),
      .tx_sts_ready       (tx_sts_ready),
      .mnr_dac_sample     (mnr_dac_sample),
      .mnr_dac_enable     (mnr_dac_enable),
      .tx_seq_status      (tx_seq_status),
      .tx_seq_config_error(tx_seq_config_error),
      .tx_seq_busy        (tx_seq_busy)
  );

  // Receive path
  logic rx_dma_dump_valid;
  logic [AXI_DATA_WIDTH-1:0] rx_dma_dump_word;
  logic dma_rx_dump_ready;
  logic rx_dma_byte_valid;
  logic [7:0] rx_dma_byte;

  mnr_rx u_rx (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .cfg                 (regs_all_cfg),
      .regs_rx_code        (regs_acq_code),
      .time_now            (timebase_all_now),
      .adc_rx_sample       (adc_mnr_sample),
      .agc_rf_request      (agc_rf_request),
      .agc_rf_gain         (agc_rf_gain),
      .rf_rx_accept        (rf_all_accept),
      .rf_rx_settle        (rf_all_settle),
      .rf_rx_pending       (rf_all_pending),
      .seq_rx_enable       (seq_rx_enable),
      .seq_rx_reacquire    (seq_rx_reacquire),
      .seq_rx_dump_start   (seq_rx_dump_start),
      .seq_rx_abort        (seq_dma_abort),
      .rx_sts_ready        (rx_sts_ready),
      .sts_rx_valid        (sts_rx_valid),
      .sts_rx_bit          (sts_rx_bit),
      .sts_rx_pulse        (sts_rx_pulse),
      .rx_seq_event        (rx_seq_event),
      .rx_seq_result       (rx_seq_result),
      .rx_regs_notch_status(rx_regs_notch_status),
      .rx_seq_dump_done    (rx_seq_dump_done),
      .rx_dma_dump_valid   (rx_dma_dump_valid),
      .rx_dma_dump_word    (rx_dma_dump_word),
      .dma_rx_dump_ready   (dma_rx_dump_ready),
      .rx_dma_byte_valid   (rx_dma_byte_valid),
      .rx_dma_byte         (rx_dma_byte)
  );

  // DMA master
  mnr_dma #(
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) u_dma (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .cfg                    (regs_all_cfg),
      .seq_dma_tx_start       (seq_dma_tx_start),
      .seq_dma_tx_length      (seq_dma_tx_length),
      .seq_dma_dump_start     (seq_dma_dump_start),
      .seq_dma_dump_words     (seq_dma_dump_words),
      .seq_dma_rx_start       (seq_dma_rx_start),
      .seq_dma_rx_length      (seq_dma_rx_length),
      .seq_dma_buf_offset     (seq_dma_buf_offset),
      .seq_dma_abort          (seq_dma_abort),
      .dma_seq_tx_done        (),
      .dma_seq_tx_failed      (),
      .dma_seq_dump_done      (dma_seq_dump_done),
      .dma_seq_dump_failed    (dma_seq_dump_failed),
      .dma_seq_rx_done        (dma_seq_rx_done),
      .dma_seq_rx_failed      (dma_seq_rx_failed),
      .dma_seq_error          (dma_seq_error),
      .dma_seq_timeout        (dma_seq_timeout),
      .dma_seq_rx_overrun     (dma_seq_rx_overrun),
      .dma_seq_timeout_pending(dma_seq_timeout_pending),
      .dma_tx_byte_valid      (dma_tx_byte_valid),
      .dma_tx_byte            (dma_tx_byte),
      .tx_dma_byte_ready      (tx_dma_byte_ready),
      .rx_dma_dump_valid      (rx_dma_dump_valid),
      .rx_dma_dump_word       (rx_dma_dump_word),
      .dma_rx_dump_ready      (dma_rx_dump_ready),
      .rx_dma_byte_valid      (rx_dma_byte_valid),
      .rx_dma_byte            (rx_dma_byte),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awcache          (m_axi_awcache),
      .m_axi_awprot           (m_axi_awprot),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arcache          (m_axi_arcache),
      .m_axi_arprot           (m_axi_arprot),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast)
  );

endmodule
