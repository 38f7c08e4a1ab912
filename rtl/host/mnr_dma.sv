// DMA master

module mnr_dma
  import mnr_pkg::*;
#(
    parameter int AXI_ADDR_WIDTH = 40,
    parameter int TX_FIFO_DEPTH = 16,
    parameter int TX_BURST_MAX = 4,
    parameter int DUMP_FIFO_DEPTH = 32,
    parameter int RX_FIFO_DEPTH = 16,
    parameter int TAG_DEPTH = 4,
    parameter int DUMP_COUNT_WIDTH = 16,
    localparam int STROBE_WIDTH = AXI_DATA_WIDTH / 8
) (
    input logic     clk,
    input logic     rst_n,
    // Only the buffer addresses and the bus timeout are read
    /* verilator lint_off UNUSEDSIGNAL */
    input mnr_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Requests from the sequencer
    input logic                            seq_dma_tx_start,
    input logic [PAYLOAD_LENGTH_WIDTH-1:0] seq_dma_tx_length,
    input logic                            seq_dma_dump_start,
    input logic [    DUMP_COUNT_WIDTH-1:0] seq_dma_dump_words,
    input logic                            seq_dma_rx_start,
    input logic [PAYLOAD_LENGTH_WIDTH-1:0] seq_dma_rx_length,
    // verilator lint_off UNUSEDSIGNAL
    // The offset moves the buffers by whole 8-byte words.
    input logic [  ROUND_OFFSET_WIDTH-1:0] seq_dma_buf_offset,
    // verilator lint_on UNUSEDSIGNAL
    input logic                            seq_dma_abort,

    // Results to the sequencer
    output logic dma_seq_tx_done,
    output logic dma_seq_tx_failed,
    output logic dma_seq_dump_done,
    output logic dma_seq_dump_failed,
    output logic dma_seq_rx_done,
    output logic dma_seq_rx_failed,
    output logic dma_seq_error,
    output logic dma_seq_timeout,
    output logic dma_seq_rx_overrun,
    output logic dma_seq_timeout_pending,

    // Transmit payload bytes
    output logic       dma_tx_byte_valid,
    output logic [7:0] dma_tx_byte,
    input  logic       tx_dma_byte_ready,

    // Estimate dump words
    input  logic                      rx_dma_dump_valid,
    input  logic [AXI_DATA_WIDTH-1:0] rx_dma_dump_word,
    output logic                      dma_rx_dump_ready,

    // Receive payload bytes
    input logic       rx_dma_byte_valid,
    input logic [7:0] rx_dma_byte,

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
    output logic [  STROBE_WIDTH-1:0] m_axi_wstrb,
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
    input  logic                      m_axi_rlast
);

  localparam int BYTE_SHIFT = $clog2(STROBE_WIDTH);
  localparam int NUM_CLIENTS = 3;
  localparam int BACKLOG_WIDTH = 3;
  localparam int BACKLOG_LIMIT = (1 << BACKLOG_WIDTH) - 1;

  // Transaction IDs carry the client
  localparam logic [AXI_ID_WIDTH-1:0] TX_ID = AXI_ID_WIDTH'(0);
  localparam logic [AXI_ID_WIDTH-1:0] DUMP_ID = AXI_ID_WIDTH'(1);
  localparam logic [AXI_ID_WIDTH-1:0] RX_ID = AXI_ID_WIDTH'(2);

  // Fixed transfer attributes
  localparam logic [2:0] AXI_SIZE = 3'(BYTE_SHIFT);
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_BUFFERABLE = 4'b0011;
  localparam logic [2:0] AXI_PROT_DATA = 3'b000;

  logic read_timed_out;
  logic write_timed_out;
  logic [NUM_CLIENTS-1:0] client_error;
  logic [NUM_CLIENTS-1:0] client_timeout;
  logic [BACKLOG_WIDTH-1:0] error_backlog_q;
  logic [BACKLOG_WIDTH-1:0] timeout_backlog_q;
  logic error_event_q;
  logic timeout_event_q;
  logic [BACKLOG_WIDTH:0] error_total;
  logic [BACKLOG_WIDTH:0] timeout_total;
  logic [AXI_ADDR_WIDTH-BYTE_SHIFT-1:0] tx_word_addr;
  logic [AXI_ADDR_WIDTH-BYTE_SHIFT-1:0] rx_word_addr;

  // Buffers of the message, offset by whole words
  assign tx_word_addr = cfg.tx_buf_addr[AXI_ADDR_WIDTH-1:BYTE_SHIFT] +
      (AXI_ADDR_WIDTH - BYTE_SHIFT)'(seq_dma_buf_offset[ROUND_OFFSET_WIDTH-1:BYTE_SHIFT]);
  assign rx_word_addr = cfg.rx_buf_addr[AXI_ADDR_WIDTH-1:BYTE_SHIFT] +
      (AXI_ADDR_WIDTH - BYTE_SHIFT)'(seq_dma_buf_offset[ROUND_OFFSET_WIDTH-1:BYTE_SHIFT]);

  // Transmit payload fetch
  mnr_dma_read #(
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH),
      .FIFO_DEPTH    (TX_FIFO_DEPTH),
      .BURST_MAX     (TX_BURST_MAX),
      .TAG_DEPTH     (TAG_DEPTH),
      .TX_ID         (TX_ID)
  ) u_read (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg_read_bus_timeout      (cfg.bus_timeout),
      .dma_read_timeout_pending  (dma_seq_timeout_pending),
      .seq_read_abort            (seq_dma_abort),
      .seq_read_start            (seq_dma_tx_start),
      .seq_read_word_addr        (tx_word_addr),
      .seq_read_length           (seq_dma_tx_length),
      .dma_tx_byte_valid         (dma_tx_byte_valid),
      .dma_tx_byte               (dma_tx_byte),
      .tx_dma_byte_ready         (tx_dma_byte_ready),
      .read_seq_done             (dma_seq_tx_done),
      .read_seq_failed           (dma_seq_tx_failed),
      .read_seq_error            (client_error[0]),
      .read_seq_timeout          (client_timeout[0]),
      .read_dma_timed_out_pending(read_timed_out),
      .m_axi_arvalid             (m_axi_arvalid),
      .m_axi_arready             (m_axi_arready),
      .m_axi_arid                (m_axi_arid),
      .m_axi_araddr              (m_axi_araddr),
      .m_axi_arlen               (m_axi_arlen),
      .m_axi_rvalid              (m_axi_rvalid),
      .m_axi_rready              (m_axi_rready),
      .m_axi_rid                 (m_axi_rid),
      .m_axi_rdata               (m_axi_rdata),
      .m_axi_rresp               (m_axi_rresp),
      .m_axi_rlast               (m_axi_rlast)
  );

  // Estimate dump and receive payload writes
  mnr_dma_write #(
      .AXI_ADDR_WIDTH  (AXI_ADDR_WIDTH),
      .DUMP_FIFO_DEPTH (DUMP_FIFO_DEPTH),
      .RX_FIFO_DEPTH   (RX_FIFO_DEPTH),
      .TAG_DEPTH       (TAG_DEPTH),
      .DUMP_COUNT_WIDTH(DUMP_COUNT_WIDTH),
      .DUMP_ID         (DUMP_ID),
      .RX_ID           (RX_ID)
  ) u_write (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cfg_write_bus_timeout      (cfg.bus_timeout),
      .dma_write_timeout_pending  (dma_seq_timeout_pending),
      .seq_write_abort            (seq_dma_abort),
      .seq_write_dump_start       (seq_dma_dump_start),
      .seq_write_dump_word_addr   (cfg.dump_addr[AXI_ADDR_WIDTH-1:BYTE_SHIFT]),
      .seq_write_dump_words       (seq_dma_dump_words),
      .rx_write_dump_valid        (rx_dma_dump_valid),
      .rx_write_dump_word         (rx_dma_dump_word),
      .write_rx_dump_ready        (dma_rx_dump_ready),
      .seq_write_rx_start         (seq_dma_rx_start),
      .seq_write_rx_word_addr     (rx_word_addr),
      .seq_write_rx_length        (seq_dma_rx_length),
      .rx_write_byte_valid        (rx_dma_byte_valid),
      .rx_write_byte              (rx_dma_byte),
      .write_seq_dump_done        (dma_seq_dump_done),
      .write_seq_dump_failed      (dma_seq_dump_failed),
      .write_seq_dump_error       (client_error[1]),
      .write_seq_dump_timeout     (client_timeout[1]),
      .write_seq_rx_done          (dma_seq_rx_done),
      .write_seq_rx_failed        (dma_seq_rx_failed),
      .write_seq_rx_error         (client_error[2]),
      .write_seq_rx_timeout       (client_timeout[2]),
      .write_seq_rx_overrun       (dma_seq_rx_overrun),
      .write_dma_timed_out_pending(write_timed_out),
      .m_axi_awvalid              (m_axi_awvalid),
      .m_axi_awready              (m_axi_awready),
      .m_axi_awid                 (m_axi_awid),
      .m_axi_awaddr               (m_axi_awaddr),
      .m_axi_awlen                (m_axi_awlen),
      .m_axi_wvalid               (m_axi_wvalid),
      .m_axi_wready               (m_axi_wready),
      .m_axi_wdata                (m_axi_wdata),
      .m_axi_wstrb                (m_axi_wstrb),
      .m_axi_wlast                (m_axi_wlast),
      .m_axi_bvalid               (m_axi_bvalid),
      .m_axi_bready               (m_axi_bready),
      .m_axi_bid                  (m_axi_bid),
      .m_axi_bresp                (m_axi_bresp)
  );

  assign dma_seq_timeout_pending = read_timed_out || write_timed_out;

  assign m_axi_awsize = AXI_SIZE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE_BUFFERABLE;
  assign m_axi_awprot = AXI_PROT_DATA;
  assign m_axi_arsize = AXI_SIZE;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE_BUFFERABLE;
  assign m_axi_arprot = AXI_PROT_DATA;

  // Leave one event, keep the rest up to the backlog limit
  function automatic logic [BACKLOG_WIDTH-1:0] backlog_next(input logic [BACKLOG_WIDTH:0] total);
    if (total == '0) begin
      return '0;
    end else if (total > (BACKLOG_WIDTH + 1)'(BACKLOG_LIMIT)) begin
      return BACKLOG_WIDTH'(BACKLOG_LIMIT);
    end else begin
      return BACKLOG_WIDTH'(total - 1'b1);
    end
  endfunction

  // Merge client events into one pulse each
  // Clients can fail in the same clock, so extra events wait in a backlog and
  // leave one per clock, to keep the counters exact.
  assign error_total = (BACKLOG_WIDTH + 1)'(error_backlog_q) + (BACKLOG_WIDTH + 1)'($countones(
      client_error
  ));
  assign timeout_total = (BACKLOG_WIDTH + 1)'(timeout_backlog_q) + (BACKLOG_WIDTH + 1)'($countones(
      client_timeout
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_backlog_q <= '0;
      timeout_backlog_q <= '0;
      error_event_q <= 1'b0;
      timeout_event_q <= 1'b0;
    end else begin
      error_event_q <= error_total != '0;
      timeout_event_q <= timeout_total != '0;
      error_backlog_q <= backlog_next(error_total);
      timeout_backlog_q <= backlog_next(timeout_total);
    end
  end

  assign dma_seq_error   = error_event_q;
  assign dma_seq_timeout = timeout_event_q;

endmodule
