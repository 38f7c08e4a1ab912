// Conditioning checker

module mnr_rx_cond_chk
  import mnr_pkg::*;
#(
    parameter int DC_WIDTH = 24,
    parameter int HOLD_WIDTH = 8,
    parameter int WINDOW_WIDTH = 15
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           dc_enable,
    input logic        [             7:0] blank_hold,
    input logic        [             3:0] agc_window,
    input logic                           enable_p2,
    input logic                           enable_p6,
    input mnr_lanes_t                     cond_derot_lanes_p19,
    input logic signed [    DC_WIDTH-1:0] dc_estimate_i_q,
    input logic signed [    DC_WIDTH-1:0] dc_estimate_q_q,
    input logic        [  HOLD_WIDTH-1:0] hold_q,
    input logic        [WINDOW_WIDTH-1:0] window_count_q,
    input logic        [WINDOW_WIDTH-1:0] window_mask,
    input logic                           cond_agc_window_done_q
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Symmetric output range
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    sample_range :
    assert property (cond_derot_lanes_p19.sample[lane].i != -8'sd128 &&
                     cond_derot_lanes_p19.sample[lane].q != -8'sd128)
    else $error("conditioned sample of lane %0d reaches -128", lane);
  end

  // Idle values
  dc_idle :
  assert property (!enable_p2 || !dc_enable |=> dc_estimate_i_q == '0 && dc_estimate_q_q == '0)
  else $error("DC estimate not zero while DC removal is off");

  // Hold count and statistics window
  hold_bound :
  assert property (hold_q <= blank_hold)
  else $error("blanking hold count %0d above BLANK_HOLD", hold_q);

  window_bound :
  assert property (enable_p6 && $stable(window_mask) |-> window_count_q <= window_mask)
  else $error("statistics window count %0d beyond its window", window_count_q);

  window_pulse :
  assert property (cond_agc_window_done_q && agc_window != '0 |=> !cond_agc_window_done_q)
  else $error("statistics done held for two clocks");

endmodule

bind mnr_rx_cond mnr_rx_cond_chk u_mnr_rx_cond_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .dc_enable             (cfg.dc_enable),
    .blank_hold            (cfg.blank_hold),
    .agc_window            (cfg.agc_window),
    .enable_p2             (enable_p2),
    .enable_p6             (enable_p6),
    .cond_derot_lanes_p19  (cond_derot_lanes_p19),
    .dc_estimate_i_q       (dc_estimate_i_q),
    .dc_estimate_q_q       (dc_estimate_q_q),
    .hold_q                (hold_q),
    .window_count_q        (window_count_q),
    .window_mask           (window_mask),
    .cond_agc_window_done_q(cond_agc_window_done_q)
);
