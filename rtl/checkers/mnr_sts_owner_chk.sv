// Keystream owner checks

module mnr_sts_owner_chk
  import mnr_pkg::*;
#(
    localparam int PULSE_WIDTH = $clog2(STS_PULSES_MAX + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   seq_sts_capture,
    input logic                   seq_sts_abort,
    input logic                   seq_tx_arm,
    input logic                   seq_rx_enable,
    input logic                   seq_rx_start,
    input logic                   tx_owns,
    input logic                   rx_owns,
    input logic                   tx_sts_ready,
    input logic                   rx_sts_ready,
    input logic                   sts_owner_valid,
    input logic                   sts_owner_bit,
    input logic [PULSE_WIDTH-1:0] sts_owner_pulse,
    input logic                   owner_sts_ready,
    input logic                   sts_tx_valid,
    input logic                   sts_tx_bit,
    input logic                   sts_rx_valid,
    input logic                   sts_rx_bit,
    input logic [PULSE_WIDTH-1:0] sts_rx_pulse,
    input logic                   tx_seq_done,
    input logic                   launch_draining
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

  // One owner at a time
  owners_exclusive :
  assert property (!(tx_owns && rx_owns))
  else $error("mnr_sts_owner_chk: transmitter and receiver own the keystream together");

  tx_ready_owned :
  assert property (tx_sts_ready |-> tx_owns)
  else $error("mnr_sts_owner_chk: transmitter takes a bit it does not own");

  rx_ready_owned :
  assert property (rx_sts_ready |-> rx_owns)
  else $error("mnr_sts_owner_chk: receiver takes a bit it does not own");

  // Offer the bit to one side only
  offer_exclusive :
  assert property (!(sts_tx_valid && sts_rx_valid))
  else $error("mnr_sts_owner_chk: bit offered to both sides");

  tx_offer_owned :
  assert property (sts_tx_valid |-> tx_owns)
  else $error("mnr_sts_owner_chk: bit offered to a transmitter that does not own the port");

  rx_offer_owned :
  assert property (sts_rx_valid |-> rx_owns)
  else $error("mnr_sts_owner_chk: bit offered to a receiver that does not own the port");

  // Pass every offer to the owner
  tx_offer_passed :
  assert property (tx_owns && sts_owner_valid |-> sts_tx_valid)
  else $error("mnr_sts_owner_chk: offer withheld from the transmitter");

  rx_offer_passed :
  assert property (rx_owns && sts_owner_valid |-> sts_rx_valid)
  else $error("mnr_sts_owner_chk: offer withheld from the receiver");

  tx_bit_passed :
  assert property (sts_tx_bit == sts_owner_bit)
  else $error("mnr_sts_owner_chk: transmitter bit differs from the generator");

  rx_bit_passed :
  assert property (sts_rx_bit == sts_owner_bit && sts_rx_pulse == sts_owner_pulse)
  else $error("mnr_sts_owner_chk: receiver bit or pulse differs from the generator");

  // Grant a ready from the owner in the same clock
  tx_ready_granted :
  assert property (tx_owns && tx_sts_ready |-> owner_sts_ready)
  else $error("mnr_sts_owner_chk: transmitter ready not passed to the generator");

  rx_ready_granted :
  assert property (rx_owns && rx_sts_ready |-> owner_sts_ready)
  else $error("mnr_sts_owner_chk: receiver ready not passed to the generator");

  // Move each bit to exactly one side
  transfer_once :
  assert property ((sts_owner_valid && owner_sts_ready) ==
                   ((sts_tx_valid && tx_sts_ready) != (sts_rx_valid && rx_sts_ready)))
  else $error("mnr_sts_owner_chk: generator transfer without exactly one taker");

  transfer_not_both :
  assert property (!(sts_tx_valid && tx_sts_ready && sts_rx_valid && rx_sts_ready))
  else $error("mnr_sts_owner_chk: one bit taken by both sides");

  // Follow the side and the pulses of the frame in the generator
  logic tx_transfer;
  logic rx_transfer;
  logic captured_q;
  logic frame_rx_q;
  logic [PULSE_WIDTH-1:0] taken_q;

  assign tx_transfer = sts_tx_valid && tx_sts_ready;
  assign rx_transfer = sts_rx_valid && rx_sts_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captured_q <= 1'b0;
      frame_rx_q <= 1'b0;
      taken_q <= '0;
    end else if (seq_sts_capture) begin
      captured_q <= 1'b1;
      frame_rx_q <= !seq_tx_arm;
      taken_q <= '0;
    end else if (seq_sts_abort) begin
      taken_q <= '0;
    end else if (tx_transfer || rx_transfer) begin
      taken_q <= taken_q + 1'b1;
    end
  end

  // Give each frame's bits to its own side, in order from pulse zero
  tx_frame_owned :
  assert property (tx_transfer |-> captured_q && !frame_rx_q)
  else $error("mnr_sts_owner_chk: transmitter takes a bit of a receive frame");

  rx_frame_owned :
  assert property (rx_transfer |-> captured_q && frame_rx_q)
  else $error("mnr_sts_owner_chk: receiver takes a bit of a transmit frame");

  pulses_tied :
  assert property (sts_owner_pulse == taken_q)
  else $error("mnr_sts_owner_chk: pulse %0d offered after %0d taken", sts_owner_pulse, taken_q);

  // Rules the ownership proof takes from the receiver and the transmitter
  rx_ready_after_enable :
  assert property (rx_sts_ready |-> $past(rx_owns))
  else $error("mnr_sts_owner_chk: receiver ready in the first clock of its enable");

  done_while_draining :
  assert property (tx_seq_done |-> launch_draining)
  else $error("mnr_sts_owner_chk: transmit done while the launch is not draining");

  // Capture at every frame start and nowhere else
  // A header error inside the window restarts the receive with the enable
  // held, and the result clear of that restart marks it.
  capture_at_start :
  assert property (seq_sts_capture |-> seq_tx_arm || (seq_rx_enable && !$past(
      seq_rx_enable
  )) || (seq_rx_enable && seq_rx_start))
  else $error("mnr_sts_owner_chk: capture away from a frame start");

  restart_captures :
  assert property (seq_rx_enable && $past(seq_rx_enable) && seq_rx_start |-> seq_sts_capture)
  else $error("mnr_sts_owner_chk: receive restart without a capture");

  start_captures :
  assert property (seq_tx_arm || (seq_rx_enable && !$past(seq_rx_enable)) |-> seq_sts_capture)
  else $error("mnr_sts_owner_chk: frame start without a capture");

  capture_idle :
  assert property (seq_sts_capture |-> !tx_owns)
  else $error("mnr_sts_owner_chk: capture while the transmitter runs");

endmodule

bind mnr_top mnr_sts_owner_chk u_mnr_sts_owner_chk (
    .clk            (clk),
    .rst_n          (rst_n_sync),
    .seq_sts_capture(seq_sts_capture),
    .seq_sts_abort  (seq_dma_abort),
    .seq_tx_arm     (seq_tx_arm.arm),
    .seq_rx_enable  (seq_rx_enable),
    .seq_rx_start   (seq_regs_rx_start),
    .tx_owns        (tx_seq_busy),
    .rx_owns        (seq_rx_enable),
    .tx_sts_ready   (tx_sts_ready),
    .rx_sts_ready   (rx_sts_ready),
    .sts_owner_valid(sts_owner_valid),
    .sts_owner_bit  (sts_owner_bit),
    .sts_owner_pulse(sts_owner_pulse),
    .owner_sts_ready(owner_sts_ready),
    .sts_tx_valid   (sts_tx_valid),
    .sts_tx_bit     (sts_tx_bit),
    .sts_rx_valid   (sts_rx_valid),
    .sts_rx_bit     (sts_rx_bit),
    .sts_rx_pulse   (sts_rx_pulse),
    .tx_seq_done    (tx_seq_status.done),
    .launch_draining(u_tx.u_launch.state_q == 3'd4)
);
