// Notch adaptation checker

module mnr_rx_notch_adapt_chk
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     notch_adapt_run_p0,
    input logic                                     search_adapt_find_q,
    input mnr_notch_state_t                         state_q,
    input logic                                     find,
    input logic                                     track_load,
    input logic                                     scaled_valid_q,
    input logic                                     lose_decide,
    input logic signed      [                 27:0] lag_i_q,
    input logic signed      [                 27:0] lag_q_q,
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

  // The search serves only a searching notch
  find_in_search :
  assert property (search_adapt_find_q && notch_adapt_run_p0 |-> state_q == NOTCH_SEARCH)
  else $error("notch search reported a tone to a notch that does not search");

  // Count the clocks of the present state
  localparam int TUNE_CLOCKS = NOTCH_TUNE_RECORDS;
  localparam int TRACK_CLOCKS_MIN = 2 ** NOTCH_WINDOW_LOG2 - 1 + NOTCH_LOSE_RECORDS;
  localparam int DWELL_WIDTH = $clog2(TRACK_CLOCKS_MIN + 1);

  mnr_notch_state_t state_before_q;
  logic [DWELL_WIDTH-1:0] dwell_q;
  logic run_before_q, find_before_q, state_changes;

  assign state_changes = state_q != state_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_before_q <= NOTCH_SEARCH;
      dwell_q        <= '0;
      run_before_q   <= 1'b0;
      find_before_q  <= 1'b0;
    end else begin
      state_before_q <= state_q;
      run_before_q   <= notch_adapt_run_p0;
      find_before_q  <= search_adapt_find_q;
      if (state_changes) begin
        dwell_q <= DWELL_WIDTH'(1);
      end else if (dwell_q != DWELL_WIDTH'(TRACK_CLOCKS_MIN)) begin
        dwell_q <= dwell_q + 1'b1;
      end
    end
  end

  // A running notch tunes only after a find, tunes for NOTCH_TUNE_RECORDS clocks and then tracks,
  // and searches again only after a closed tracking window and the lose delay
  search_to_tune :
  assert property (run_before_q && state_changes && state_before_q == NOTCH_SEARCH |->
      state_q == NOTCH_TUNE && find_before_q)
  else $error("notch left search without a find");

  tune_to_track :
  assert property (run_before_q && state_before_q == NOTCH_TUNE &&
      (state_changes || dwell_q == DWELL_WIDTH'(TUNE_CLOCKS)) |->
      state_q == NOTCH_TRACK && dwell_q == DWELL_WIDTH'(TUNE_CLOCKS))
  else $error("notch tuned for %0d clocks and went to state %0d", dwell_q, state_q);

  track_to_search :
  assert property (run_before_q && state_changes && state_before_q == NOTCH_TRACK |->
      state_q == NOTCH_SEARCH && dwell_q == DWELL_WIDTH'(TRACK_CLOCKS_MIN))
  else $error("notch lost its tone after %0d clocks of tracking", dwell_q);

  // The tuned frequency is ready before the notch starts to track
  logic angle_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_seen_q <= 1'b0;
    end else if (find || !notch_adapt_run_p0) begin
      angle_seen_q <= 1'b0;
    end else if (scaled_valid_q && state_q == NOTCH_TUNE) begin
      angle_seen_q <= 1'b1;
    end
  end

  tuned_in_time :
  assert property (track_load |-> angle_seen_q)
  else $error("notch started to track before its tuning angle arrived");

  // The lag sum of the tuning stays inside +/-2^27
  lag_bound :
  assert property (state_q == NOTCH_TUNE |-> lag_i_q[27] == lag_i_q[26] && lag_q_q[27] == lag_q_q[26])
  else $error("notch tuning lag sum %0d,%0d out of range", lag_i_q, lag_q_q);

  // Only a tracking notch settles, and a restart request ends the settling and lasts one clock
  settle_in_track :
  assert property (adapt_notch_settle_q |-> state_q == NOTCH_TRACK)
  else $error("notch settles while it does not track");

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

  // Cover a find, a track, a loss and a restart request after a find under freeze
  c_tune :
  cover property (find);

  c_track :
  cover property (track_load);

  c_lose :
  cover property (lose_decide);

  c_restart_request :
  cover property (adapt_notch_restart_q);

endmodule

bind mnr_rx_notch_adapt mnr_rx_notch_adapt_chk u_notch_adapt_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .notch_adapt_run_p0     (notch_adapt_run_p0),
    .search_adapt_find_q    (search_adapt_find_q),
    .state_q                (state_q),
    .find                   (find),
    .track_load             (track_load),
    .scaled_valid_q         (scaled_valid_q),
    .lose_decide            (lose_decide),
    .lag_i_q                (lag_i_q),
    .lag_q_q                (lag_q_q),
    .adapt_notch_settle_q   (adapt_notch_settle_q),
    .adapt_notch_restart_q  (adapt_notch_restart_q),
    .adapt_notch_frequency_q(adapt_notch_frequency_q)
);
