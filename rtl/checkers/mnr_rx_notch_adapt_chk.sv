// Notch adaptation checker

module mnr_rx_notch_adapt_chk
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     notch_adapt_run_p0,
    input mnr_notch_state_t                         state_q,
    input logic                                     angle_valid,
    input logic                                     find_p7,
    input logic                                     lose_p7,
    input logic             [NOTCH_PHASE_WIDTH-1:0] adapt_notch_frequency_q,
    input logic             [NOTCH_PHASE_WIDTH-1:0] adapt_notch_frequency_triple_q
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // The phase advance per clock is always three times the frequency
  triple_frequency :
  assert property (adapt_notch_frequency_triple_q == adapt_notch_frequency_q * 3)
  else $error("notch phase advance differs from three times the frequency");

  // A find arrives only while searching, and a window either finds or loses
  angle_in_search :
  assert property (angle_valid && notch_adapt_run_p0 |-> state_q == NOTCH_SEARCH)
  else $error("notch angle arrived while tracking");

  one_decision :
  assert property (!(find_p7 && lose_p7))
  else $error("notch window both found and lost a tone");

  // The notch restarts in search
  restart_search :
  assert property (!notch_adapt_run_p0 |=> state_q == NOTCH_SEARCH && adapt_notch_frequency_q == '0)
  else $error("notch did not restart in search");

endmodule

bind mnr_rx_notch_adapt mnr_rx_notch_adapt_chk u_notch_adapt_chk (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .notch_adapt_run_p0            (notch_adapt_run_p0),
    .state_q                       (state_q),
    .angle_valid                   (angle_valid),
    .find_p7                       (find_p7),
    .lose_p7                       (lose_p7),
    .adapt_notch_frequency_q       (adapt_notch_frequency_q),
    .adapt_notch_frequency_triple_q(adapt_notch_frequency_triple_q)
);
