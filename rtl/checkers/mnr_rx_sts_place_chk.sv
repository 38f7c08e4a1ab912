// Sequence placement assertions

module mnr_rx_sts_place_chk
  import mnr_pkg::*;
  import mnr_rx_sts_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic ctl_place_abort,
    input logic active_q,
    input logic valid_p1,
    input logic [STS_SLOTS-1:0] slot_present,
    input logic [FRAME_WIDTH-1:0] frame_distance[STS_SLOTS],
    input logic place_sts_ready,
    input logic take,
    input logic [STS_PULSE_COUNT_WIDTH-1:0] sts_place_pulse,
    input logic [STS_PULSE_COUNT_WIDTH-1:0] fetched_q,
    input logic [STS_SLOTS-1:0] bit_missing,
    input sts_slots_t place_acc_slots_p3,
    input logic place_acc_done_p3,
    input logic place_hdr_start,
    input logic header_pending_q
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  logic [STS_SLOTS-1:0] ahead;
  logic bank_clash;

  // Flag a label more than one frame past the followed frame
  always_comb begin
    for (int s = 0; s < STS_SLOTS; s++) begin
      ahead[s] = valid_p1 && slot_present[s] && !frame_distance[s][FRAME_WIDTH-1]
          && (frame_distance[s] > FRAME_WIDTH'(1));
    end
  end

  // Find two present slots on one bank
  always_comb begin
    bank_clash = 1'b0;
    for (int s = 0; s < STS_SLOTS; s++) begin
      for (int other = 0; other < s; other++) begin
        if (place_acc_slots_p3[s].present && place_acc_slots_p3[other].present
            && place_acc_slots_p3[s].tap[STS_BANK_WIDTH-1:0]
            == place_acc_slots_p3[other].tap[STS_BANK_WIDTH-1:0]) begin
          bank_clash = 1'b1;
        end
      end
    end
  end

  // The start comes early enough to follow every frame
  a_no_frame_ahead :
  assert property (active_q |-> ahead == '0);

  // Keystream bits arrive in pulse order and ahead of their samples
  a_bit_in_order :
  assert property (take |-> sts_place_pulse == fetched_q);

  a_bit_ready_for_sample :
  assert property (bit_missing == '0);

  // No request once the receive stops
  a_no_request_at_abort :
  assert property (ctl_place_abort |-> !place_sts_ready);

  // Slots of one clock never share a bank
  a_slots_on_distinct_banks :
  assert property (!bank_clash);

  // One end and one header start per frame
  a_done_one_clock :
  assert property (place_acc_done_p3 |=> !place_acc_done_p3);

  a_header_start_once :
  assert property (place_hdr_start |-> !header_pending_q);

  a_header_start_while_active :
  assert property (place_hdr_start |-> $past(active_q) && !$past(start));

endmodule

bind mnr_rx_sts_place mnr_rx_sts_place_chk u_mnr_rx_sts_place_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .start             (start),
    .ctl_place_abort   (ctl_place_abort),
    .active_q          (active_q),
    .valid_p1          (valid_p1),
    .slot_present      (slot_present),
    .frame_distance    (frame_distance),
    .place_sts_ready   (place_sts_ready),
    .take              (take),
    .sts_place_pulse   (sts_place_pulse),
    .fetched_q         (fetched_q),
    .bit_missing       (bit_missing),
    .place_acc_slots_p3(place_acc_slots_p3),
    .place_acc_done_p3 (place_acc_done_p3),
    .place_hdr_start   (place_hdr_start),
    .header_pending_q  (header_pending_q)
);
