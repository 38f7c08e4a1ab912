// Viterbi add-compare-select assertions

module mnr_rx_viterbi_acs_chk
  import mnr_pkg::*;
  import mnr_rx_viterbi_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  vit_acs_restart,
    input logic                                  vit_acs_step_p0,
    input logic                                  acs_vit_busy,
    input logic                                  run_q,
    input logic        [VIT_BUTTERFLY_WIDTH-1:0] butterfly_q,
    input logic                                  valid_p2,
    input vit_metric_t                           candidate_even_low,
    input vit_metric_t                           candidate_odd_low,
    input vit_metric_t                           candidate_even_high,
    input vit_metric_t                           candidate_odd_high,
    input logic                                  valid_p4,
    input logic                                  first_p4,
    input vit_metric_t                           pair_metric_p4,
    input vit_metric_t                           best_metric_q,
    input logic                                  acs_vit_word_valid,
    input logic                                  acs_vit_best_valid
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Distance of two metrics modulo 2^12
  function automatic int spread(vit_metric_t left, vit_metric_t right);
    logic signed [VIT_METRIC_WIDTH-1:0] difference;
    difference = $signed(left - right);
    return (difference < 0) ? -int'(difference) : int'(difference);
  endfunction

  // Check the step handshake
  a_step_when_idle :
  assert property (vit_acs_step_p0 |-> (!acs_vit_busy || vit_acs_restart));

  a_butterflies_in_order :
  assert property ((run_q && $past(
      run_q
  ) && !$past(
      vit_acs_restart
  ) && !$past(
      vit_acs_step_p0
  )) |-> (butterfly_q == $past(
      butterfly_q
  ) + 1'b1));

  a_best_follows_word :
  assert property (acs_vit_best_valid |-> $past(acs_vit_word_valid, 2));

  // Keep metrics within half the modulo range
  a_candidates_within_spread :
  assert property (valid_p2 |-> ((spread(
      candidate_even_low, candidate_odd_low
  ) <= VIT_METRIC_SPREAD_MAX) && (spread(
      candidate_even_high, candidate_odd_high
  ) <= VIT_METRIC_SPREAD_MAX)));

  a_best_within_spread :
  assert property ((valid_p4 && !first_p4) |-> (spread(
      pair_metric_p4, best_metric_q
  ) <= VIT_METRIC_SPREAD_MAX));

endmodule

bind mnr_rx_viterbi_acs mnr_rx_viterbi_acs_chk u_mnr_rx_viterbi_acs_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .vit_acs_restart    (vit_acs_restart),
    .vit_acs_step_p0    (vit_acs_step_p0),
    .acs_vit_busy       (acs_vit_busy),
    .run_q              (run_q),
    .butterfly_q        (butterfly_q),
    .valid_p2           (valid_p2),
    .candidate_even_low (candidate_p2[0][0]),
    .candidate_odd_low  (candidate_p2[0][1]),
    .candidate_even_high(candidate_p2[1][0]),
    .candidate_odd_high (candidate_p2[1][1]),
    .valid_p4           (valid_p4),
    .first_p4           (first_p4),
    .pair_metric_p4     (pair_metric_p4),
    .best_metric_q      (best_metric_q),
    .acs_vit_word_valid (acs_vit_word_valid),
    .acs_vit_best_valid (acs_vit_best_valid)
);
