// Receive controller checker

module mnr_rx_ctrl_chk
  import mnr_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               frame_start,
    input logic             [FRAME_WIDTH-1:0] eng_ctl_frame,
    input logic             [FRAME_WIDTH-1:0] target_frame_q,
    input mnr_engine_mode_t                   ctl_eng_mode,
    input logic                               ctl_eng_write,
    input logic                               ctl_eng_block_start,
    input logic                               ctl_eng_stream,
    input mnr_rx_event_t                      ctl_seq_event,
    input logic                               candidate_allowed,
    input logic                               delim_ctl_decision,
    input logic                               ctl_delim_enable,
    input logic             [FRAME_WIDTH-1:0] delim_ctl_last_frame,
    input logic                               ctl_acq_accept,
    input logic                               decision_pending,
    input logic                               decision_push,
    input logic                               decision_pop,
    input logic             [            1:0] decision_count_q,
    input logic                               limit_reached
);

  // Engine and controller agree on the frame numbers
  a_frame_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_start && target_frame_q != '0 |-> eng_ctl_frame == target_frame_q);

  // Policy fields fit the mode
  a_stream_in_acquire :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_eng_stream |-> ctl_eng_mode == ENGINE_ACQUIRE && !ctl_eng_write);

  a_block_start_in_acquire :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_eng_block_start |-> ctl_eng_mode == ENGINE_ACQUIRE && !ctl_eng_write);

  a_write_needs_accumulation :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_eng_write |-> ctl_eng_mode inside {ENGINE_ACQUIRE, ENGINE_ESTIMATE});

  // The stop must reach the engine before the frame after the candidate starts
  a_stop_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_delim_enable && delim_ctl_decision && candidate_allowed
      |-> target_frame_q == delim_ctl_last_frame + 1'b1);

  // Accept only a pending decision
  a_accept_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_acq_accept |-> $past(decision_pending));

  // At most two detector decisions are open
  a_decisions_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_push && !decision_pop |-> decision_count_q < 2'd2);

  // At most one event a clock
  a_event_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctl_seq_event));

  // Cover a restart by a forced gain step and a delimiter on the last allowed symbol
  c_gain_step_restart :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_seq_event.agc_restart);

  c_candidate_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) candidate_allowed && limit_reached);

endmodule

bind mnr_rx_ctrl mnr_rx_ctrl_chk u_ctrl_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .frame_start         (frame_start),
    .eng_ctl_frame       (eng_ctl_frame),
    .target_frame_q      (target_frame_q),
    .ctl_eng_mode        (ctl_eng_mode),
    .ctl_eng_write       (ctl_eng_write),
    .ctl_eng_block_start (ctl_eng_block_start),
    .ctl_eng_stream      (ctl_eng_stream),
    .ctl_seq_event       (ctl_seq_event),
    .candidate_allowed   (candidate_allowed),
    .delim_ctl_decision  (delim_ctl_decision),
    .ctl_delim_enable    (ctl_delim_enable),
    .delim_ctl_last_frame(delim_ctl_event.last_frame),
    .ctl_acq_accept      (ctl_acq_accept),
    .decision_pending    (decision_pending),
    .decision_push       (decision_push),
    .decision_pop        (decision_pop),
    .decision_count_q    (decision_count_q),
    .limit_reached       (limit_reached)
);
