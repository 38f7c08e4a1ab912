// DMA transfer order proof

module mnr_dma_formal
  import mnr_pkg::*;
#(
    parameter int AXI_ADDR_WIDTH = 16,
    parameter int TX_FIFO_DEPTH = 4,
    parameter int TX_BURST_MAX = 2,
    parameter int DUMP_FIFO_DEPTH = 16,
    parameter int RX_FIFO_DEPTH = 16,
    parameter int TAG_DEPTH = 2,
    parameter int DUMP_COUNT_WIDTH = 5,
    localparam int STROBE_WIDTH = AXI_DATA_WIDTH / 8,
    localparam int BYTE_SHIFT = $clog2(STROBE_WIDTH)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [      AXI_ADDR_WIDTH-1:0] tx_buf_addr,
    input logic [      AXI_ADDR_WIDTH-1:0] dump_addr,
    input logic [      AXI_ADDR_WIDTH-1:0] rx_buf_addr,
    input logic [                    15:0] bus_timeout,
    input logic                            seq_dma_tx_start,
    input logic [PAYLOAD_LENGTH_WIDTH-1:0] seq_dma_tx_length,
    input logic                            seq_dma_dump_start,
    input logic [    DUMP_COUNT_WIDTH-1:0] seq_dma_dump_words,
    input logic                            seq_dma_rx_start,
    input logic [PAYLOAD_LENGTH_WIDTH-1:0] seq_dma_rx_length,
    input logic [  ROUND_OFFSET_WIDTH-1:0] seq_dma_buf_offset,
    input logic                            seq_dma_abort,
    input logic                            tx_dma_byte_ready,
    input logic                            rx_dma_dump_valid,
    input logic [      AXI_DATA_WIDTH-1:0] rx_dma_dump_word,
    input logic                            rx_dma_byte_valid,
    input logic [                     7:0] rx_dma_byte,
    input logic                            m_axi_awready,
    input logic                            m_axi_wready,
    input logic                            m_axi_bvalid,
    input logic [        AXI_ID_WIDTH-1:0] m_axi_bid,
    input logic [                     1:0] m_axi_bresp,
    input logic                            m_axi_arready,
    input logic                            m_axi_rvalid,
    input logic [        AXI_ID_WIDTH-1:0] m_axi_rid,
    input logic [      AXI_DATA_WIDTH-1:0] m_axi_rdata,
    input logic [                     1:0] m_axi_rresp,
    input logic                            m_axi_rlast,
    input logic [    DUMP_COUNT_WIDTH-1:0] pick
);

  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_WIDTH = $clog2(QUEUE_DEPTH);
  localparam logic [AXI_ID_WIDTH-1:0] TX_ID = AXI_ID_WIDTH'(0);
  localparam logic [AXI_ID_WIDTH-1:0] DUMP_ID = AXI_ID_WIDTH'(1);
  localparam logic [AXI_ID_WIDTH-1:0] RX_ID = AXI_ID_WIDTH'(2);
  localparam int WORD_WIDTH = AXI_ADDR_WIDTH - BYTE_SHIFT;

  mnr_cfg_t cfg;
  logic dma_seq_tx_done;
  logic dma_seq_tx_failed;
  logic dma_seq_dump_done;
  logic dma_seq_dump_failed;
  logic dma_seq_rx_done;
  logic dma_seq_rx_failed;
  logic dma_seq_error;
  logic dma_seq_timeout;
  logic dma_seq_rx_overrun;
  logic dma_seq_timeout_pending;
  logic dma_tx_byte_valid;
  logic [7:0] dma_tx_byte;
  logic dma_rx_dump_ready;
  logic m_axi_awvalid;
  logic [AXI_ID_WIDTH-1:0] m_axi_awid;
  logic [AXI_ADDR_WIDTH-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic [AXI_DATA_WIDTH-1:0] m_axi_wdata;
  logic [STROBE_WIDTH-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bready;
  logic m_axi_arvalid;
  logic [AXI_ID_WIDTH-1:0] m_axi_arid;
  logic [AXI_ADDR_WIDTH-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rready;

  logic checking_q;
  logic aw_seen_q;
  logic aw_new;
  logic w_fire;
  logic ar_fire;
  logic [AXI_ID_WIDTH-1:0] queue_id_q[QUEUE_DEPTH];
  logic [QUEUE_WIDTH-1:0] queue_write_q;
  logic [QUEUE_WIDTH-1:0] queue_read_q;
  logic [QUEUE_WIDTH:0] queue_count_q;
  logic dump_beat;
  logic dump_push;
  logic dump_open_q;
  logic [DUMP_COUNT_WIDTH-1:0] accepted_q;
  logic [DUMP_COUNT_WIDTH-1:0] emitted_q;
  logic picked_q;
  logic [AXI_DATA_WIDTH-1:0] picked_data_q;
  logic fetch_open_q;
  logic aborted_q;
  logic [2:0] queue_epoch_q[QUEUE_DEPTH];
  logic [2:0] epoch_q;
  logic [3:0] dump_unanswered_q;
  logic [3:0] rx_unanswered_q;
  logic [3:0] reads_open_q;
  logic ar_held_q;
  logic [DUMP_COUNT_WIDTH-1:0] pick_q;
  logic [WORD_WIDTH-1:0] next_word_q;
  logic [PAYLOAD_LENGTH_WIDTH:0] words_left_q;
  logic [WORD_WIDTH-1:0] tx_word_start;

  // Drive only the fields the unit reads
  always_comb begin
    cfg = '0;
    cfg.tx_buf_addr = 64'(tx_buf_addr);
    cfg.dump_addr = 64'(dump_addr);
    cfg.rx_buf_addr = 64'(rx_buf_addr);
    cfg.bus_timeout = bus_timeout;
  end

  mnr_dma #(
      .AXI_ADDR_WIDTH  (AXI_ADDR_WIDTH),
      .TX_FIFO_DEPTH   (TX_FIFO_DEPTH),
      .TX_BURST_MAX    (TX_BURST_MAX),
      .DUMP_FIFO_DEPTH (DUMP_FIFO_DEPTH),
      .RX_FIFO_DEPTH   (RX_FIFO_DEPTH),
      .TAG_DEPTH       (TAG_DEPTH),
      .DUMP_COUNT_WIDTH(DUMP_COUNT_WIDTH)
  ) u_dma (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .seq_dma_tx_start       (seq_dma_tx_start),
      .seq_dma_tx_length      (seq_dma_tx_length),
      .seq_dma_dump_start     (seq_dma_dump_start),
      .seq_dma_dump_words     (seq_dma_dump_words),
      .seq_dma_rx_start       (seq_dma_rx_start),
      .seq_dma_rx_length      (seq_dma_rx_length),
      .seq_dma_buf_offset     (seq_dma_buf_offset),
      .seq_dma_abort          (seq_dma_abort),
      .dma_seq_tx_done        (dma_seq_tx_done),
      .dma_seq_tx_failed      (dma_seq_tx_failed),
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

  // Start in reset
  mnr_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
      pick_q <= '0;
      ar_held_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
      pick_q <= pick;
      ar_held_q <= m_axi_arvalid && !m_axi_arready;
    end
  end

  // Start each operation only when its client is idle, as the sequencer does
  always_comb begin
    if (rst_n && dump_open_q) begin
      assume (!seq_dma_dump_start);
    end
    if (rst_n && (fetch_open_q || m_axi_arvalid)) begin
      assume (!seq_dma_tx_start);
    end
    assume (pick == pick_q || !checking_q);
  end

  // Answer like an AXI4 slave, a write after its last beat and a read after its address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_unanswered_q <= '0;
      rx_unanswered_q <= '0;
      reads_open_q <= '0;
    end else begin
      dump_unanswered_q <= dump_unanswered_q +
          4'(w_fire && m_axi_wlast && queue_id_q[queue_read_q] == DUMP_ID) -
          4'(m_axi_bvalid && m_axi_bready && m_axi_bid == DUMP_ID);
      rx_unanswered_q <= rx_unanswered_q +
          4'(w_fire && m_axi_wlast && queue_id_q[queue_read_q] == RX_ID) -
          4'(m_axi_bvalid && m_axi_bready && m_axi_bid == RX_ID);
      reads_open_q <= reads_open_q + 4'(ar_fire) - 4'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    end
  end

  always_comb begin
    if (rst_n && m_axi_bvalid) begin
      assume ((m_axi_bid == DUMP_ID && dump_unanswered_q != '0) ||
              (m_axi_bid == RX_ID && rx_unanswered_q != '0));
    end
    if (rst_n && m_axi_rvalid) begin
      assume (m_axi_rid == TX_ID && reads_open_q != '0);
    end
  end

  // Queue the write bursts in address order, which the data beats follow
  assign aw_new  = m_axi_awvalid && !aw_seen_q;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign ar_fire = m_axi_arvalid && m_axi_arready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_seen_q <= 1'b0;
      queue_write_q <= '0;
      queue_read_q <= '0;
      queue_count_q <= '0;
    end else begin
      aw_seen_q <= m_axi_awvalid && !m_axi_awready;
      if (aw_new) begin
        queue_id_q[queue_write_q] <= m_axi_awid;
        queue_epoch_q[queue_write_q] <= epoch_q;
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (w_fire && m_axi_wlast) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QUEUE_WIDTH + 1)'(aw_new) -
          (QUEUE_WIDTH + 1)'(w_fire && m_axi_wlast);
    end
  end

  // Count the dump words taken and the dump beats that carry data
  // Bursts are marked with the dump they were presented in, because the beats of
  // a timed-out dump still leave after the next dump starts.
  assign dump_push = rx_dma_dump_valid && dma_rx_dump_ready;
  assign dump_beat = w_fire && queue_id_q[queue_read_q] == DUMP_ID && m_axi_wstrb != '0 &&
      queue_epoch_q[queue_read_q] == epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_open_q <= 1'b0;
      epoch_q <= '0;
      accepted_q <= '0;
      emitted_q <= '0;
      picked_q <= 1'b0;
      picked_data_q <= '0;
    end else if (seq_dma_dump_start) begin
      epoch_q <= epoch_q + 1'b1;
      dump_open_q <= 1'b1;
      accepted_q <= '0;
      emitted_q <= '0;
      picked_q <= 1'b0;
    end else begin
      if (dma_seq_dump_done) begin
        dump_open_q <= 1'b0;
      end
      if (dump_push) begin
        accepted_q <= accepted_q + 1'b1;
        if (accepted_q == pick) begin
          picked_q <= 1'b1;
          picked_data_q <= rx_dma_dump_word;
        end
      end
      if (dump_beat) begin
        emitted_q <= emitted_q + 1'b1;
      end
    end
  end

  // Check every dump beat against the word taken in its place
  always_comb begin
    if (checking_q) begin
      beat_after_address : assert (!w_fire || queue_count_q != '0);
      if (dump_beat) begin
        dump_beat_taken : assert (emitted_q < accepted_q || (dump_push && emitted_q == accepted_q));
      end
      if (dump_beat && emitted_q == pick) begin
        dump_beat_in_place :
        assert ((picked_q && m_axi_wdata == picked_data_q) ||
                (!picked_q && dump_push && accepted_q == pick && m_axi_wdata == rx_dma_dump_word));
      end
      if (dma_seq_dump_done && !dma_seq_dump_failed) begin
        dump_all_written : assert (emitted_q == accepted_q);
      end
    end
  end

  // Request the fetch words once each, in address order
  assign tx_word_start = tx_buf_addr[AXI_ADDR_WIDTH-1:BYTE_SHIFT] +
      WORD_WIDTH'(seq_dma_buf_offset[ROUND_OFFSET_WIDTH-1:BYTE_SHIFT]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_open_q <= 1'b0;
      next_word_q  <= '0;
      words_left_q <= '0;
    end else if (seq_dma_tx_start) begin
      fetch_open_q <= 1'b1;
      aborted_q <= 1'b0;
      next_word_q <= tx_word_start;
      words_left_q <= (PAYLOAD_LENGTH_WIDTH + 1)'((seq_dma_tx_length + 10'd7) >> 3);
    end else begin
      if (dma_seq_tx_done) begin
        fetch_open_q <= 1'b0;
      end
      if (seq_dma_abort) begin
        fetch_open_q <= 1'b0;
        aborted_q <= 1'b1;
      end
      if (ar_fire) begin
        next_word_q  <= next_word_q + WORD_WIDTH'(m_axi_arlen) + 1'b1;
        words_left_q <= words_left_q - (PAYLOAD_LENGTH_WIDTH + 1)'(m_axi_arlen) - 1'b1;
      end
    end
  end

  always_comb begin
    if (checking_q && ar_fire && m_axi_arid == TX_ID && !aborted_q) begin
      fetch_in_order :
      assert ((fetch_open_q || ar_held_q) && m_axi_araddr[AXI_ADDR_WIDTH-1:BYTE_SHIFT] == next_word_q);
      fetch_in_length : assert ((PAYLOAD_LENGTH_WIDTH + 1)'(m_axi_arlen) < words_left_q);
    end
  end

  // Reach a checked dump beat and a second fetch burst
  always_comb begin
    if (checking_q) begin
      reach_dump_beat : cover (dump_beat && emitted_q == pick && picked_q && pick == 5'd1);
      reach_second_fetch : cover (ar_fire && next_word_q != tx_word_start);
    end
  end

endmodule
