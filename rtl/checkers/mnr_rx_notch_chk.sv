// Notch checker

module mnr_rx_notch_chk
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input mnr_notch_cfg_t                            cfg,
    input logic                                      cond_notch_enable_p0,
    input mnr_notch_iq_t  [           NUM_LANES-1:0] cond_notch_sample_p0,
    input logic           [       NOTCH_LATENCY-1:1] enable_p,
    input mnr_notch_iq_t  [           NUM_LANES-1:0] input_p6,
    input logic signed    [NOTCH_ESTIMATE_WIDTH-1:0] estimate_i_q,
    input logic signed    [NOTCH_ESTIMATE_WIDTH-1:0] estimate_q_q,
    input logic           [           NUM_LANES-1:0] notch_cond_valid_p7,
    input mnr_notch_iq_t  [           NUM_LANES-1:0] notch_cond_sample_p7,
    input logic                                      notch_host_found_q
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Configuration range and stability
  mu_range :
  assert property (cond_notch_enable_p0 && cfg.enable |->
      cfg.mu_shift >= 4'(NOTCH_MU_SHIFT_MIN) && cfg.mu_shift <= 4'(NOTCH_MU_SHIFT_MAX))
  else $error("notch low-pass shift %0d out of range", cfg.mu_shift);

  cfg_stable :
  assert property (cond_notch_enable_p0 || enable_p != '0 |=> $stable(cfg))
  else $error("notch configuration changed while the notch runs");

  // Symmetric input range
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    input_range :
    assert property (cond_notch_enable_p0 |->
        cond_notch_sample_p0[lane].i != -8'sd128 && cond_notch_sample_p0[lane].q != -8'sd128)
    else $error("notch input of lane %0d reaches -128", lane);
  end

  // Idle output
  idle_output :
  assert property (!enable_p[NOTCH_LATENCY-1] |=>
      notch_cond_valid_p7 == '0 && notch_cond_sample_p7 == '0)
  else $error("notch output not idle while disabled");

  // A record taken while the notch searches, tunes or is bypassed leaves it unchanged
  search_passes :
  assert property (cond_notch_enable_p0 && !(cfg.enable && notch_host_found_q) |->
      ##NOTCH_LATENCY notch_cond_sample_p7 == $past(
      cond_notch_sample_p0, NOTCH_LATENCY
  ))
  else $error("notch changed a sample that it took while not tracking");

  // A zero estimate passes the samples unchanged
  zero_passes :
  assert property (enable_p[5] && estimate_i_q == '0 && estimate_q_q == '0 ##1 enable_p[6] |=>
      notch_cond_sample_p7 == $past(
      input_p6
  ))
  else $error("notch changed a sample without an estimate");

endmodule

bind mnr_rx_notch mnr_rx_notch_chk u_notch_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg                 (cfg),
    .cond_notch_enable_p0(cond_notch_enable_p0),
    .cond_notch_sample_p0(cond_notch_sample_p0),
    .enable_p            (enable_p),
    .input_p6            (input_p[6]),
    .estimate_i_q        (estimate_q.i),
    .estimate_q_q        (estimate_q.q),
    .notch_cond_valid_p7 (notch_cond_valid_p7),
    .notch_cond_sample_p7(notch_cond_sample_p7),
    .notch_host_found_q  (notch_host_found_q)
);
