// RF control port

module mnr_rf_ctrl
  import mnr_pkg::*;
#(
    localparam int MODE_WIDTH   = 2,
    localparam int SETTLE_WIDTH = 16,
    localparam int WAIT_WIDTH   = 16
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only RF_GAIN, RF_SETTLE and BUS_TIMEOUT are read here.
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    // Requests
    input logic                     seq_rf_request,
    input logic [   MODE_WIDTH-1:0] seq_rf_mode,
    input logic                     seq_rf_tag,
    input logic                     agc_rf_request,
    input logic [RF_GAIN_WIDTH-1:0] agc_rf_gain,

    // RF control port
    output logic                     mnr_rf_valid,
    input  logic                     rf_mnr_ready,
    output logic [RF_GAIN_WIDTH-1:0] mnr_rf_gain,
    output logic [   MODE_WIDTH-1:0] mnr_rf_mode,

    // Status
    output logic rf_all_settle,
    output logic rf_all_accept,
    output logic rf_all_pending,
    output logic rf_seq_timeout,
    output logic rf_seq_timeout_tag
);

  logic [   MODE_WIDTH-1:0] mode_q;
  logic [RF_GAIN_WIDTH-1:0] gain_q;
  logic                     pending_q;
  logic                     valid_q;
  logic [   MODE_WIDTH-1:0] port_mode_q;
  logic [RF_GAIN_WIDTH-1:0] port_gain_q;
  logic [   WAIT_WIDTH-1:0] wait_q;
  logic                     timed_out_q;
  logic                     timeout_q;
  logic                     tag_q;
  logic                     timeout_tag_q;
  logic                     accept_q;
  logic [ SETTLE_WIDTH-1:0] settle_q;

  logic [   MODE_WIDTH-1:0] mode_p0;
  logic [RF_GAIN_WIDTH-1:0] gain_p0;
  logic                     pending_p0;
  logic                     issue_p0;
  logic                     handshake_p0;
  logic                     stalled_p0;
  logic                     expire_p0;
  logic                     restart_p0;

  // Merge new requests into the target setting
  assign mode_p0 = seq_rf_request ? seq_rf_mode : mode_q;
  assign gain_p0 = agc_rf_request ? agc_rf_gain : seq_rf_request ? cfg.rf_gain : gain_q;
  assign pending_p0 = pending_q || seq_rf_request || agc_rf_request;
  assign issue_p0 = !valid_q && pending_p0;
  assign handshake_p0 = valid_q && rf_mnr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= '0;
      gain_q <= '0;
    end else if (seq_rf_request || agc_rf_request) begin
      mode_q <= mode_p0;
      gain_q <= gain_p0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (pending_p0 || issue_p0) begin
      pending_q <= pending_p0 && !issue_p0;
    end
  end

  // Port request, held until ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (issue_p0 || handshake_p0) begin
      valid_q <= issue_p0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_mode_q <= '0;
      port_gain_q <= '0;
    end else if (issue_p0) begin
      port_mode_q <= mode_p0;
      port_gain_q <= gain_p0;
    end
  end

  assign mnr_rf_valid = valid_q;
  assign mnr_rf_mode = port_mode_q;
  assign mnr_rf_gain = port_gain_q;

  // Report a request left waiting for BUS_TIMEOUT clocks, once
  assign stalled_p0 = valid_q && !rf_mnr_ready && !timed_out_q;
  assign expire_p0  = stalled_p0 && (WAIT_WIDTH + 1)'(wait_q) + 1'b1 >= (WAIT_WIDTH + 1)'(cfg.bus_timeout);

  // Restart the wait when a sequencer request queues behind a stalled port,
  // so that the timeout is reported for the newest operation and never ends
  // an operation on behalf of the one before it.
  assign restart_p0 = issue_p0 || (valid_q && !handshake_p0 && seq_rf_request);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (restart_p0 || stalled_p0) begin
      wait_q <= restart_p0 ? '0 : wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timed_out_q <= 1'b0;
    end else if (restart_p0 || expire_p0) begin
      timed_out_q <= !restart_p0;
    end
  end

  // Keep the newest request's tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= 1'b0;
    end else if (seq_rf_request) begin
      tag_q <= seq_rf_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q     <= 1'b0;
      timeout_tag_q <= 1'b0;
    end else if (expire_p0 || timeout_q) begin
      timeout_q     <= expire_p0;
      timeout_tag_q <= tag_q;
    end
  end

  // Settle time after every accepted request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
    end else if (handshake_p0 || accept_q) begin
      accept_q <= handshake_p0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (handshake_p0 || settle_q != '0) begin
      settle_q <= handshake_p0 ? cfg.rf_settle : settle_q - 1'b1;
    end
  end

  assign rf_all_settle = settle_q != '0;
  assign rf_all_accept = accept_q;
  assign rf_all_pending = valid_q || pending_q;
  assign rf_seq_timeout = timeout_q;
  assign rf_seq_timeout_tag = timeout_tag_q;

endmodule
