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
    input logic                                     find_decide,
    input logic                                     lose_decide,
    input logic                                     adapt_notch_settle_q,
    input logic                                     adapt_notch_restart_q,
    input logic             [NOTCH_PHASE_WIDTH-1:0] adapt_notch_frequency_q
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // A find arrives only while searching, and a window either finds or loses
  angle_in_search :
  assert property (angle_valid && notch_adapt_run_p0 |-> state_q == NOTCH_SEARCH)
  else $error("notch angle arrived while tracking");

  one_decision :
  assert property (!(find_decide && lose_decide))
  else $error("notch window both found and lost a tone");

  // Only a tracking notch settles, and a restart request ends the settling and lasts one clock
  settle_in_track :
  assert property (adapt_notch_settle_q |-> state_q == NOTCH_TRACK)
  else $error("notch settles while searching");

  restart_after_settle :
  assert property (adapt_notch_restart_q |-> $past(adapt_notch_settle_q) && !adapt_notch_settle_q)
  else $error("notch restart request without a settling step before it");

  restart_single :
  assert property (adapt_notch_restart_q |=> !adapt_notch_restart_q)
  else $error("notch restart request longer than one clock");

  // The notch restarts in search
  restart_search :
  assert property (!notch_adapt_run_p0 |=> state_q == NOTCH_SEARCH && adapt_notch_frequency_q == '0)
  else $error("notch did not restart in search");

  // Keep the state of the clock before
  mnr_notch_state_t previous_state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_state_q <= NOTCH_SEARCH;
    end else begin
      previous_state_q <= state_q;
    end
  end

  // Cover a find and a restart request after a find under freeze
  c_found :
  cover property (previous_state_q == NOTCH_SEARCH && state_q == NOTCH_TRACK);

  c_restart_request :
  cover property (adapt_notch_restart_q);

endmodule

bind mnr_rx_notch_adapt mnr_rx_notch_adapt_chk u_notch_adapt_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .notch_adapt_run_p0     (notch_adapt_run_p0),
    .state_q                (state_q),
    .angle_valid            (angle_valid),
    .find_decide            (find_decide),
    .lose_decide            (lose_decide),
    .adapt_notch_settle_q   (adapt_notch_settle_q),
    .adapt_notch_restart_q  (adapt_notch_restart_q),
    .adapt_notch_frequency_q(adapt_notch_frequency_q)
);
