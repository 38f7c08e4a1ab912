// Header demodulator assertions

module mnr_rx_header_chk
  import mnr_pkg::*;
  import mnr_rx_header_pkg::*;
#(
    parameter int FIFO_DEPTH = 4,
    parameter bit PAYLOAD = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_hdr_start,
    input logic ctl_hdr_abort,
    input logic hdr_ctl_busy,
    input logic collecting,
    input logic valid_p3,
    input decoded_t [NUM_LANES-1:0] decoded_p3,
    input logic [BIT_INDEX_WIDTH-1:0] bit_q,
    input logic [$clog2(FIFO_DEPTH+1)-1:0] fill_q,
    input logic push,
    input logic pop,
    input logic overrun,
    input logic [BIT_INDEX_WIDTH-1:0] decided_q,
    input logic hdr_ctl_soft_valid,
    input logic hdr_ctl_done,
    input logic hdr_ctl_crc_ok,
    input logic hdr_ctl_fault,
    input logic hdr_pay_soft_valid,
    input logic hdr_pay_fault,
    input logic decision_valid,
    input logic hdr_trk_valid
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  logic [NUM_LANES-1:0][NUM_LANES-1:0] clash;
  logic [NUM_LANES-1:0] stray;

  // Lanes of one clock that share a tap sum, and lanes two bits ahead
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int m = 0; m < NUM_LANES; m++) begin
        clash[l][m] = (l != m) && decoded_p3[l].counted && decoded_p3[m].counted
            && (decoded_p3[l].weight_index == decoded_p3[m].weight_index);
      end
      stray[l] = decoded_p3[l].counted && (decoded_p3[l].bit_index != bit_q)
          && (decoded_p3[l].bit_index != bit_q + 1'b1);
    end
  end

  // Tap sums
  a_one_lane_per_tap_sum :
  assert property ((collecting && valid_p3) |-> (clash == '0));

  a_lanes_in_current_or_next_bit :
  assert property ((collecting && valid_p3) |-> (stray == '0));

  a_bit_count_in_range :
  assert property (bit_q <= BIT_INDEX_WIDTH'(PAYLOAD ? DEMOD_BITS_MAX : HEADER_BITS));

  // Bit FIFO
  a_fill_in_range :
  assert property (fill_q <= ($clog2(FIFO_DEPTH + 1))'(FIFO_DEPTH));

  a_no_pop_when_empty :
  assert property (pop |-> (fill_q != '0));

  a_overrun_ends_header :
  assert property (overrun |=> (hdr_ctl_fault && hdr_ctl_done) || hdr_pay_fault);

  // The weights are loaded before the header ends and the RAKE needs 17
  // clocks of the 42 that a data period lasts, so a payload period never
  // finds the FIFO full.
  a_payload_never_overruns :
  assert property (!hdr_pay_fault);

  a_push_only_collecting :
  assert property (push |-> collecting);

  // Decisions and result
  a_decisions_in_range :
  assert property (decided_q <= BIT_INDEX_WIDTH'(PAYLOAD ? DEMOD_BITS_MAX : HEADER_BITS));

  a_no_decision_after_header :
  assert property (hdr_ctl_soft_valid |-> (decided_q < BIT_INDEX_WIDTH'(HEADER_BITS)));

  a_payload_after_header :
  assert property (hdr_pay_soft_valid |-> PAYLOAD && (decided_q >= BIT_INDEX_WIDTH'(HEADER_BITS)));

  a_start_only_when_idle :
  assert property (ctl_hdr_start |-> !hdr_ctl_busy);

  a_done_leaves_idle :
  assert property (hdr_ctl_done |-> PAYLOAD || !hdr_ctl_busy);

  a_done_one_clock :
  assert property (hdr_ctl_done |=> !hdr_ctl_done);

  a_fault_reports_bad_crc :
  assert property (hdr_ctl_fault |-> hdr_ctl_done && !hdr_ctl_crc_ok);

  a_busy_from_start :
  assert property (ctl_hdr_start && !ctl_hdr_abort && !hdr_ctl_busy |=> hdr_ctl_busy);

  // Give a tracking record only for a soft value
  a_record_after_soft :
  assert property (hdr_trk_valid |-> $past(decision_valid));

endmodule

bind mnr_rx_header mnr_rx_header_chk #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .PAYLOAD   (PAYLOAD)
) u_mnr_rx_header_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_hdr_start     (ctl_hdr_start),
    .ctl_hdr_abort     (ctl_hdr_abort),
    .hdr_ctl_busy      (hdr_ctl_busy),
    .collecting        (collecting),
    .valid_p3          (valid_p3),
    .decoded_p3        (decoded_p3),
    .bit_q             (bit_q),
    .fill_q            (fill_q),
    .push              (push),
    .pop               (pop),
    .overrun           (overrun),
    .decided_q         (decided_q),
    .hdr_ctl_soft_valid(hdr_ctl_soft_valid),
    .hdr_ctl_done      (hdr_ctl_result.done),
    .hdr_ctl_crc_ok    (hdr_ctl_result.crc_ok),
    .hdr_ctl_fault     (hdr_ctl_fault),
    .hdr_pay_soft_valid(hdr_pay_soft_valid),
    .hdr_pay_fault     (hdr_pay_fault),
    .decision_valid    (decision_valid),
    .hdr_trk_valid     (hdr_trk_ref[0].valid)
);
