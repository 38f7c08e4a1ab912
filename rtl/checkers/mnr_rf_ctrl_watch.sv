// RF control bookkeeping for checks

module mnr_rf_ctrl_watch (
    input logic clk,
    // The counters start again from reset like the checks that read them.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic [15:0] cfg_rf_settle,
    input logic [15:0] cfg_bus_timeout,
    input logic mnr_rf_valid,
    input logic rf_mnr_ready,
    input logic seq_rf_request,
    input logic seq_rf_tag,
    input logic rf_seq_timeout,

    output logic [16:0] watch_settle_left,
    output logic [16:0] watch_stall,
    output logic        watch_timeout_seen,
    output logic [ 1:0] watch_overdue,
    output logic        watch_newest_tag
);

  logic [16:0] limit;

  // Count the settle time and the stall independently
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_settle_left <= '0;
    end else if (mnr_rf_valid && rf_mnr_ready) begin
      watch_settle_left <= 17'(cfg_rf_settle);
    end else if (watch_settle_left != '0) begin
      watch_settle_left <= watch_settle_left - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_stall <= '0;
      watch_timeout_seen <= 1'b0;
    end else if (!mnr_rf_valid || rf_mnr_ready || seq_rf_request) begin
      watch_stall <= '0;
      watch_timeout_seen <= 1'b0;
    end else begin
      watch_stall <= watch_stall + 1'b1;
      watch_timeout_seen <= watch_timeout_seen || rf_seq_timeout;
    end
  end

  // Count the clocks past the current limit
  // The limit is taken from BUS_TIMEOUT in every clock, because a write that
  // lowers it below the wait already spent must expire the request at once.
  assign limit = (cfg_bus_timeout == '0) ? 17'd1 : 17'(cfg_bus_timeout);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_overdue <= '0;
    end else if (!mnr_rf_valid || rf_mnr_ready || seq_rf_request) begin
      watch_overdue <= '0;
    end else if (watch_stall + 1'b1 >= limit && watch_overdue != 2'd3) begin
      watch_overdue <= watch_overdue + 1'b1;
    end
  end

  // Keep the tag of the newest request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_newest_tag <= 1'b0;
    end else if (seq_rf_request) begin
      watch_newest_tag <= seq_rf_tag;
    end
  end

endmodule
