// Keystream owner mux

module mnr_sts_owner
  import mnr_pkg::*;
#(
    localparam int PULSE_WIDTH = $clog2(STS_PULSES_MAX + 1)
) (
    input logic tx_owner_busy,
    input logic seq_owner_rx_enable,

    input  logic                   sts_owner_valid,
    input  logic                   sts_owner_bit,
    input  logic [PULSE_WIDTH-1:0] sts_owner_pulse,
    output logic                   owner_sts_ready,

    input  logic tx_sts_ready,
    output logic sts_tx_valid,
    output logic sts_tx_bit,

    input  logic                   rx_sts_ready,
    output logic                   sts_rx_valid,
    output logic                   sts_rx_bit,
    output logic [PULSE_WIDTH-1:0] sts_rx_pulse
);

  logic tx_owns;
  logic rx_owns;

  // Grant the keystream to whichever side is running
  assign tx_owns = tx_owner_busy;
  assign rx_owns = seq_owner_rx_enable;

  assign owner_sts_ready = (tx_owns && tx_sts_ready) || (rx_owns && rx_sts_ready);

  assign sts_tx_valid = tx_owns && sts_owner_valid;
  assign sts_tx_bit = sts_owner_bit;

  assign sts_rx_valid = rx_owns && sts_owner_valid;
  assign sts_rx_bit = sts_owner_bit;
  assign sts_rx_pulse = sts_owner_pulse;

endmodule
