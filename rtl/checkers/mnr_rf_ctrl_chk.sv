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
    input logic                     rf_seq_timeout
);

  logic [16:0] settle_left_q;
  logic [16:0] stall_q;
  logic        timeout_seen_q;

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
    end else if (!mnr_rf_valid || rf_mnr_ready) begin
      stall_q <= '0;
      timeout_seen_q <= 1'b0;
    end else begin
      stall_q <= stall_q + 1'b1;
      timeout_seen_q <= timeout_seen_q || rf_seq_timeout;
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

  // A stalled request is reported within BUS_TIMEOUT + 1 clocks
  assert property (@(posedge clk) disable iff (!rst_n)
                   mnr_rf_valid && !rf_mnr_ready && stall_q > 17'(cfg_bus_timeout) + 1'b1 |->
                   timeout_seen_q)
  else $error("rf: stalled request not reported");

  assert property (@(posedge clk) disable iff (!rst_n) rf_seq_timeout |-> mnr_rf_valid || $past(
      mnr_rf_valid
  ))
  else $error("rf: timeout without a request");

endmodule

bind mnr_rf_ctrl mnr_rf_ctrl_chk u_rf_ctrl_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_rf_settle  (cfg.rf_settle),
    .cfg_bus_timeout(cfg.bus_timeout),
    .mnr_rf_valid   (mnr_rf_valid),
    .rf_mnr_ready   (rf_mnr_ready),
    .mnr_rf_gain    (mnr_rf_gain),
    .mnr_rf_mode    (mnr_rf_mode),
    .rf_all_settle  (rf_all_settle),
    .rf_seq_timeout (rf_seq_timeout)
);
