// Register port proof

module mnr_regs_formal
  import mnr_pkg::*;
#(
    localparam int KEY_WIDTH = 128,
    localparam int NONCE_WIDTH = 96,
    localparam int CODE_BITS = 2 * CODE_LEN_MAX,
    localparam int STROBE_WIDTH = AXIL_DATA_WIDTH / 8
) (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    input logic [AXIL_ADDR_WIDTH-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_wvalid,
    input logic [AXIL_DATA_WIDTH-1:0] s_axil_wdata,
    input logic [STROBE_WIDTH-1:0] s_axil_wstrb,
    input logic s_axil_bready,
    input logic s_axil_arvalid,
    input logic [AXIL_ADDR_WIDTH-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    input logic s_axil_rready,
    input logic [TIME_WIDTH-1:0] timebase_regs_now,
    input mnr_seq_state_t seq_regs_state,
    input logic seq_regs_busy,
    input logic seq_regs_tx_active,
    input logic seq_regs_rx_active,
    input mnr_events_t seq_regs_events,
    input mnr_events_t seq_regs_extra_events,
    input logic [NUM_IRQS-1:0] seq_regs_irq_set,
    input logic seq_regs_rx_start,
    input logic seq_regs_sts_capture,
    input logic seq_regs_counter_advance,
    input logic [COUNTER_WIDTH-1:0] seq_regs_counter_amount,
    input logic dma_regs_timeout_pending,
    input mnr_round_status_t seq_regs_round_status,
    input logic seq_regs_round_start,
    input logic seq_regs_record_write,
    input logic [ROUND_MESSAGE_WIDTH-1:0] seq_regs_record_message,
    input mnr_record_t seq_regs_record,
    input mnr_rx_result_t rx_regs_result,
    input mnr_notch_status_t [NUM_ANTENNAS-1:0][NOTCHES_PER_ANTENNA-1:0] rx_regs_notch_status,
    input mnr_tx_status_t tx_regs_status
);

  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [AXIL_DATA_WIDTH-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic regs_timebase_load;
  logic [TIME_WIDTH-1:0] regs_timebase_value;
  mnr_cfg_t regs_all_cfg;
  mnr_cmd_t regs_seq_cmd;
  logic [CODE_BITS-1:0] regs_acq_code;
  logic [KEY_WIDTH-1:0] regs_sts_key;
  logic [NONCE_WIDTH-1:0] regs_sts_nonce;
  logic [COUNTER_WIDTH-1:0] regs_sts_counter;
  logic mnr_host_irq;

  logic aw_take;
  logic w_take;
  logic b_take;
  logic ar_take;
  logic r_take;
  logic write_complete;
  logic [1:0] address_open_q;
  logic [1:0] data_open_q;
  logic [1:0] writes_owed_q;
  logic [1:0] reads_owed_q;
  logic checking_q;
  logic past_b_held_q;
  logic past_r_held_q;
  logic [1:0] past_bresp_q;
  logic [1:0] past_rresp_q;
  logic [AXIL_DATA_WIDTH-1:0] past_rdata_q;
  logic past_b_take_q;
  logic past_r_take_q;

  mnr_regs u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n),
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
      .timebase_regs_now       (timebase_regs_now),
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
      .seq_regs_sts_capture    (seq_regs_sts_capture),
      .seq_regs_counter_advance(seq_regs_counter_advance),
      .seq_regs_counter_amount (seq_regs_counter_amount),
      .dma_regs_timeout_pending(dma_regs_timeout_pending),
      .seq_regs_round_status   (seq_regs_round_status),
      .seq_regs_round_start    (seq_regs_round_start),
      .seq_regs_record_write   (seq_regs_record_write),
      .seq_regs_record_message (seq_regs_record_message),
      .seq_regs_record         (seq_regs_record),
      .rx_regs_result          (rx_regs_result),
      .rx_regs_notch_status    (rx_regs_notch_status),
      .tx_regs_status          (tx_regs_status),
      .mnr_host_irq            (mnr_host_irq)
  );

  // Start in reset
  mnr_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Count requests and responses at the port
  // A write is complete once both its address and its data are taken.
  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign b_take = s_axil_bvalid && s_axil_bready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign r_take = s_axil_rvalid && s_axil_rready;
  assign write_complete = (address_open_q != '0 || aw_take) && (data_open_q != '0 || w_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_open_q <= '0;
      data_open_q <= '0;
      writes_owed_q <= '0;
      reads_owed_q <= '0;
    end else begin
      address_open_q <= address_open_q + 2'(aw_take) - 2'(write_complete);
      data_open_q <= data_open_q + 2'(w_take) - 2'(write_complete);
      writes_owed_q <= writes_owed_q + 2'(write_complete) - 2'(b_take);
      reads_owed_q <= reads_owed_q + 2'(ar_take) - 2'(r_take);
    end
  end

  // Keep the previous clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
      past_b_held_q <= 1'b0;
      past_r_held_q <= 1'b0;
      past_bresp_q <= '0;
      past_rresp_q <= '0;
      past_rdata_q <= '0;
      past_b_take_q <= 1'b0;
      past_r_take_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
      past_b_held_q <= s_axil_bvalid && !s_axil_bready;
      past_r_held_q <= s_axil_rvalid && !s_axil_rready;
      past_bresp_q <= s_axil_bresp;
      past_rresp_q <= s_axil_rresp;
      past_rdata_q <= s_axil_rdata;
      past_b_take_q <= b_take;
      past_r_take_q <= r_take;
    end
  end

  // Answer every request exactly once
  always_comb begin
    if (checking_q) begin
      write_answered : assert (s_axil_bvalid == (writes_owed_q != '0));
      writes_single : assert (writes_owed_q <= 2'd1);
      address_single : assert (address_open_q <= 2'd1);
      data_single : assert (data_open_q <= 2'd1);
      read_answered : assert (s_axil_rvalid == (reads_owed_q != '0));
      reads_single : assert (reads_owed_q <= 2'd1);
    end
  end

  // Block the channel of a held half write or an open response
  always_comb begin
    if (checking_q) begin
      address_ready : assert (s_axil_awready == (address_open_q == '0 && !s_axil_bvalid));
      data_ready : assert (s_axil_wready == (data_open_q == '0 && !s_axil_bvalid));
      read_ready : assert (s_axil_arready == !s_axil_rvalid);
      halves_paired : assert (address_open_q == '0 || data_open_q == '0);
      response_alone : assert (writes_owed_q == '0 || (address_open_q == '0 && data_open_q == '0));
    end
  end

  // Tie the held halves to the model
  // These only strengthen the induction step and say nothing new.
  always_comb begin
    if (checking_q) begin
      address_held_tied : assert (u_regs.u_axil.aw_held_q == (address_open_q != '0));
      data_held_tied : assert (u_regs.u_axil.w_held_q == (data_open_q != '0));
    end
  end

  // Hold a response until it is taken
  always_comb begin
    if (checking_q) begin
      write_response_held :
      assert (!past_b_held_q || (s_axil_bvalid && s_axil_bresp == past_bresp_q));
      read_response_held :
      assert (!past_r_held_q || (s_axil_rvalid && s_axil_rresp == past_rresp_q &&
                                 s_axil_rdata == past_rdata_q));
    end
  end

  // Take no request while its response is open
  always_comb begin
    if (checking_q) begin
      write_blocked : assert (!s_axil_bvalid || (!s_axil_awready && !s_axil_wready));
      read_blocked : assert (!s_axil_rvalid || !s_axil_arready);
    end
  end

  // Reach back-to-back and split traffic
  always_comb begin
    if (checking_q) begin
      reach_read_after_read : cover (past_r_take_q && ar_take);
      reach_write_after_write : cover (past_b_take_q && aw_take && w_take);
      reach_address_first : cover (address_open_q != '0 && !aw_take && w_take);
      reach_data_first : cover (data_open_q != '0 && aw_take && !w_take);
      reach_both_stalled : cover (past_b_held_q && past_r_held_q && ar_take == 1'b0);
    end
  end

endmodule
