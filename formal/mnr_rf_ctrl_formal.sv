// RF control timeout proof

module mnr_rf_ctrl_formal
  import mnr_pkg::*;
#(
    localparam int ModeWidth = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [             15:0] cfg_rf_settle,
    input logic [             15:0] cfg_bus_timeout,
    input logic [RF_GAIN_WIDTH-1:0] cfg_rf_gain,
    input logic                     seq_rf_request,
    input logic [    ModeWidth-1:0] seq_rf_mode,
    input logic                     seq_rf_tag,
    input logic                     agc_rf_request,
    input logic [RF_GAIN_WIDTH-1:0] agc_rf_gain,
    input logic                     rf_mnr_ready
);

  mnr_cfg_t cfg;
  logic mnr_rf_valid;
  logic [RF_GAIN_WIDTH-1:0] mnr_rf_gain;
  logic [ModeWidth-1:0] mnr_rf_mode;
  logic rf_all_settle;
  logic rf_all_accept;
  logic rf_all_pending;
  logic rf_seq_timeout;
  logic rf_seq_timeout_tag;

  logic checking_q;
  logic [16:0] settle_left;
  logic [16:0] stall;
  logic timeout_seen;
  logic [1:0] overdue;
  logic newest_tag;
  logic past_valid_q;
  logic past_tag_q;
  logic past_held_q;
  logic [ModeWidth-1:0] past_mode_q;
  logic [RF_GAIN_WIDTH-1:0] past_gain_q;

  // Drive only the fields the unit reads
  always_comb begin
    cfg = '0;
    cfg.rf_settle = cfg_rf_settle;
    cfg.bus_timeout = cfg_bus_timeout;
    cfg.rf_gain = cfg_rf_gain;
  end

  mnr_rf_ctrl u_rf (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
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

  // Start in reset
  mnr_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  // Keep the bookkeeping of the checker
  mnr_rf_ctrl_watch u_watch (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_rf_settle     (cfg_rf_settle),
      .cfg_bus_timeout   (cfg_bus_timeout),
      .mnr_rf_valid      (mnr_rf_valid),
      .rf_mnr_ready      (rf_mnr_ready),
      .seq_rf_request    (seq_rf_request),
      .seq_rf_tag        (seq_rf_tag),
      .rf_seq_timeout    (rf_seq_timeout),
      .watch_settle_left (settle_left),
      .watch_stall       (stall),
      .watch_timeout_seen(timeout_seen),
      .watch_overdue     (overdue),
      .watch_newest_tag  (newest_tag)
  );

  // Keep the previous clock for the two-clock rules
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
      past_tag_q   <= 1'b0;
      past_held_q  <= 1'b0;
      past_mode_q  <= '0;
      past_gain_q  <= '0;
    end else begin
      past_valid_q <= mnr_rf_valid;
      past_tag_q   <= newest_tag;
      past_held_q  <= mnr_rf_valid && !rf_mnr_ready;
      past_mode_q  <= mnr_rf_mode;
      past_gain_q  <= mnr_rf_gain;
    end
  end

  // Check the port rules
  always_comb begin
    if (checking_q) begin
      request_held :
      assert (!past_held_q || (mnr_rf_valid && mnr_rf_mode == past_mode_q && mnr_rf_gain == past_gain_q));
      settle_level : assert (rf_all_settle == (settle_left != '0));
    end
  end

  // Report a stalled request within its bound
  always_comb begin
    if (checking_q) begin
      stall_reported : assert (!(mnr_rf_valid && !rf_mnr_ready && overdue >= 2'd2) || timeout_seen);
      timeout_with_request : assert (!rf_seq_timeout || mnr_rf_valid || past_valid_q);
      timeout_tag : assert (!rf_seq_timeout || rf_seq_timeout_tag == past_tag_q);
    end
  end

  // Tie the unit's counters to the checker's
  // These only strengthen the induction step and say nothing new.
  always_comb begin
    if (checking_q) begin
      settle_tied : assert (settle_left == 17'(u_rf.settle_q));
      tag_tied : assert (newest_tag == u_rf.tag_q);
      idle_clear : assert (mnr_rf_valid || (stall == '0 && overdue == '0 && !timeout_seen));
      if (mnr_rf_valid && !u_rf.timed_out_q) begin
        wait_tied : assert (stall == 17'(u_rf.wait_q));
        not_overdue : assert (overdue == '0);
      end
      if (mnr_rf_valid) begin
        overdue_timed_out : assert ((overdue != '0) == u_rf.timed_out_q);
      end
      if (mnr_rf_valid && overdue == 2'd1) begin
        overdue_reporting : assert (rf_seq_timeout || timeout_seen);
      end
    end
  end

  // Reach a reported stall
  always_comb begin
    if (checking_q) begin
      reach_timeout : cover (rf_seq_timeout && stall > 17'd3);
    end
  end

endmodule
