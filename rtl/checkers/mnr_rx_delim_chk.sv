// Delimiter detector checker

module mnr_rx_delim_chk
  import mnr_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input mnr_ref_taps_t [           NUM_ANTENNAS-1:0] eng_delim_ref,
    input logic                                        record_accept,
    input logic                                        delim_ctl_decision,
    input logic                                        delim_ctl_candidate,
    input logic                                        delim_ctl_confirm,
    input logic                                        delim_ctl_reject,
    input logic                                        pending_q,
    input logic          [$clog2(DELIM_SYMBOLS+1)-1:0] count_q,
    input logic          [                        3:0] step_q,
    input logic          [                        3:0] window_step_q
);

  // Records must be further apart than the decision pipeline
  localparam int PIPELINE_CLOCKS = 12;
  localparam int STEP_ENTER = 9;
  localparam int STEP_REPORT = 12;

  logic [$clog2(PIPELINE_CLOCKS+1)-1:0] since_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_record_q <= '1;
    end else if (record_accept) begin
      since_record_q <= '0;
    end else if (since_record_q != '1) begin
      since_record_q <= since_record_q + 1'b1;
    end
  end

  a_record_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_accept |-> int'(since_record_q) >= PIPELINE_CLOCKS - 1);

  // A record finds the step sequencer free
  a_sequencer_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_accept |-> step_q == '0 || int'(step_q) == STEP_REPORT);

  // The older window sums are ready before the next decision enters
  a_window_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(step_q) == STEP_ENTER |-> window_step_q == '0);

  // Engines report in lockstep
  for (genvar antenna = 1; antenna < NUM_ANTENNAS; antenna++) begin : g_lockstep
    a_record_lockstep :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_delim_ref[antenna].valid == eng_delim_ref[0].valid &&
        (!eng_delim_ref[0].valid || eng_delim_ref[antenna].frame == eng_delim_ref[0].frame));
  end

  // Events belong to a decision
  a_event_with_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      delim_ctl_candidate || delim_ctl_confirm || delim_ctl_reject
      |-> delim_ctl_decision);

  a_confirm_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      delim_ctl_confirm |-> !delim_ctl_candidate && !delim_ctl_reject);

  // A candidate needs a full window
  a_pending_full_window :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q |-> count_q == ($clog2(
      DELIM_SYMBOLS + 1
  ))'(DELIM_SYMBOLS));

  // A candidate holds until its next decision
  a_confirm_needs_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      delim_ctl_confirm || delim_ctl_reject |-> $past(
      pending_q, 3
  ));

  // Cover a candidate that the confirmation window rejects
  c_candidate_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) delim_ctl_reject);

endmodule

bind mnr_rx_delim mnr_rx_delim_chk u_delim_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .eng_delim_ref      (eng_delim_ref),
    .record_accept      (record_accept),
    .delim_ctl_decision (delim_ctl_decision),
    .delim_ctl_candidate(delim_ctl_event.candidate),
    .delim_ctl_confirm  (delim_ctl_event.confirm),
    .delim_ctl_reject   (delim_ctl_event.reject),
    .pending_q          (pending_q),
    .count_q            (count_q),
    .step_q             (step_q),
    .window_step_q      (window_step_q)
);
