// Notch checker

module mnr_rx_notch_chk
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input mnr_notch_cfg_t                          cfg,
    input logic                                    cond_notch_enable_p0,
    input logic                [NOTCH_LATENCY-1:1] enable_p,
    input logic                [    NUM_LANES-1:0] valid_p9,
    input mnr_notch_iq_t       [    NUM_LANES-1:0] input_p9,
    input logic                [    NUM_LANES-1:0] notch_cond_valid_p10,
    input mnr_notch_iq_t       [    NUM_LANES-1:0] notch_cond_sample_p10,
    input mnr_notch_iq_t                           input_tail_q,
    input mnr_notch_state_iq_t [    NUM_LANES-1:1] zeroed_tail_q,
    input mnr_notch_state_iq_t [    NUM_LANES-1:0] triple_tail_q,
    input mnr_notch_sum_iq_t   [    NUM_LANES-1:0] recursion_q
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Configuration ranges and stability
  pole_shift_range :
  assert property (cond_notch_enable_p0 |->
      cfg.pole_shift >= 4'(NOTCH_POLE_SHIFT_MIN) && cfg.pole_shift <= 4'(NOTCH_POLE_SHIFT_MAX) &&
      cfg.search_pole_shift >= 4'(NOTCH_SEARCH_POLE_SHIFT_MIN) &&
      cfg.search_pole_shift <= 4'(NOTCH_POLE_SHIFT_MAX))
  else
    $error(
        "notch pole shift %0d or search pole shift %0d out of range",
        cfg.pole_shift,
        cfg.search_pole_shift
    );

  search_range :
  assert property (cond_notch_enable_p0 |->
      cfg.search_log2 >= 4'(NOTCH_SEARCH_LOG2_MIN) && cfg.search_log2 <= 4'(NOTCH_SEARCH_LOG2_MAX) &&
      cfg.power_shift <= 4'(NOTCH_POWER_SHIFT_MAX))
  else
    $error(
        "notch search length %0d or power shift %0d out of range", cfg.search_log2, cfg.power_shift
    );

  cfg_stable :
  assert property (cond_notch_enable_p0 || enable_p != '0 |=> $stable(cfg))
  else $error("notch configuration changed while the notch runs");

  // Idle output, valid bits and bypass
  idle_output :
  assert property (!enable_p[NOTCH_LATENCY-1] |=>
      notch_cond_valid_p10 == '0 && notch_cond_sample_p10 == '0)
  else $error("notch output not idle while disabled");

  valid_latency :
  assert property (enable_p[NOTCH_LATENCY-1] |=> notch_cond_valid_p10 == $past(valid_p9))
  else $error("notch valid bits out of step with the input");

  bypass_copy :
  assert property (enable_p[NOTCH_LATENCY-1] && cfg.bypass |=> notch_cond_sample_p10 == $past(
      input_p9
  ))
  else $error("bypassed notch output differs from its input");

  // Histories start from zero after a disabled clock
  input_history :
  assert property (!enable_p[1] |=> input_tail_q == '0)
  else $error("notch input history not cleared");

  zeroed_history :
  assert property (!enable_p[3] |=> zeroed_tail_q == '0)
  else $error("notch zero-stage history not cleared");

  triple_history :
  assert property (!enable_p[6] |=> triple_tail_q == '0)
  else $error("notch look-ahead history not cleared");

  recursion_history :
  assert property (!enable_p[8] |=> recursion_q == '0)
  else $error("notch recursion state not cleared");

endmodule

bind mnr_rx_notch mnr_rx_notch_chk u_notch_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg                  (cfg),
    .cond_notch_enable_p0 (cond_notch_enable_p0),
    .enable_p             (enable_p),
    .valid_p9             (valid_p[9]),
    .input_p9             (input_p[9]),
    .notch_cond_valid_p10 (notch_cond_valid_p10),
    .notch_cond_sample_p10(notch_cond_sample_p10),
    .input_tail_q         (input_tail_q),
    .zeroed_tail_q        (zeroed_tail_q),
    .triple_tail_q        (triple_tail_q),
    .recursion_q          (recursion_q)
);
