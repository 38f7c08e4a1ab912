// DMA master checker

module mnr_dma_chk
  import mnr_pkg::*;
#(
    parameter int AXI_ADDR_WIDTH = 40,
    parameter int TAG_DEPTH = 4,
    localparam int STROBE_WIDTH = AXI_DATA_WIDTH / 8,
    localparam int BYTE_SHIFT = $clog2(STROBE_WIDTH),
    localparam int BOUNDARY_SHIFT = 12
) (
    input logic clk,
    input logic rst_n,

    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [  AXI_ID_WIDTH-1:0] m_axi_awid,
    input logic [AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    input logic [               7:0] m_axi_awlen,
    input logic [               2:0] m_axi_awsize,
    input logic [               1:0] m_axi_awburst,
    input logic [               3:0] m_axi_awcache,
    input logic [               2:0] m_axi_awprot,
    input logic                      m_axi_wvalid,
    input logic                      m_axi_wready,
    input logic [AXI_DATA_WIDTH-1:0] m_axi_wdata,
    input logic [  STROBE_WIDTH-1:0] m_axi_wstrb,
    input logic                      m_axi_wlast,
    input logic                      m_axi_bvalid,
    input logic                      m_axi_bready,
    input logic [  AXI_ID_WIDTH-1:0] m_axi_bid,
    input logic                      m_axi_arvalid,
    input logic                      m_axi_arready,
    input logic [  AXI_ID_WIDTH-1:0] m_axi_arid,
    input logic [AXI_ADDR_WIDTH-1:0] m_axi_araddr,
    input logic [               7:0] m_axi_arlen,
    input logic [               2:0] m_axi_arsize,
    input logic [               1:0] m_axi_arburst,
    input logic [               3:0] m_axi_arcache,
    input logic [               2:0] m_axi_arprot,
    input logic                      m_axi_rvalid,
    input logic                      m_axi_rready,
    input logic [  AXI_ID_WIDTH-1:0] m_axi_rid,
    input logic                      m_axi_rlast,

    input logic [3:0] error_total,
    input logic [3:0] timeout_total,
    input logic seq_dma_tx_start,
    input logic [PAYLOAD_LENGTH_WIDTH-1:0] seq_dma_tx_length,
    input logic [AXI_ADDR_WIDTH-BYTE_SHIFT-1:0] tx_word_addr,
    input logic seq_dma_abort,
    input logic seq_dma_dump_start,
    input logic rx_dma_dump_valid,
    input logic dma_rx_dump_ready,
    input logic [AXI_DATA_WIDTH-1:0] rx_dma_dump_word,
    input logic dma_seq_dump_done,
    input logic dma_seq_dump_failed
);

  logic checking_q;

  // Check from the first clock after reset
  // Reset is used only asynchronously, so it stays off every synchronous path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  localparam int LENGTH_QUEUE_DEPTH = 16;
  localparam int ID_COUNT = 1 << AXI_ID_WIDTH;
  localparam int OUTSTANDING_WIDTH = 8;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic aw_new;
  logic aw_seen_q;

  logic [7:0] length_queue_q[LENGTH_QUEUE_DEPTH];
  logic [$clog2(LENGTH_QUEUE_DEPTH)-1:0] length_write_q;
  logic [$clog2(LENGTH_QUEUE_DEPTH)-1:0] length_read_q;
  logic [$clog2(LENGTH_QUEUE_DEPTH):0] length_count_q;
  logic [7:0] beat_q;

  logic [OUTSTANDING_WIDTH-1:0] writes_open_q[ID_COUNT];
  logic [OUTSTANDING_WIDTH-1:0] reads_open_q[ID_COUNT];

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;

  // Record burst lengths when an address first appears
  // The master presents an address no later than its first data beat, so the
  // length is known before the beats it governs.
  assign aw_new  = m_axi_awvalid && !aw_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_seen_q <= 1'b0;
      length_write_q <= '0;
      length_read_q <= '0;
      length_count_q <= '0;
      beat_q <= '0;
    end else begin
      aw_seen_q <= m_axi_awvalid && !m_axi_awready;
      if (aw_new) begin
        length_queue_q[length_write_q] <= m_axi_awlen;
        length_write_q <= length_write_q + 1'b1;
      end
      if (w_fire) begin
        beat_q <= m_axi_wlast ? '0 : beat_q + 1'b1;
        if (m_axi_wlast) begin
          length_read_q <= length_read_q + 1'b1;
        end
      end
      length_count_q <= length_count_q + ($clog2(
          LENGTH_QUEUE_DEPTH
      ) + 1)'(aw_new) - ($clog2(
          LENGTH_QUEUE_DEPTH
      ) + 1)'(w_fire && m_axi_wlast);
    end
  end

  // Count open transactions per ID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < ID_COUNT; id++) begin
        writes_open_q[id] <= '0;
        reads_open_q[id]  <= '0;
      end
    end else begin
      for (int id = 0; id < ID_COUNT; id++) begin
        writes_open_q[id] <= writes_open_q[id] +
            OUTSTANDING_WIDTH'(aw_fire && m_axi_awid == AXI_ID_WIDTH'(id)) -
            OUTSTANDING_WIDTH'(b_fire && m_axi_bid == AXI_ID_WIDTH'(id));
        reads_open_q[id] <= reads_open_q[id] +
            OUTSTANDING_WIDTH'(ar_fire && m_axi_arid == AXI_ID_WIDTH'(id)) -
            OUTSTANDING_WIDTH'(r_fire && m_axi_rlast && m_axi_rid == AXI_ID_WIDTH'(id));
      end
    end
  end

  // Hold valid and payload until ready
  aw_hold :
  assert property (@(posedge clk) disable iff (!checking_q)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
               m_axi_awcache, m_axi_awprot}
  ))
  else $error("AW changed before AWREADY");

  w_hold :
  assert property (@(posedge clk) disable iff (!checking_q)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("W changed before WREADY");

  ar_hold :
  assert property (@(posedge clk) disable iff (!checking_q)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
               m_axi_arcache, m_axi_arprot}
  ))
  else $error("AR changed before ARREADY");

  // Check burst shape
  aw_shape :
  assert property (@(posedge clk) disable iff (!checking_q)
      m_axi_awvalid |-> m_axi_awlen < 8'(AXI_MAX_BURST) && m_axi_awsize == 3'(BYTE_SHIFT) &&
      m_axi_awburst == 2'b01 && m_axi_awaddr[BYTE_SHIFT-1:0] == '0)
  else $error("AW burst shape: len %0d size %0d", m_axi_awlen, m_axi_awsize);

  ar_shape :
  assert property (@(posedge clk) disable iff (!checking_q)
      m_axi_arvalid |-> m_axi_arlen < 8'(AXI_MAX_BURST) && m_axi_arsize == 3'(BYTE_SHIFT) &&
      m_axi_arburst == 2'b01 && m_axi_araddr[BYTE_SHIFT-1:0] == '0)
  else $error("AR burst shape: len %0d size %0d", m_axi_arlen, m_axi_arsize);

  aw_4k :
  assert property (@(posedge clk) disable iff (!checking_q)
      m_axi_awvalid |-> {1'b0, m_axi_awaddr[BOUNDARY_SHIFT-1:BYTE_SHIFT]} + 10'(m_axi_awlen) <
      10'(1 << (BOUNDARY_SHIFT - BYTE_SHIFT)))
  else $error("AW crosses 4 KB at %h len %0d", m_axi_awaddr, m_axi_awlen);

  ar_4k :
  assert property (@(posedge clk) disable iff (!checking_q)
      m_axi_arvalid |-> {1'b0, m_axi_araddr[BOUNDARY_SHIFT-1:BYTE_SHIFT]} + 10'(m_axi_arlen) <
      10'(1 << (BOUNDARY_SHIFT - BYTE_SHIFT)))
  else $error("AR crosses 4 KB at %h len %0d", m_axi_araddr, m_axi_arlen);

  // Check WLAST position
  w_has_address :
  assert property (@(posedge clk) disable iff (!checking_q) m_axi_wvalid |-> length_count_q != '0)
  else $error("W beat without an address");

  w_last :
  assert property (@(posedge clk) disable iff (!checking_q)
      m_axi_wvalid |-> m_axi_wlast == (beat_q == length_queue_q[length_read_q]))
  else $error("WLAST on beat %0d of len %0d", beat_q, length_queue_q[length_read_q]);

  // Check strobes
  // Strobes are full, empty after an early end, or a low-byte run on a last beat.
  w_strobe :
  assert property (@(posedge clk) disable iff (!checking_q)
      m_axi_wvalid |-> m_axi_wstrb == '1 || m_axi_wstrb == '0 ||
      (m_axi_wlast && (m_axi_wstrb & (m_axi_wstrb + 1'b1)) == '0))
  else $error("W strobe %b", m_axi_wstrb);

  // Bound open transactions
  for (genvar id = 0; id < ID_COUNT; id++) begin : g_id
    write_limit :
    assert property (@(posedge clk) disable iff (!checking_q)
        writes_open_q[id] <= OUTSTANDING_WIDTH'(TAG_DEPTH))
    else $error("more than %0d writes open on ID %0d", TAG_DEPTH, id);

    read_limit :
    assert property (@(posedge clk) disable iff (!checking_q)
        reads_open_q[id] <= OUTSTANDING_WIDTH'(TAG_DEPTH))
    else $error("more than %0d reads open on ID %0d", TAG_DEPTH, id);

    b_expected :
    assert property (@(posedge clk) disable iff (!checking_q)
        b_fire && m_axi_bid == AXI_ID_WIDTH'(id) |-> writes_open_q[id] != '0)
    else $error("slave: B on ID %0d with no write open", id);

    r_expected :
    assert property (@(posedge clk) disable iff (!checking_q)
        r_fire && m_axi_rid == AXI_ID_WIDTH'(id) |-> reads_open_q[id] != '0)
    else $error("slave: R on ID %0d with no read open", id);
  end

  // Mark each write burst with its ID and the dump it appeared in
  // The beats of a timed-out dump still leave after the next dump starts, so
  // only bursts of the current dump are compared with its words.
  localparam logic [AXI_ID_WIDTH-1:0] TX_ID = AXI_ID_WIDTH'(0);
  localparam logic [AXI_ID_WIDTH-1:0] DUMP_ID = AXI_ID_WIDTH'(1);
  localparam int WORD_WIDTH = AXI_ADDR_WIDTH - BYTE_SHIFT;

  logic [AXI_ID_WIDTH-1:0] burst_id_q[LENGTH_QUEUE_DEPTH];
  logic [2:0] burst_epoch_q[LENGTH_QUEUE_DEPTH];
  logic [2:0] dump_epoch_q;
  logic [AXI_DATA_WIDTH-1:0] dump_words_q[$];
  logic dump_push;
  logic dump_beat;
  logic dump_beat_expected;
  logic [AXI_DATA_WIDTH-1:0] dump_expected_word;
  logic fetch_checked_q;
  logic [WORD_WIDTH-1:0] next_word_q;
  logic [PAYLOAD_LENGTH_WIDTH:0] words_left_q;

  assign dump_push = rx_dma_dump_valid && dma_rx_dump_ready;
  assign dump_beat = w_fire && m_axi_wstrb != '0 && burst_id_q[length_read_q] == DUMP_ID &&
      burst_epoch_q[length_read_q] == dump_epoch_q;

  always_ff @(posedge clk) begin
    if (aw_new) begin
      burst_id_q[length_write_q] <= m_axi_awid;
      burst_epoch_q[length_write_q] <= dump_epoch_q;
    end
  end

  // Queue the accepted dump words and take one per dump beat
  always_comb begin
    dump_beat_expected = dump_words_q.size() != 0 || dump_push;
    dump_expected_word = dump_words_q.size() != 0 ? dump_words_q[0] : rx_dma_dump_word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_epoch_q <= '0;
      dump_words_q.delete();
    end else if (seq_dma_dump_start) begin
      dump_epoch_q <= dump_epoch_q + 1'b1;
      dump_words_q.delete();
    end else begin
      if (dump_push) begin
        dump_words_q.push_back(rx_dma_dump_word);
      end
      if (dump_beat && dump_beat_expected) begin
        void'(dump_words_q.pop_front());
      end
    end
  end

  dump_beat_taken :
  assert property (@(posedge clk) disable iff (!checking_q) dump_beat |-> dump_beat_expected)
  else $error("dump beat without an accepted word");

  dump_beat_in_place :
  assert property (@(posedge clk) disable iff (!checking_q)
                   dump_beat && dump_beat_expected |-> m_axi_wdata == dump_expected_word)
  else $error("dump beat %h, expected %h", m_axi_wdata, dump_expected_word);

  dump_all_written :
  assert property (@(posedge clk) disable iff (!checking_q)
                   dma_seq_dump_done && !dma_seq_dump_failed |-> dump_words_q.size() == 0)
  else $error("dump done with %0d words not written", dump_words_q.size());

  // Follow the read bursts of the transmit fetch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_checked_q <= 1'b0;
      next_word_q <= '0;
      words_left_q <= '0;
    end else begin
      if (seq_dma_tx_start) begin
        fetch_checked_q <= !m_axi_arvalid;
        next_word_q <= tx_word_addr;
        words_left_q <= (PAYLOAD_LENGTH_WIDTH + 1)'((seq_dma_tx_length + 10'd7) >> 3);
      end else begin
        if (seq_dma_abort) begin
          fetch_checked_q <= 1'b0;
        end
        if (ar_fire && m_axi_arid == TX_ID) begin
          next_word_q  <= next_word_q + WORD_WIDTH'(m_axi_arlen) + 1'b1;
          words_left_q <= words_left_q - (PAYLOAD_LENGTH_WIDTH + 1)'(m_axi_arlen) - 1'b1;
        end
      end
    end
  end

  fetch_in_order :
  assert property (@(posedge clk) disable iff (!checking_q)
                   ar_fire && m_axi_arid == TX_ID && fetch_checked_q |->
                   m_axi_araddr[AXI_ADDR_WIDTH-1:BYTE_SHIFT] == next_word_q)
  else
    $error(
        "fetch burst at word %h, expected %h",
        m_axi_araddr[AXI_ADDR_WIDTH-1:BYTE_SHIFT],
        next_word_q
    );

  fetch_in_length :
  assert property (@(posedge clk) disable iff (!checking_q)
                   ar_fire && m_axi_arid == TX_ID && fetch_checked_q |->
                   (PAYLOAD_LENGTH_WIDTH + 1)'(m_axi_arlen) < words_left_q)
  else $error("fetch burst of %0d words past the length", m_axi_arlen + 1);

  // Keep the event backlog
  event_backlog :
  assert property (@(posedge clk) disable iff (!checking_q) error_total <= 4'd8 && timeout_total <= 4'd8)
  else $error("event backlog overflow");

endmodule

bind mnr_dma mnr_dma_chk #(
    .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH),
    .TAG_DEPTH     (TAG_DEPTH)
) u_mnr_dma_chk (.*);
