// RF control checker

module mnr_rf_ctrl_chk
  import mnr_pkg::*;
(
    input logic                     clk,
    // The reset only disables the properties and is checked in reset.
    // verilator lint_off SYNCASYNCNET
    input logic                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic [             15:0] cfg_rf_settle,
    input logic [             15:0] cfg_bus_timeout,
    input logic                     mnr_rf_valid,
    input logic                     rf_mnr_ready,
    input logic [RF_GAIN_WIDTH-1:0] mnr_rf_gain,
    input logic [              1:0] mnr_rf_mode,
    input logic                     rf_all_settle,
    input logic                     seq_rf_request,
    input logic                     seq_rf_tag,
    input logic                     rf_seq_timeout,
    input logic                     rf_seq_timeout_tag
);

  logic [16:0] settle_left_q;
  logic [16:0] stall_q;
  logic        timeout_seen_q;
  logic        newest_tag_q;
  logic [16:0] limit;
  logic [ 1:0] overdue_q;

  // Count the settle time and the stall independently
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_left_q <= '0;
    end else if (mnr_rf_valid && rf_mnr_ready) begin
      settle_left_q <= 17'(cfg_rf_settle);
    end else if (settle_left_q != '0) begin
      settle_left_q <= settle_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= '0;
      timeout_seen_q <= 1'b0;
    end else if (!mnr_rf_valid || rf_mnr_ready || seq_rf_request) begin
      stall_q <= '0;
      timeout_seen_q <= 1'b0;
    end else begin
      stall_q <= stall_q + 1'b1;
      timeout_seen_q <= timeout_seen_q || rf_seq_timeout;
    end
  end

  // Count the clocks past the current limit
  // The limit is taken from BUS_TIMEOUT in every clock, because a write that
  // lowers it below the wait already spent must expire the request at once.
  assign limit = (cfg_bus_timeout == '0) ? 17'd1 : 17'(cfg_bus_timeout);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overdue_q <= '0;
    end else if (!mnr_rf_valid || rf_mnr_ready || seq_rf_request) begin
      overdue_q <= '0;
    end else if (stall_q + 1'b1 >= limit && overdue_q != 2'd3) begin
      overdue_q <= overdue_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_tag_q <= 1'b0;
    end else if (seq_rf_request) begin
      newest_tag_q <= seq_rf_tag;
    end
  end

  // Request held stable until ready
  assert property (@(posedge clk) !rst_n |-> !mnr_rf_valid)
  else $error("rf: request while in reset");

  assert property (@(posedge clk) disable iff (!rst_n)
                   mnr_rf_valid && !rf_mnr_ready |=>
                   mnr_rf_valid && $stable(
      mnr_rf_mode
  ) && $stable(
      mnr_rf_gain
  ))
  else $error("rf: request changed or withdrawn before ready");

  assert property (@(posedge clk) disable iff (!rst_n) mnr_rf_mode != 2'd3)
  else $error("rf: undefined mode");

  // Settle level for RF_SETTLE clocks after each accept
  assert property (@(posedge clk) disable iff (!rst_n) rf_all_settle == (settle_left_q != '0))
  else $error("rf: settle level does not match RF_SETTLE");

  // A stalled request is reported in the clock after its wait reaches the
  // limit, with the tag of the newest sequencer request
  assert property (@(posedge clk) disable iff (!rst_n)
                   mnr_rf_valid && !rf_mnr_ready && overdue_q >= 2'd2 |-> timeout_seen_q)
  else $error("rf: stalled request not reported");

  assert property (@(posedge clk) disable iff (!rst_n) rf_seq_timeout |-> mnr_rf_valid || $past(
      mnr_rf_valid
  ))
  else $error("rf: timeout without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
                   rf_seq_timeout |-> rf_seq_timeout_tag == $past(
      newest_tag_q
  ))
  else $error("rf: timeout reported with the tag of an older request");

endmodule

bind mnr_rf_ctrl mnr_rf_ctrl_chk u_rf_ctrl_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_rf_settle     (cfg.rf_settle),
    .cfg_bus_timeout   (cfg.bus_timeout),
    .mnr_rf_valid      (mnr_rf_valid),
    .rf_mnr_ready      (rf_mnr_ready),
    .mnr_rf_gain       (mnr_rf_gain),
    .mnr_rf_mode       (mnr_rf_mode),
    .rf_all_settle     (rf_all_settle),
    .seq_rf_request    (seq_rf_request),
    .seq_rf_tag        (seq_rf_tag),
    .rf_seq_timeout    (rf_seq_timeout),
    .rf_seq_timeout_tag(rf_seq_timeout_tag)
);
