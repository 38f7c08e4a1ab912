// Keystream owner proof

module mnr_sts_owner_formal
  import mnr_pkg::*;
#(
    localparam int PulseWidth = $clog2(STS_PULSES_MAX + 1)
) (
    input logic                  tx_owner_busy,
    input logic                  seq_owner_rx_enable,
    input logic                  sts_owner_valid,
    input logic                  sts_owner_bit,
    input logic [PulseWidth-1:0] sts_owner_pulse,
    input logic                  tx_sts_ready,
    input logic                  rx_sts_ready
);

  logic owner_sts_ready;
  logic sts_tx_valid;
  logic sts_tx_bit;
  logic sts_rx_valid;
  logic sts_rx_bit;
  logic [PulseWidth-1:0] sts_rx_pulse;
  logic generator_transfer;
  logic tx_transfer;
  logic rx_transfer;

  mnr_sts_owner u_owner (
      .tx_owner_busy      (tx_owner_busy),
      .seq_owner_rx_enable(seq_owner_rx_enable),
      .sts_owner_valid    (sts_owner_valid),
      .sts_owner_bit      (sts_owner_bit),
      .sts_owner_pulse    (sts_owner_pulse),
      .owner_sts_ready    (owner_sts_ready),
      .tx_sts_ready       (tx_sts_ready),
      .sts_tx_valid       (sts_tx_valid),
      .sts_tx_bit         (sts_tx_bit),
      .rx_sts_ready       (rx_sts_ready),
      .sts_rx_valid       (sts_rx_valid),
      .sts_rx_bit         (sts_rx_bit),
      .sts_rx_pulse       (sts_rx_pulse)
  );

  // Run one frame at a time
  // The sequencer never runs a transmission and a reception together.
  always_comb begin
    assume (!(tx_owner_busy && seq_owner_rx_enable));
  end

  assign generator_transfer = sts_owner_valid && owner_sts_ready;
  assign tx_transfer = sts_tx_valid && tx_sts_ready;
  assign rx_transfer = sts_rx_valid && rx_sts_ready;

  // Offer the bit to one side only
  always_comb begin
    offer_exclusive : assert (!(sts_tx_valid && sts_rx_valid));
    tx_offer_owned : assert (!sts_tx_valid || tx_owner_busy);
    rx_offer_owned : assert (!sts_rx_valid || seq_owner_rx_enable);
  end

  // Pass every offer to the owner
  always_comb begin
    tx_offer_passed : assert (!(tx_owner_busy && sts_owner_valid) || sts_tx_valid);
    rx_offer_passed : assert (!(seq_owner_rx_enable && sts_owner_valid) || sts_rx_valid);
    tx_bit_passed : assert (sts_tx_bit == sts_owner_bit);
    rx_bit_passed : assert (sts_rx_bit == sts_owner_bit && sts_rx_pulse == sts_owner_pulse);
  end

  // Grant a ready from the owner in the same clock
  always_comb begin
    tx_ready_granted : assert (!(tx_owner_busy && tx_sts_ready) || owner_sts_ready);
    rx_ready_granted : assert (!(seq_owner_rx_enable && rx_sts_ready) || owner_sts_ready);
  end

  // Move each bit to exactly one side
  always_comb begin
    transfer_once : assert (generator_transfer == (tx_transfer ^ rx_transfer));
    transfer_not_both : assert (!(tx_transfer && rx_transfer));
  end

  // Reach a transfer on each side
  always_comb begin
    reach_tx_transfer : cover (tx_transfer);
    reach_rx_transfer : cover (rx_transfer);
  end

endmodule
