// AGC loop checker

module mnr_rx_agc_chk
  import mnr_pkg::*;
(
    input logic                     clk,
    // The reset only disables the properties.
    // verilator lint_off SYNCASYNCNET
    input logic                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic                     cfg_agc_enable,
    input logic [RF_GAIN_WIDTH-1:0] cfg_rf_gain,
    input logic [             15:0] cfg_rf_settle,
    input logic [             15:0] cfg_bus_timeout,
    input logic                     ctl_agc_enable_p0,
    input logic                     ctl_agc_detect_p0,
    input logic                     seq_agc_reacquire_p0,
    input logic [ NUM_ANTENNAS-1:0] front_agc_window_done_q,
    input logic                     agc_rf_request,
    input logic [RF_GAIN_WIDTH-1:0] agc_rf_gain,
    input logic                     rf_all_accept,
    input logic [ NUM_ANTENNAS-1:0] front_agc_notch_restart_q,
    input logic                     agc_ctl_step,
    input logic                     agc_ctl_forced,
    input logic [              1:0] state_q,
    input logic                     issue_p3,
    input logic                     owned_forced_q
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_TRACK = 2'd1;
  localparam logic [1:0] STATE_SETTLE = 2'd2;
  localparam int STEP_DELAY = FRONT_LATENCY_CLOCKS;
  localparam int BOUND_WIDTH = 18;
  localparam int SETTLE_MARGIN = 16;

  logic frozen_q;
  logic outstanding_q;
  logic [BOUND_WIDTH-1:0] settle_clocks_q;

  // Track the freeze from the inputs alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_q <= 1'b0;
    end else if (!ctl_agc_enable_p0 || seq_agc_reacquire_p0) begin
      frozen_q <= 1'b0;
    end else if (ctl_agc_detect_p0) begin
      frozen_q <= 1'b1;
    end
  end

  // Track the request until the port accepts it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
    end else if (agc_rf_request || rf_all_accept) begin
      outstanding_q <= agc_rf_request;
    end
  end

  // Count the clocks of one settle wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_clocks_q <= '0;
    end else begin
      settle_clocks_q <= state_q == STATE_SETTLE ? settle_clocks_q + 1'b1 : '0;
    end
  end

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state_q != 2'd3)
  else $error("agc: illegal state");

  a_windows_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_agc_window_done_q == '0 || front_agc_window_done_q == '1)
  else $error("agc: antenna windows not aligned");

  // Requests
  a_request_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) agc_rf_request |=> !agc_rf_request)
  else $error("agc: request longer than one clock");

  a_request_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) agc_rf_request |-> $past(
      cfg_agc_enable && ctl_agc_enable_p0
  ))
  else $error("agc: request while disabled");

  a_request_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) issue_p3 |-> state_q == STATE_TRACK)
  else $error("agc: step decided outside tracking");

  a_request_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) agc_rf_request |-> !outstanding_q)
  else $error("agc: new step before the last one was accepted");

  a_request_moves :
  assert property (@(posedge clk) disable iff (!rst_n) agc_rf_request |-> agc_rf_gain != $past(
      agc_rf_gain
  ))
  else $error("agc: request without a gain change");

  a_frozen_forced :
  assert property (@(posedge clk) disable iff (!rst_n) agc_rf_request && $past(
      frozen_q || ctl_agc_detect_p0
  ) && !$past(
      seq_agc_reacquire_p0
  ) |-> owned_forced_q)
  else $error("agc: normal step while frozen");

  // Gain index
  a_gain_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      agc_rf_gain
  ) |-> agc_rf_request || $past(
      state_q == STATE_IDLE
  ))
  else $error("agc: gain changed without a request");

  a_gain_reset :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == STATE_TRACK && $past(
      state_q == STATE_IDLE
  ) |-> agc_rf_gain == $past(
      cfg_rf_gain
  ))
  else $error("agc: gain not reloaded from RF_GAIN at enable");

  // Settle wait bound
  a_settle_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      settle_clocks_q <= BOUND_WIDTH'(cfg_bus_timeout) + BOUND_WIDTH'(cfg_rf_settle) +
      BOUND_WIDTH'(SETTLE_MARGIN))
  else $error("agc: settle wait past its bound");

  // Step events
  a_step_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) agc_ctl_step |-> $past(
      rf_all_accept || front_agc_notch_restart_q != '0, STEP_DELAY
  ))
  else $error("agc: step event without an accept or a notch restart");

  a_forced_is_step :
  assert property (@(posedge clk) disable iff (!rst_n) agc_ctl_forced |-> agc_ctl_step)
  else $error("agc: forced flag without a step");

  // Cover a step forced by clipping after the freeze
  c_forced_step :
  cover property (@(posedge clk) disable iff (!rst_n) agc_ctl_step && agc_ctl_forced);

endmodule

bind mnr_rx_agc mnr_rx_agc_chk u_agc_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .cfg_agc_enable           (cfg.agc_enable),
    .cfg_rf_gain              (cfg.rf_gain),
    .cfg_rf_settle            (cfg.rf_settle),
    .cfg_bus_timeout          (cfg.bus_timeout),
    .ctl_agc_enable_p0        (ctl_agc_enable_p0),
    .ctl_agc_detect_p0        (ctl_agc_detect_p0),
    .seq_agc_reacquire_p0     (seq_agc_reacquire_p0),
    .front_agc_window_done_q  (front_agc_window_done_q),
    .agc_rf_request           (agc_rf_request),
    .agc_rf_gain              (agc_rf_gain),
    .rf_all_accept            (rf_all_accept),
    .front_agc_notch_restart_q(front_agc_notch_restart_q),
    .agc_ctl_step             (agc_ctl_step),
    .agc_ctl_forced           (agc_ctl_forced),
    .state_q                  (state_q),
    .issue_p3                 (issue_p3),
    .owned_forced_q           (owned_forced_q)
);
