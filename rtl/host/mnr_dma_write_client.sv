// DMA write client

module mnr_dma_write_client
  import mnr_pkg::*;
#(
    parameter int AXI_ADDR_WIDTH = 40,
    parameter int FIFO_DEPTH = 16,
    parameter int TAG_DEPTH = 4,
    localparam int BYTE_SHIFT = $clog2(AXI_DATA_WIDTH / 8),
    localparam int STROBE_WIDTH = AXI_DATA_WIDTH / 8,
    localparam int WORD_ADDR_WIDTH = AXI_ADDR_WIDTH - BYTE_SHIFT,
    localparam int COUNT_WIDTH = $clog2(FIFO_DEPTH + 1),
    localparam int LENGTH_WIDTH = $clog2(AXI_MAX_BURST + 1)
) (
    input logic clk,
    input logic rst_n,

    // Operation control
    input  logic                       seq_client_start,
    input  logic [WORD_ADDR_WIDTH-1:0] seq_client_word_addr,
    input  logic                       seq_client_abort,
    input  logic                       dma_client_timeout_pending,
    input  logic [               15:0] cfg_client_bus_timeout,
    output logic                       client_feed_started,
    output logic                       client_feed_open,

    // Word feed
    input  logic                      feed_client_push,
    input  logic [AXI_DATA_WIDTH-1:0] feed_client_data,
    input  logic [  STROBE_WIDTH-1:0] feed_client_strobe,
    input  logic                      feed_client_finished,
    input  logic                      feed_client_truncated,
    output logic                      client_feed_ready,

    // Burst request
    output logic                       client_write_request,
    output logic [WORD_ADDR_WIDTH-1:0] client_write_word_addr,
    output logic [   LENGTH_WIDTH-1:0] client_write_length,
    input  logic                       write_client_grant,

    // Data and response
    input  logic                      write_client_pop,
    output logic [AXI_DATA_WIDTH-1:0] client_write_data,
    output logic [  STROBE_WIDTH-1:0] client_write_strobe,
    output logic                      client_write_retire,
    input  logic                      write_client_progress,
    input  logic                      write_client_response,
    input  logic                      write_client_response_error,

    // Results, registered one-clock pulses
    output logic client_seq_done,
    output logic client_seq_failed,
    output logic client_seq_error,
    output logic client_seq_timeout,
    output logic client_dma_timed_out_pending
);

  localparam int WORDS_PER_4K = 4096 / (AXI_DATA_WIDTH / 8);
  localparam int BOUNDARY_WIDTH = $clog2(WORDS_PER_4K);

  typedef struct packed {
    logic [AXI_DATA_WIDTH-1:0] data;
    logic [STROBE_WIDTH-1:0]   strobe;
  } fifo_word_t;

  logic open_q;
  logic [WORD_ADDR_WIDTH-1:0] word_addr_q;
  logic [COUNT_WIDTH-1:0] reserved_q;
  logic done_q;
  logic failed_q;
  logic error_q;
  logic timeout_q;

  fifo_word_t fifo_push_word;
  fifo_word_t fifo_head_word;
  logic [COUNT_WIDTH-1:0] fifo_count;
  logic fifo_full;
  logic fifo_empty;
  logic tags_full;
  logic tags_head_live;
  logic tags_any_live;

  logic [COUNT_WIDTH-1:0] available;
  logic [BOUNDARY_WIDTH:0] words_to_boundary;
  logic [LENGTH_WIDTH-1:0] full_length;
  logic [LENGTH_WIDTH-1:0] burst_length;
  logic wants_burst;
  logic start_accept;
  logic start_fail;
  logic abort_close;
  logic timeout_close;
  logic error_close;
  logic done_close;
  logic retire;
  logic grant_accept;

  // Require room for a full burst
  if (FIFO_DEPTH < AXI_MAX_BURST) begin : g_depth_check
    $error("mnr_dma_write_client: FIFO_DEPTH must hold a full burst");
  end

  // Start or fail at once
  assign start_accept = seq_client_start && !open_q && !seq_client_abort;
  assign start_fail = start_accept && dma_client_timeout_pending;
  assign client_feed_started = start_accept && !dma_client_timeout_pending;
  assign client_feed_open = open_q;

  // Close the operation
  assign abort_close = open_q && seq_client_abort;
  assign error_close = open_q && !seq_client_abort && write_client_response &&
      tags_head_live && write_client_response_error;
  assign done_close = open_q && feed_client_finished && fifo_empty && reserved_q == '0 &&
      !tags_any_live;
  assign retire = abort_close || timeout_close || error_close;
  assign client_write_retire = retire;

  // Plan the next burst
  assign available = fifo_count - reserved_q;
  assign words_to_boundary = (BOUNDARY_WIDTH + 1)'(WORDS_PER_4K) -
      (BOUNDARY_WIDTH + 1)'(word_addr_q[BOUNDARY_WIDTH-1:0]);
  assign full_length = (words_to_boundary >= (BOUNDARY_WIDTH + 1)'(AXI_MAX_BURST)) ?
      LENGTH_WIDTH'(AXI_MAX_BURST) : LENGTH_WIDTH'(words_to_boundary);
  assign burst_length = (available >= COUNT_WIDTH'(full_length)) ? full_length :
      LENGTH_WIDTH'(available);
  assign wants_burst = open_q && (available >= COUNT_WIDTH'(full_length) ||
      (feed_client_finished && available != '0));

  assign client_write_request = wants_burst && !tags_full && !retire;
  assign client_write_word_addr = word_addr_q;
  assign client_write_length = burst_length;
  assign grant_accept = client_write_request && write_client_grant;

  // Track the operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      word_addr_q <= '0;
    end else begin
      if (client_feed_started) begin
        open_q <= 1'b1;
        word_addr_q <= seq_client_word_addr;
      end else if (retire || done_close) begin
        open_q <= 1'b0;
      end else if (grant_accept) begin
        word_addr_q <= word_addr_q + WORD_ADDR_WIDTH'(burst_length);
      end
    end
  end

  // Count granted words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (retire || client_feed_started) begin
      reserved_q <= '0;
    end else if (grant_accept || write_client_pop) begin
      reserved_q <= reserved_q + (grant_accept ? COUNT_WIDTH'(burst_length) : '0) -
          (write_client_pop ? COUNT_WIDTH'(1) : '0);
    end
  end

  // Buffer words
  assign fifo_push_word.data = feed_client_data;
  assign fifo_push_word.strobe = feed_client_strobe;
  assign client_feed_ready = open_q && !fifo_full;

  mnr_dma_fifo #(
      .WIDTH($bits(fifo_word_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (retire || client_feed_started),
      .push     (feed_client_push && client_feed_ready),
      .push_data(fifo_push_word),
      .pop      (write_client_pop && !retire),
      .head_data(fifo_head_word),
      .count    (fifo_count),
      .full     (fifo_full),
      .empty    (fifo_empty)
  );

  assign client_write_data   = fifo_head_word.data;
  assign client_write_strobe = fifo_head_word.strobe;

  // Tag outstanding writes
  mnr_dma_tags #(
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (grant_accept),
      .pop           (write_client_response),
      .retire        (abort_close || error_close),
      .retire_timeout(timeout_close),
      .full          (tags_full),
      .head_live     (tags_head_live),
      .any_live      (tags_any_live),
      .any_timed_out (client_dma_timed_out_pending)
  );

  // Limit bus waits
  mnr_dma_watchdog #(
      .TIMEOUT_WIDTH(16)
  ) u_watchdog (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .client_watchdog_open    (open_q && !seq_client_abort),
      .client_watchdog_waiting (wants_burst || tags_any_live),
      .client_watchdog_progress(write_client_progress || write_client_response),
      .cfg_watchdog_timeout    (cfg_client_bus_timeout),
      .watchdog_client_expire  (timeout_close)
  );

  // Register result pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      failed_q <= 1'b0;
      error_q <= 1'b0;
      timeout_q <= 1'b0;
    end else begin
      done_q <= start_fail || timeout_close || error_close || (done_close && !retire);
      failed_q <= start_fail || timeout_close || error_close ||
          (done_close && !retire && feed_client_truncated);
      error_q <= error_close;
      timeout_q <= start_fail || timeout_close;
    end
  end

  assign client_seq_done = done_q;
  assign client_seq_failed = failed_q;
  assign client_seq_error = error_q;
  assign client_seq_timeout = timeout_q;

endmodule
