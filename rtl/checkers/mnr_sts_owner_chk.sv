// Keystream owner checks

module mnr_sts_owner_chk (
    input logic clk,
    input logic rst_n,
    input logic seq_sts_capture,
    input logic seq_tx_arm,
    input logic seq_rx_enable,
    input logic tx_owns,
    input logic rx_owns,
    input logic tx_sts_ready,
    input logic rx_sts_ready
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

  // Capture at every frame start and nowhere else
  capture_at_start :
  assert property (seq_sts_capture |-> seq_tx_arm || (seq_rx_enable && !$past(seq_rx_enable)))
  else $error("mnr_sts_owner_chk: capture away from a frame start");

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
    .seq_tx_arm     (seq_tx_arm.arm),
    .seq_rx_enable  (seq_rx_enable),
    .tx_owns        (tx_seq_busy),
    .rx_owns        (seq_rx_enable),
    .tx_sts_ready   (tx_sts_ready),
    .rx_sts_ready   (rx_sts_ready)
);
