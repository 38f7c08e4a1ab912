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

  logic [16:0] settle_left;
  // The checks read the overdue count, and the wait itself only feeds it.
  // verilator lint_off UNUSEDSIGNAL
  logic [16:0] stall;
  // verilator lint_on UNUSEDSIGNAL
  logic        timeout_seen;
  logic        newest_tag;
  logic [ 1:0] overdue;

  // Keep the settle, stall and tag bookkeeping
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
  assert property (@(posedge clk) disable iff (!rst_n) rf_all_settle == (settle_left != '0))
  else $error("rf: settle level does not match RF_SETTLE");

  // A stalled request is reported in the clock after its wait reaches the
  // limit, with the tag of the newest sequencer request
  assert property (@(posedge clk) disable iff (!rst_n)
                   mnr_rf_valid && !rf_mnr_ready && overdue >= 2'd2 |-> timeout_seen)
  else $error("rf: stalled request not reported");

  assert property (@(posedge clk) disable iff (!rst_n) rf_seq_timeout |-> mnr_rf_valid || $past(
      mnr_rf_valid
  ))
  else $error("rf: timeout without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
                   rf_seq_timeout |-> rf_seq_timeout_tag == $past(
      newest_tag
  ))
  else $error("rf: timeout reported with the tag of an older request");

  // Cover a stalled request reported as a timeout
  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) rf_seq_timeout);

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
