// Notch adaptation checker

module mnr_rx_notch_adapt_chk
  import mnr_rx_notch_pkg::*;
#(
    parameter int COUNT_WIDTH = 12
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         adapt,
    input logic             [NOTCH_FREQUENCY_WIDTH-1:0] start_frequency,
    input logic                                         enable_p15,
    input logic                                         valid_p15,
    input mnr_notch_state_t                             state_q,
    input logic             [    NOTCH_PHASE_WIDTH-1:0] phase_q,
    input logic             [          COUNT_WIDTH-1:0] count_q,
    input logic             [          COUNT_WIDTH-1:0] search_last,
    input logic             [          COUNT_WIDTH-1:0] track_last,
    input logic                                         adapt_host_found_q
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Search and track counts
  search_count_bound :
  assert property (state_q == NOTCH_SEARCH |-> count_q <= search_last)
  else $error("notch search count %0d beyond its length", count_q);

  track_count_bound :
  assert property (state_q == NOTCH_TRACK |-> count_q <= track_last)
  else $error("notch miss count %0d beyond its limit", count_q);

  // Detection only while tracking
  found_in_track :
  assert property (adapt_host_found_q |-> $past(state_q == NOTCH_TRACK))
  else $error("notch reports a tone outside the track state");

  // Frequency restart and hold
  phase_restart :
  assert property (!enable_p15 |=> phase_q == {$past(
      start_frequency
  ), (NOTCH_PHASE_WIDTH - NOTCH_FREQUENCY_WIDTH)'(0)} && count_q == '0)
  else $error("notch frequency not restarted while disabled");

  phase_hold :
  assert property (enable_p15 && !(valid_p15 && adapt) |=> $stable(phase_q) && $stable(state_q))
  else $error("notch frequency moved without a valid record");

endmodule

bind mnr_rx_notch_adapt mnr_rx_notch_adapt_chk u_notch_adapt_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .adapt             (cfg.adapt),
    .start_frequency   (cfg.start_frequency),
    .enable_p15        (enable_p[15]),
    .valid_p15         (valid_p[15]),
    .state_q           (state_q),
    .phase_q           (phase_q),
    .count_q           (count_q),
    .search_last       (search_last),
    .track_last        (track_last),
    .adapt_host_found_q(adapt_host_found_q)
);
