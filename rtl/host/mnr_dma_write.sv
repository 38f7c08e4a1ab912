// DMA write engine

module mnr_dma_write
  import mnr_pkg::*;
#(
    parameter int AXI_ADDR_WIDTH = 40,
    parameter int DUMP_FIFO_DEPTH = 32,
    parameter int RX_FIFO_DEPTH = 16,
    parameter int TAG_DEPTH = 4,
    parameter int DUMP_COUNT_WIDTH = 16,
    parameter logic [AXI_ID_WIDTH-1:0] DUMP_ID = 1,
    parameter logic [AXI_ID_WIDTH-1:0] RX_ID = 2,
    localparam int BYTE_SHIFT = $clog2(AXI_DATA_WIDTH / 8),
    localparam int STROBE_WIDTH = AXI_DATA_WIDTH / 8,
    localparam int WORD_ADDR_WIDTH = AXI_ADDR_WIDTH - BYTE_SHIFT
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] cfg_write_bus_timeout,
    input logic        dma_write_timeout_pending,
    input logic        seq_write_abort,

    // Estimate dump
    input  logic                        seq_write_dump_start,
    input  logic [ WORD_ADDR_WIDTH-1:0] seq_write_dump_word_addr,
    input  logic [DUMP_COUNT_WIDTH-1:0] seq_write_dump_words,
    input  logic                        rx_write_dump_valid,
    input  logic [  AXI_DATA_WIDTH-1:0] rx_write_dump_word,
    output logic                        write_rx_dump_ready,

    // Receive payload
    input logic                            seq_write_rx_start,
    input logic [     WORD_ADDR_WIDTH-1:0] seq_write_rx_word_addr,
    input logic [PAYLOAD_LENGTH_WIDTH-1:0] seq_write_rx_length,
    input logic                            rx_write_byte_valid,
    input logic [                     7:0] rx_write_byte,

    // Results, one-clock pulses
    output logic write_seq_dump_done,
    output logic write_seq_dump_failed,
    output logic write_seq_dump_error,
    output logic write_seq_dump_timeout,
    output logic write_seq_rx_done,
    output logic write_seq_rx_failed,
    output logic write_seq_rx_error,
    output logic write_seq_rx_timeout,
    output logic write_seq_rx_overrun,
    output logic write_dma_timed_out_pending,

    // AXI4 write channels
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    output logic [  AXI_ID_WIDTH-1:0] m_axi_awid,
    output logic [AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    output logic [               7:0] m_axi_awlen,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    output logic [AXI_DATA_WIDTH-1:0] m_axi_wdata,
    output logic [  STROBE_WIDTH-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready,
    input  logic [  AXI_ID_WIDTH-1:0] m_axi_bid,
    // EXOKAY counts as OKAY, so only the upper response bit is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [               1:0] m_axi_bresp
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int NUM_CLIENTS = 2;
  localparam int CLIENT_DUMP = 0;
  localparam int CLIENT_RX = 1;
  localparam int LENGTH_WIDTH = $clog2(AXI_MAX_BURST + 1);
  localparam int BEAT_WIDTH = $clog2(AXI_MAX_BURST);
  localparam int JOB_DEPTH = NUM_CLIENTS * TAG_DEPTH;
  localparam int JOB_POINTER_WIDTH = $clog2(JOB_DEPTH);

  // One issued burst waiting for its data beats
  typedef struct packed {
    logic                  client;
    logic [BEAT_WIDTH-1:0] last_beat;
  } write_job_t;

  logic [NUM_CLIENTS-1:0] client_request;
  logic [NUM_CLIENTS-1:0] client_grant;
  logic [NUM_CLIENTS-1:0] client_retire;
  logic [NUM_CLIENTS-1:0] client_pop;
  logic [NUM_CLIENTS-1:0] client_progress;
  logic [NUM_CLIENTS-1:0] client_response;
  logic [NUM_CLIENTS-1:0] client_started;
  logic [NUM_CLIENTS-1:0] client_open;
  logic [NUM_CLIENTS-1:0] client_feed_ready;
  logic [NUM_CLIENTS-1:0] client_timed_out;
  logic [WORD_ADDR_WIDTH-1:0] client_word_addr[NUM_CLIENTS];
  logic [LENGTH_WIDTH-1:0] client_length[NUM_CLIENTS];
  logic [AXI_DATA_WIDTH-1:0] client_data[NUM_CLIENTS];
  logic [STROBE_WIDTH-1:0] client_strobe[NUM_CLIENTS];

  logic [DUMP_COUNT_WIDTH-1:0] dump_words_left_q;
  logic dump_push;

  logic pack_push;
  logic [AXI_DATA_WIDTH-1:0] pack_data;
  logic [STROBE_WIDTH-1:0] pack_strobe;
  logic pack_finished;
  logic pack_truncated;

  logic aw_slot_free;
  logic aw_valid_q;
  logic [AXI_ID_WIDTH-1:0] aw_id_q;
  logic [WORD_ADDR_WIDTH-1:0] aw_word_addr_q;
  logic [7:0] aw_len_q;

  write_job_t job_queue_q[JOB_DEPTH];
  logic [JOB_DEPTH-1:0] job_valid_q;
  logic [JOB_DEPTH-1:0] job_live_q;
  logic [JOB_POINTER_WIDTH-1:0] job_write_pointer_q;
  logic [JOB_POINTER_WIDTH-1:0] job_read_pointer_q;
  logic job_full;
  logic job_empty;
  logic job_push;
  logic job_take;
  write_job_t job_push_entry;

  logic job_active_q;
  logic job_client_q;
  logic job_current_live_q;
  logic [BEAT_WIDTH-1:0] job_beats_left_q;
  logic job_live_now;
  logic beat_slot_free;
  logic beat_load;
  logic beat_last;

  logic w_valid_q;
  logic w_client_q;
  logic w_last_q;
  logic [AXI_DATA_WIDTH-1:0] w_data_q;
  logic [STROBE_WIDTH-1:0] w_strobe_q;
  logic b_ready_q;

  // Feed dump words
  assign dump_push = rx_write_dump_valid && write_rx_dump_ready;
  assign write_rx_dump_ready = client_feed_ready[CLIENT_DUMP] && dump_words_left_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_words_left_q <= '0;
    end else if (client_started[CLIENT_DUMP]) begin
      dump_words_left_q <= seq_write_dump_words;
    end else if (dump_push) begin
      dump_words_left_q <= dump_words_left_q - 1'b1;
    end
  end

  mnr_dma_write_client #(
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH),
      .FIFO_DEPTH    (DUMP_FIFO_DEPTH),
      .TAG_DEPTH     (TAG_DEPTH)
  ) u_dump (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .seq_client_start            (seq_write_dump_start),
      .seq_client_word_addr        (seq_write_dump_word_addr),
      .seq_client_abort            (seq_write_abort),
      .dma_client_timeout_pending  (dma_write_timeout_pending),
      .cfg_client_bus_timeout      (cfg_write_bus_timeout),
      .client_feed_started         (client_started[CLIENT_DUMP]),
      .client_feed_open            (client_open[CLIENT_DUMP]),
      .feed_client_push            (dump_push),
      .feed_client_data            (rx_write_dump_word),
      .feed_client_strobe          ({STROBE_WIDTH{1'b1}}),
      .feed_client_finished        (dump_words_left_q == '0),
      .feed_client_truncated       (1'b0),
      .client_feed_ready           (client_feed_ready[CLIENT_DUMP]),
      .client_write_request        (client_request[CLIENT_DUMP]),
      .client_write_word_addr      (client_word_addr[CLIENT_DUMP]),
      .client_write_length         (client_length[CLIENT_DUMP]),
      .write_client_grant          (client_grant[CLIENT_DUMP]),
      .write_client_pop            (client_pop[CLIENT_DUMP]),
      .client_write_data           (client_data[CLIENT_DUMP]),
      .client_write_strobe         (client_strobe[CLIENT_DUMP]),
      .client_write_retire         (client_retire[CLIENT_DUMP]),
      .write_client_progress       (client_progress[CLIENT_DUMP]),
      .write_client_response       (client_response[CLIENT_DUMP]),
      .write_client_response_error (m_axi_bresp[1]),
      .client_seq_done             (write_seq_dump_done),
      .client_seq_failed           (write_seq_dump_failed),
      .client_seq_error            (write_seq_dump_error),
      .client_seq_timeout          (write_seq_dump_timeout),
      .client_dma_timed_out_pending(client_timed_out[CLIENT_DUMP])
  );

  // Pack receive bytes
  mnr_dma_pack u_pack (
      .clk                  (clk),
      .rst_n                (rst_n),
      .client_pack_started  (client_started[CLIENT_RX]),
      .client_pack_open     (client_open[CLIENT_RX]),
      .seq_pack_length      (seq_write_rx_length),
      .rx_pack_byte_valid   (rx_write_byte_valid),
      .rx_pack_byte         (rx_write_byte),
      .client_pack_ready    (client_feed_ready[CLIENT_RX]),
      .pack_client_push     (pack_push),
      .pack_client_data     (pack_data),
      .pack_client_strobe   (pack_strobe),
      .pack_client_finished (pack_finished),
      .pack_client_truncated(pack_truncated),
      .pack_seq_overrun     (write_seq_rx_overrun)
  );

  mnr_dma_write_client #(
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH),
      .FIFO_DEPTH    (RX_FIFO_DEPTH),
      .TAG_DEPTH     (TAG_DEPTH)
  ) u_rx (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .seq_client_start            (seq_write_rx_start),
      .seq_client_word_addr        (seq_write_rx_word_addr),
      .seq_client_abort            (seq_write_abort),
      .dma_client_timeout_pending  (dma_write_timeout_pending),
      .cfg_client_bus_timeout      (cfg_write_bus_timeout),
      .client_feed_started         (client_started[CLIENT_RX]),
      .client_feed_open            (client_open[CLIENT_RX]),
      .feed_client_push            (pack_push),
      .feed_client_data            (pack_data),
      .feed_client_strobe          (pack_strobe),
      .feed_client_finished        (pack_finished),
      .feed_client_truncated       (pack_truncated),
      .client_feed_ready           (client_feed_ready[CLIENT_RX]),
      .client_write_request        (client_request[CLIENT_RX]),
      .client_write_word_addr      (client_word_addr[CLIENT_RX]),
      .client_write_length         (client_length[CLIENT_RX]),
      .write_client_grant          (client_grant[CLIENT_RX]),
      .write_client_pop            (client_pop[CLIENT_RX]),
      .client_write_data           (client_data[CLIENT_RX]),
      .client_write_strobe         (client_strobe[CLIENT_RX]),
      .client_write_retire         (client_retire[CLIENT_RX]),
      .write_client_progress       (client_progress[CLIENT_RX]),
      .write_client_response       (client_response[CLIENT_RX]),
      .write_client_response_error (m_axi_bresp[1]),
      .client_seq_done             (write_seq_rx_done),
      .client_seq_failed           (write_seq_rx_failed),
      .client_seq_error            (write_seq_rx_error),
      .client_seq_timeout          (write_seq_rx_timeout),
      .client_dma_timed_out_pending(client_timed_out[CLIENT_RX])
  );

  assign write_dma_timed_out_pending = |client_timed_out;

  // Grant the address slot, receive payload first
  // The receive byte stream cannot stall, so it goes ahead of the dump.
  assign aw_slot_free = !aw_valid_q || m_axi_awready;
  assign client_grant[CLIENT_RX] = aw_slot_free && !job_full && client_request[CLIENT_RX];
  assign client_grant[CLIENT_DUMP] = aw_slot_free && !job_full && client_request[CLIENT_DUMP] &&
      !client_request[CLIENT_RX];
  assign job_push = |client_grant;

  // Hold the write address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_id_q <= '0;
      aw_word_addr_q <= '0;
      aw_len_q <= '0;
    end else if (aw_slot_free) begin
      aw_valid_q <= job_push;
      if (job_push) begin
        aw_id_q <= client_grant[CLIENT_RX] ? RX_ID : DUMP_ID;
        aw_word_addr_q <= client_grant[CLIENT_RX] ? client_word_addr[CLIENT_RX] :
            client_word_addr[CLIENT_DUMP];
        aw_len_q <= 8'(job_push_entry.last_beat);
      end
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid = aw_id_q;
  assign m_axi_awaddr = {aw_word_addr_q, BYTE_SHIFT'(0)};
  assign m_axi_awlen = aw_len_q;

  // Queue jobs in address order
  assign job_push_entry.client = client_grant[CLIENT_RX];
  assign job_push_entry.last_beat = client_grant[CLIENT_RX] ?
      BEAT_WIDTH'(client_length[CLIENT_RX] - 1'b1) : BEAT_WIDTH'(client_length[CLIENT_DUMP] - 1'b1);
  assign job_full = job_valid_q[job_write_pointer_q];
  assign job_empty = !job_valid_q[job_read_pointer_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_write_pointer_q <= '0;
      job_read_pointer_q  <= '0;
    end else begin
      if (job_push) begin
        job_write_pointer_q <= job_write_pointer_q + 1'b1;
      end
      if (job_take) begin
        job_read_pointer_q <= job_read_pointer_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_push) begin
      job_queue_q[job_write_pointer_q] <= job_push_entry;
    end
  end

  // Mark retired jobs
  // A retired job still sends its beats with all strobes low, because its
  // address is already on the bus.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= '0;
      job_live_q  <= '0;
    end else begin
      for (int slot = 0; slot < JOB_DEPTH; slot++) begin
        if (job_take && JOB_POINTER_WIDTH'(slot) == job_read_pointer_q) begin
          job_valid_q[slot] <= 1'b0;
          job_live_q[slot]  <= 1'b0;
        end else if (job_push && JOB_POINTER_WIDTH'(slot) == job_write_pointer_q) begin
          job_valid_q[slot] <= 1'b1;
          job_live_q[slot]  <= 1'b1;
        end else if (job_valid_q[slot] && client_retire[job_queue_q[slot].client]) begin
          job_live_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Step through the current job
  assign job_live_now = job_current_live_q && !client_retire[job_client_q];
  assign beat_slot_free = !w_valid_q || m_axi_wready;
  assign beat_load = beat_slot_free && job_active_q;
  assign beat_last = job_beats_left_q == '0;
  assign job_take = !job_empty && (!job_active_q || (beat_load && beat_last));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q <= 1'b0;
      job_client_q <= 1'b0;
      job_current_live_q <= 1'b0;
      job_beats_left_q <= '0;
    end else if (job_take) begin
      job_active_q <= 1'b1;
      job_client_q <= job_queue_q[job_read_pointer_q].client;
      job_current_live_q <= job_live_q[job_read_pointer_q] &&
          !client_retire[job_queue_q[job_read_pointer_q].client];
      job_beats_left_q <= job_queue_q[job_read_pointer_q].last_beat;
    end else if (beat_load) begin
      job_active_q <= !beat_last;
      job_current_live_q <= job_live_now;
      job_beats_left_q <= job_beats_left_q - 1'b1;
    end else begin
      job_current_live_q <= job_live_now;
    end
  end

  // Pop data for live jobs only
  assign client_pop[CLIENT_DUMP] = beat_load && job_live_now && job_client_q == 1'(CLIENT_DUMP);
  assign client_pop[CLIENT_RX]   = beat_load && job_live_now && job_client_q == 1'(CLIENT_RX);

  // Hold the data beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q  <= 1'b0;
      w_client_q <= 1'b0;
      w_last_q   <= 1'b0;
      w_strobe_q <= '0;
    end else if (beat_slot_free) begin
      w_valid_q <= beat_load;
      if (beat_load) begin
        w_client_q <= job_client_q;
        w_last_q   <= beat_last;
        w_strobe_q <= job_live_now ? client_strobe[job_client_q] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load) begin
      w_data_q <= job_live_now ? client_data[job_client_q] : '0;
    end
  end

  assign m_axi_wvalid = w_valid_q;
  assign m_axi_wdata = w_data_q;
  assign m_axi_wstrb = w_strobe_q;
  assign m_axi_wlast = w_last_q;

  // Sort handshakes by client
  assign client_progress[CLIENT_DUMP] = (m_axi_awvalid && m_axi_awready && m_axi_awid == DUMP_ID) ||
      (m_axi_wvalid && m_axi_wready && w_client_q == 1'(CLIENT_DUMP));
  assign client_progress[CLIENT_RX] = (m_axi_awvalid && m_axi_awready && m_axi_awid == RX_ID) ||
      (m_axi_wvalid && m_axi_wready && w_client_q == 1'(CLIENT_RX));
  assign client_response[CLIENT_DUMP] = m_axi_bvalid && m_axi_bready && m_axi_bid == DUMP_ID;
  assign client_response[CLIENT_RX] = m_axi_bvalid && m_axi_bready && m_axi_bid == RX_ID;

  // Raise BREADY after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_ready_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
    end
  end

  assign m_axi_bready = b_ready_q;

endmodule
