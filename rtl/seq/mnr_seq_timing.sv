// Sequencer deadlines and launch

module mnr_seq_timing
  import mnr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only TX_DELAYED and the launch time are read here.
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic [TIME_WIDTH-1:0] time_now,

    // Sequencer decisions of the current clock
    input logic                  seq_timing_load,
    input logic [TIME_WIDTH-1:0] seq_timing_load_base,
    input logic [TIME_WIDTH-1:0] seq_timing_load_span,
    input logic                  seq_timing_start_tx,
    input logic                  seq_timing_dispatch_tx,
    input logic                  seq_timing_enable_rx,
    input logic                  seq_timing_listening,
    input logic [TIME_WIDTH-1:0] seq_timing_window_span,
    input logic                  rx_timing_window_closed,
    input logic [TIME_WIDTH-1:0] round_timing_launch,
    input logic                  round_timing_late,

    // Deadline, window and launch
    output logic                  timing_seq_deadline_hit,
    output logic                  timing_seq_window_open,
    output logic                  timing_seq_window_closed,
    output logic [TIME_WIDTH-1:0] timing_seq_window_end,
    output logic [TIME_WIDTH-1:0] timing_seq_launch,
    output logic                  timing_seq_arm_pending,
    output logic                  timing_seq_tx_late
);

  localparam int TX_LATE_CLOCKS = TX_LEAD_CLOCKS + TX_ARM_CLOCKS;
  localparam int LOOKAHEAD_CLOCKS = 2;
  localparam int IMMEDIATE_CLOCKS = TX_LEAD_CLOCKS + TX_ARM_CLOCKS;

  localparam logic [TIME_WIDTH-1:0] IMMEDIATE_UNITS = TIME_WIDTH'(UNITS_PER_CLOCK * IMMEDIATE_CLOCKS);
  localparam logic signed [TIME_WIDTH-1:0] TX_LATE_UNITS =
      TIME_WIDTH'(UNITS_PER_CLOCK * TX_LATE_CLOCKS);
  localparam logic signed [TIME_WIDTH-1:0] LOOKAHEAD_UNITS =
      TIME_WIDTH'(UNITS_PER_CLOCK * LOOKAHEAD_CLOCKS);

  logic        [TIME_WIDTH-1:0] launch_q;
  logic        [TIME_WIDTH-1:0] deadline_base_q;
  logic signed [TIME_WIDTH-1:0] deadline_limit_q;
  logic        [TIME_WIDTH-1:0] window_end_q;
  logic                         deadline_loaded_q;
  logic                         deadline_near_q;
  logic                         window_open_q;
  logic                         window_closed_q;
  logic                         arm_pending_q;
  logic                         tx_late_p0;
  logic                         tx_late_q;

  // Deadline seen two clocks ahead, so the exit lands on the clock that reaches it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_near_q <= 1'b0;
    end else begin
      deadline_near_q <= time_diff(time_now, deadline_base_q) >= deadline_limit_q;
    end
  end

  // The first compare after a load still saw the old deadline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_loaded_q <= 1'b0;
    end else if (seq_timing_load || deadline_loaded_q) begin
      deadline_loaded_q <= seq_timing_load;
    end
  end

  assign timing_seq_deadline_hit = deadline_near_q && !deadline_loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open_q <= 1'b0;
    end else begin
      window_open_q <= !window_closed_q && time_diff(time_now, window_end_q) < 0;
    end
  end

  // Late rule of the launch, on the arming difference of the command clock
  assign tx_late_p0 = cfg.tx_delayed && time_diff(
      {cfg.tx_time[TIME_WIDTH-1:UNIT_FRACTION_WIDTH], UNIT_FRACTION_WIDTH'(0)}, time_now
  ) < TX_LATE_UNITS;

  // Launch time, sample aligned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_q <= '0;
    end else if (seq_timing_start_tx) begin
      if (seq_timing_dispatch_tx) begin
        launch_q <= round_timing_launch;
      end else if (cfg.tx_delayed) begin
        launch_q <= {cfg.tx_time[TIME_WIDTH-1:UNIT_FRACTION_WIDTH], UNIT_FRACTION_WIDTH'(0)};
      end else begin
        launch_q <= time_now + IMMEDIATE_UNITS;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_pending_q <= 1'b0;
    end else if (seq_timing_start_tx || arm_pending_q) begin
      arm_pending_q <= seq_timing_start_tx;
    end
  end

  // A late request is never armed, so a launch 2^39 units ahead cannot wait for the wrap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_late_q <= 1'b0;
    end else if (seq_timing_start_tx) begin
      tx_late_q <= seq_timing_dispatch_tx ? round_timing_late : tx_late_p0;
    end
  end

  // Deadline of the current state, kept as base and span so that a launch
  // nearly 2^39 units ahead plus its slack never wraps the signed compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_base_q  <= '0;
      deadline_limit_q <= '0;
    end else if (seq_timing_load) begin
      deadline_base_q  <= seq_timing_load_base;
      deadline_limit_q <= $signed(seq_timing_load_span) - LOOKAHEAD_UNITS;
    end
  end

  // Receive window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_end_q <= '0;
    end else if (seq_timing_enable_rx) begin
      window_end_q <= time_now + seq_timing_window_span;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_closed_q <= 1'b0;
    end else if (seq_timing_enable_rx || rx_timing_window_closed) begin
      window_closed_q <= !seq_timing_enable_rx && seq_timing_listening;
    end
  end

  assign timing_seq_window_open = window_open_q;
  assign timing_seq_window_closed = window_closed_q;
  assign timing_seq_window_end = window_end_q;
  assign timing_seq_launch = launch_q;
  assign timing_seq_arm_pending = arm_pending_q;
  assign timing_seq_tx_late = tx_late_q;

endmodule
