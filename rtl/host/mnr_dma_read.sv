// DMA transmit payload fetch

module mnr_dma_read
  import mnr_pkg::*;
#(
    parameter int AXI_ADDR_WIDTH = 40,
    parameter int FIFO_DEPTH = 16,
    parameter int BURST_MAX = 4,
    parameter int TAG_DEPTH = 4,
    parameter logic [AXI_ID_WIDTH-1:0] TX_ID = 0,
    localparam int BYTE_SHIFT = $clog2(AXI_DATA_WIDTH / 8),
    localparam int BYTES_PER_WORD = AXI_DATA_WIDTH / 8,
    localparam int WORD_ADDR_WIDTH = AXI_ADDR_WIDTH - BYTE_SHIFT
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] cfg_read_bus_timeout,
    input logic        dma_read_timeout_pending,
    input logic        seq_read_abort,

    // Operation control
    input logic                            seq_read_start,
    input logic [     WORD_ADDR_WIDTH-1:0] seq_read_word_addr,
    input logic [PAYLOAD_LENGTH_WIDTH-1:0] seq_read_length,

    // Byte stream to the transmitter
    output logic       dma_tx_byte_valid,
    output logic [7:0] dma_tx_byte,
    input  logic       tx_dma_byte_ready,

    // Results, registered one-clock pulses
    output logic read_seq_done,
    output logic read_seq_failed,
    output logic read_seq_error,
    output logic read_seq_timeout,
    output logic read_dma_timed_out_pending,

    // AXI4 read channels
    output logic                      m_axi_arvalid,
    input  logic                      m_axi_arready,
    output logic [  AXI_ID_WIDTH-1:0] m_axi_arid,
    output logic [AXI_ADDR_WIDTH-1:0] m_axi_araddr,
    output logic [               7:0] m_axi_arlen,
    input  logic                      m_axi_rvalid,
    output logic                      m_axi_rready,
    input  logic [  AXI_ID_WIDTH-1:0] m_axi_rid,
    input  logic [AXI_DATA_WIDTH-1:0] m_axi_rdata,
    // EXOKAY counts as OKAY, so only the upper response bit is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [               1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      m_axi_rlast
);

  localparam int WORDS_PER_4K = 4096 / BYTES_PER_WORD;
  localparam int BOUNDARY_WIDTH = $clog2(WORDS_PER_4K);
  localparam int COUNT_WIDTH = $clog2(FIFO_DEPTH + 1);
  localparam int LENGTH_WIDTH = $clog2(BURST_MAX + 1);
  localparam int INDEX_WIDTH = $clog2(BYTES_PER_WORD);
  localparam int WORD_COUNT_WIDTH = PAYLOAD_LENGTH_WIDTH - INDEX_WIDTH + 1;

  logic open_q;
  logic [WORD_ADDR_WIDTH-1:0] word_addr_q;
  logic [WORD_COUNT_WIDTH-1:0] words_left_q;
  logic [COUNT_WIDTH-1:0] reserved_q;
  logic [PAYLOAD_LENGTH_WIDTH-1:0] present_left_q;
  logic [INDEX_WIDTH-1:0] index_q;
  logic done_q;
  logic failed_q;
  logic error_q;
  logic timeout_q;

  logic ar_valid_q;
  logic [WORD_ADDR_WIDTH-1:0] ar_word_addr_q;
  logic [7:0] ar_len_q;
  logic r_ready_q;

  logic [AXI_DATA_WIDTH-1:0] fifo_head;
  logic [COUNT_WIDTH-1:0] fifo_count;
  logic fifo_empty;
  // Reservation at issue keeps the FIFO from overfilling, so full goes unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tags_full;
  logic tags_head_live;
  logic tags_any_live;

  logic start_accept;
  logic start_open;
  logic start_fail;
  logic abort_close;
  logic timeout_close;
  logic error_close;
  logic done_close;
  logic retire;
  logic [BOUNDARY_WIDTH:0] words_to_boundary;
  logic [LENGTH_WIDTH-1:0] boundary_length;
  logic [LENGTH_WIDTH-1:0] burst_length;
  logic [COUNT_WIDTH:0] space_needed;
  logic wants_burst;
  logic ar_slot_free;
  logic issue;
  logic r_fire;
  logic r_live;
  logic r_push;
  logic byte_fire;
  logic word_pop;

  // Start or fail at once
  assign start_accept = seq_read_start && !open_q && !seq_read_abort;
  assign start_fail = start_accept && dma_read_timeout_pending;
  assign start_open = start_accept && !dma_read_timeout_pending;

  // Close the operation
  assign abort_close = open_q && seq_read_abort;
  assign r_fire = m_axi_rvalid && m_axi_rready && m_axi_rid == TX_ID;
  assign r_live = r_fire && tags_head_live && !abort_close && !timeout_close;
  assign error_close = r_live && m_axi_rresp[1];
  assign done_close = open_q && words_left_q == '0 && !tags_any_live;
  assign retire = abort_close || timeout_close || error_close;

  // Plan bursts against free space
  assign words_to_boundary = (BOUNDARY_WIDTH + 1)'(WORDS_PER_4K) -
      (BOUNDARY_WIDTH + 1)'(word_addr_q[BOUNDARY_WIDTH-1:0]);
  assign boundary_length = (words_to_boundary >= (BOUNDARY_WIDTH + 1)'(BURST_MAX)) ?
      LENGTH_WIDTH'(BURST_MAX) : LENGTH_WIDTH'(words_to_boundary);
  assign burst_length = (words_left_q >= WORD_COUNT_WIDTH'(boundary_length)) ? boundary_length :
      LENGTH_WIDTH'(words_left_q);
  assign space_needed = (COUNT_WIDTH + 1)'(fifo_count) + (COUNT_WIDTH + 1)'(reserved_q) +
      (COUNT_WIDTH + 1)'(burst_length);
  assign wants_burst = open_q && words_left_q != '0 &&
      space_needed <= (COUNT_WIDTH + 1)'(FIFO_DEPTH);
  assign ar_slot_free = !ar_valid_q || m_axi_arready;
  assign issue = wants_burst && !tags_full && !retire && ar_slot_free;

  // Track the operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      word_addr_q <= '0;
      words_left_q <= '0;
    end else if (start_open) begin
      open_q <= 1'b1;
      word_addr_q <= seq_read_word_addr;
      words_left_q <= WORD_COUNT_WIDTH'(seq_read_length >> INDEX_WIDTH) +
          WORD_COUNT_WIDTH'(seq_read_length[INDEX_WIDTH-1:0] != '0);
    end else if (retire || done_close) begin
      open_q <= 1'b0;
      words_left_q <= '0;
    end else if (issue) begin
      word_addr_q  <= word_addr_q + WORD_ADDR_WIDTH'(burst_length);
      words_left_q <= words_left_q - WORD_COUNT_WIDTH'(burst_length);
    end
  end

  // Count requested words
  assign r_push = r_live && !m_axi_rresp[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (retire || start_open) begin
      reserved_q <= '0;
    end else if (issue || r_push) begin
      reserved_q <= reserved_q + (issue ? COUNT_WIDTH'(burst_length) : '0) -
          (r_push ? COUNT_WIDTH'(1) : '0);
    end
  end

  // Hold the read address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_word_addr_q <= '0;
      ar_len_q <= '0;
    end else if (ar_slot_free) begin
      ar_valid_q <= issue;
      if (issue) begin
        ar_word_addr_q <= word_addr_q;
        ar_len_q <= 8'(burst_length - 1'b1);
      end
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid = TX_ID;
  assign m_axi_araddr = {ar_word_addr_q, BYTE_SHIFT'(0)};
  assign m_axi_arlen = ar_len_q;

  // Raise RREADY after reset
  // Space for every requested word is reserved at issue, so RREADY never drops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_ready_q <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
    end
  end

  assign m_axi_rready = r_ready_q;

  // Tag outstanding reads
  mnr_dma_tags #(
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (issue),
      .pop           (r_fire && m_axi_rlast),
      .retire        (abort_close || error_close),
      .retire_timeout(timeout_close),
      .full          (tags_full),
      .head_live     (tags_head_live),
      .any_live      (tags_any_live),
      .any_timed_out (read_dma_timed_out_pending)
  );

  // Limit bus waits
  mnr_dma_watchdog #(
      .TIMEOUT_WIDTH(16)
  ) u_watchdog (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .client_watchdog_open    (open_q && !seq_read_abort),
      .client_watchdog_waiting (wants_burst || tags_any_live),
      .client_watchdog_progress((m_axi_arvalid && m_axi_arready) || r_fire),
      .cfg_watchdog_timeout    (cfg_read_bus_timeout),
      .watchdog_client_expire  (timeout_close)
  );

  // Buffer payload words
  mnr_dma_fifo #(
      .WIDTH(AXI_DATA_WIDTH),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (retire || start_open),
      .push     (r_push),
      .push_data(m_axi_rdata),
      .pop      (word_pop),
      .head_data(fifo_head),
      .count    (fifo_count),
      .full     (fifo_full),
      .empty    (fifo_empty)
  );

  // Offer bytes, byte 0 in bits 7:0
  assign dma_tx_byte_valid = !fifo_empty && present_left_q != '0;
  assign dma_tx_byte = fifo_head[8*index_q+:8];
  assign byte_fire = dma_tx_byte_valid && tx_dma_byte_ready;
  assign word_pop = byte_fire && (index_q == INDEX_WIDTH'(BYTES_PER_WORD - 1) || present_left_q == 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_left_q <= '0;
      index_q <= '0;
    end else if (start_open) begin
      present_left_q <= seq_read_length;
      index_q <= '0;
    end else if (retire) begin
      present_left_q <= '0;
      index_q <= '0;
    end else if (byte_fire) begin
      present_left_q <= present_left_q - 1'b1;
      index_q <= word_pop ? '0 : index_q + 1'b1;
    end
  end

  // Register result pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      failed_q <= 1'b0;
      error_q <= 1'b0;
      timeout_q <= 1'b0;
    end else begin
      done_q <= start_fail || timeout_close || error_close || (done_close && !retire);
      failed_q <= start_fail || timeout_close || error_close;
      error_q <= error_close;
      timeout_q <= start_fail || timeout_close;
    end
  end

  assign read_seq_done = done_q;
  assign read_seq_failed = failed_q;
  assign read_seq_error = error_q;
  assign read_seq_timeout = timeout_q;

endmodule
