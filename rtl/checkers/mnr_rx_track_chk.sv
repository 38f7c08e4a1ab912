// Tracking loop checker

module mnr_rx_track_chk
  import mnr_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ctl_trk_enable,
    input logic             [ 2:0] state_q,
    input logic                    accept,
    input logic                    accept_preamble,
    input logic                    accept_sequence,
    input logic                    accept_data,
    input logic                    restart,
    input logic                    phase_estimate,
    input logic             [ 5:0] count_q,
    input logic                    commit,
    input logic                    sequence_q,
    input logic                    data_q,
    input logic                    last_q,
    input logic                    hold_load,
    input logic                    lock_lost,
    input logic             [ 6:0] lock_history_q,
    input logic                    wrap_up,
    input logic                    wrap_down,
    input logic signed      [ 2:0] wrap_count_q,
    input logic                    carrier_load_q,
    input logic                    clock_load_q,
    input logic             [31:0] carrier_rate_q,
    input logic             [31:0] clock_rate_q,
    input logic             [31:0] carrier_integral_q,
    input logic             [31:0] clock_integral_q,
    input logic             [31:0] carrier_aid_q,
    input logic                    divide_start,
    input logic                    divide_busy,
    input logic                    final_pending_q,
    input logic                    final_running_q,
    // Only the confirmation is watched.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_delim_event_t        delim_trk_event,
    // verilator lint_on UNUSEDSIGNAL
    input logic signed      [15:0] track_fp_correction
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  localparam logic [2:0] STATE_OFF = 3'd0;
  localparam logic [2:0] STATE_RUN = 3'd1;
  localparam logic [2:0] STATE_HOLD = 3'd2;
  localparam logic [2:0] STATE_SEQUENCE = 3'd3;
  localparam logic [2:0] STATE_DATA = 3'd4;
  localparam int CORRECTION_CLOCKS = 40;

  // Name the legal states
  a_state_known :
  assert property (state_q inside {STATE_OFF, STATE_RUN, STATE_HOLD, STATE_SEQUENCE, STATE_DATA});

  // Take one update at a time
  a_accept_idle :
  assert property (accept |-> count_q == '0 && !divide_busy);

  // Finish every update before the next record arrives
  a_update_before_record :
  assert property ((accept_preamble || accept_sequence || accept_data) && !restart |-> count_q == '0);

  // Keep H still while the detectors read it
  a_estimate_steady :
  assert property (phase_estimate |-> !(count_q inside {[1 : 20]}) &&
                   !(accept && (accept_sequence || accept_data)));

  a_divide_idle :
  assert property (divide_start |-> !divide_busy);

  // Commit only in the state that took the record
  a_commit_state :
  assert property (commit |-> state_q == (data_q ? STATE_DATA :
                                          sequence_q ? STATE_SEQUENCE : STATE_RUN));

  a_no_commit_held :
  assert property (state_q inside {STATE_OFF, STATE_HOLD} |-> !commit);

  a_one_kind :
  assert property (!(sequence_q && data_q));

  // Load the integrators alone after the last sequence block
  a_last_block_sequence :
  assert property (last_q |-> sequence_q);

  a_last_block_integrators :
  assert property (commit && last_q && !lock_lost |=> carrier_load_q && clock_load_q &&
                   carrier_rate_q == carrier_integral_q &&
                   clock_rate_q == carrier_aid_q + clock_integral_q);

  // Lose the lock only while tracking, and load nothing for it
  a_lock_lost_tracking :
  assert property (lock_lost |-> state_q inside {STATE_RUN, STATE_SEQUENCE, STATE_DATA});

  a_lock_lost_quiet :
  assert property (lock_lost |=> state_q == STATE_OFF && !carrier_load_q && !clock_load_q);

  // Lose the lock in the data only on a wrap, and keep the two histories apart
  a_data_loss_on_wrap :
  assert property (lock_lost && data_q |-> wrap_up || wrap_down);

  a_wrap_count_range :
  assert property (state_q == STATE_DATA |-> wrap_count_q >= -3'sd1 && wrap_count_q <= 3'sd1);

  a_window_without_data :
  assert property (commit && data_q |=> $stable(lock_history_q));

  a_wraps_only_data :
  assert property (commit && !data_q |=> $stable(wrap_count_q));

  // Hold on the integrators
  a_hold_integrators :
  assert property (hold_load |=> carrier_load_q && clock_load_q && carrier_rate_q == $past(
      carrier_integral_q
  ) && clock_rate_q == $past(
      carrier_aid_q + clock_integral_q
  ));

  a_hold_after_candidate :
  assert property (hold_load |=> state_q == STATE_HOLD);

  // Load only after a hold or a commit
  a_load_cause :
  assert property (carrier_load_q |-> $past(hold_load || commit));

  // Stay quiet while the receiver is off
  a_off_quiet :
  assert property (!ctl_trk_enable |=> state_q == STATE_OFF && count_q == '0);

  // Finish the correction within its bound
  int correction_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      correction_age <= 0;
    end else if (delim_trk_event.confirm) begin
      correction_age <= 1;
    end else if (final_pending_q || final_running_q) begin
      correction_age <= correction_age + 1;
    end else begin
      correction_age <= 0;
    end
  end

  a_correction_in_time :
  assert property (correction_age <= CORRECTION_CLOCKS);

  a_correction_range :
  assert property (track_fp_correction >= -16'sd20480 && track_fp_correction <= 16'sd20480);

endmodule

bind mnr_rx_track mnr_rx_track_chk u_mnr_rx_track_chk (
    .*,
    .state_q(state_q)
);
