// Frame builder checks

module mnr_tx_builder_chk
  import mnr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sequence_active,
    input logic sequence_configured,
    input logic sequence_ready,
    input logic header_active,
    input logic payload_active,
    input logic header_feed,
    input logic byte_ready,
    input logic slot_take,
    input logic stop_p1
);

  logic checking_q;

  // Gate the checks with a flop so that reset is only used asynchronously
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!checking_q);

  // Ranging sequence
  sequence_only_configured :
  assert property (sequence_active |-> sequence_configured)
  else $error("mnr_tx_builder_chk: sequence sent without a configured length");

  sequence_bit_in_sequence :
  assert property (sequence_ready |-> sequence_active && slot_take)
  else $error("mnr_tx_builder_chk: keystream bit taken outside the sequence");

  // The header check runs during the preamble and must be done first
  header_check_ready :
  assert property (header_active |-> !header_feed)
  else $error("mnr_tx_builder_chk: header reached before its check was done");

  byte_in_payload :
  assert property (byte_ready |-> payload_active && slot_take)
  else $error("mnr_tx_builder_chk: byte requested outside the payload");

  stop_once :
  assert property (stop_p1 |=> !stop_p1)
  else $error("mnr_tx_builder_chk: two stop slots in a row");

endmodule

bind mnr_tx_builder mnr_tx_builder_chk u_mnr_tx_builder_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .sequence_active    (state_q == BUILD_SEQUENCE),
    .sequence_configured(sequence_q),
    .sequence_ready     (builder_sts_ready),
    .header_active      (state_q == BUILD_HEADER),
    .payload_active     (state_q == BUILD_PAYLOAD),
    .header_feed        (header_feed_q),
    .byte_ready         (tx_dma_byte_ready),
    .slot_take          (slot_take),
    .stop_p1            (builder_launch_stop_p1)
);
