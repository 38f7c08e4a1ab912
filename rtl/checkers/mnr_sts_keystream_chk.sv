// Sequence keystream assertions

module mnr_sts_keystream_chk
  import mnr_pkg::*;
#(
    localparam int PULSE_WIDTH = $clog2(STS_PULSES_MAX + 1),
    localparam int BIT_COUNT_WIDTH = $clog2(STS_PULSES_PER_BLOCK + 1),
    localparam int BLOCK_COUNT_WIDTH = $clog2(STS_BLOCKS_PER_MESSAGE + 1),
    localparam int BIT_INDEX_WIDTH = $clog2(STS_PULSES_PER_BLOCK)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [    COUNTER_WIDTH-1:0] regs_sts_counter,
    input logic                         seq_sts_capture,
    input logic                         seq_sts_abort,
    input logic                         client_sts_ready,
    input logic                         sts_client_valid,
    input logic                         sts_client_bit,
    input logic [      PULSE_WIDTH-1:0] sts_client_pulse,
    input logic                         active_q,
    input logic                         held_q,
    input logic [  BIT_COUNT_WIDTH-1:0] remaining_q,
    input logic [BLOCK_COUNT_WIDTH-1:0] blocks_q,
    input logic [    COUNTER_WIDTH-1:0] counter_q,
    input logic                         restart,
    input logic                         load,
    input logic                         start,
    input logic                         aes_busy,
    input logic                         aes_done
);

  logic                       checking_q;
  logic [  COUNTER_WIDTH-1:0] base_q;
  logic                       take;
  logic [BIT_COUNT_WIDTH-1:0] expected_remaining;

  // Gate the checks with a flop so that reset is only used asynchronously
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  // Keep the starting counter of the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
    end else if (seq_sts_capture) begin
      base_q <= regs_sts_counter;
    end
  end

  assign take = sts_client_valid && client_sts_ready;
  assign expected_remaining = BIT_COUNT_WIDTH'(STS_PULSES_PER_BLOCK) -
      BIT_COUNT_WIDTH'(sts_client_pulse[BIT_INDEX_WIDTH-1:0]);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!checking_q);

  // Bit handshake
  bit_held :
  assert property (sts_client_valid && !client_sts_ready && !restart |=> sts_client_valid &&
      $stable(
      sts_client_bit
  ) && $stable(
      sts_client_pulse
  ))
  else $error("mnr_sts_keystream_chk: bit withdrawn before it was taken");

  pulse_steps :
  assert property (take && !restart |=> sts_client_pulse == $past(sts_client_pulse) + 1'b1)
  else $error("mnr_sts_keystream_chk: pulse index did not step by one");

  pulse_kept :
  assert property (!take && !restart |=> $stable(sts_client_pulse))
  else $error("mnr_sts_keystream_chk: pulse index moved without a transfer");

  pulse_bound :
  assert property (sts_client_valid |-> sts_client_pulse < PULSE_WIDTH'(STS_PULSES_MAX))
  else $error("mnr_sts_keystream_chk: bit offered beyond the last pulse");

  bit_position :
  assert property (sts_client_valid |-> remaining_q == expected_remaining)
  else $error("mnr_sts_keystream_chk: offered bit not at pulse position in its block");

  valid_active :
  assert property (sts_client_valid |-> active_q)
  else $error("mnr_sts_keystream_chk: bit offered while idle");

  // Counter blocks
  counter_follows_blocks :
  assert property (active_q |-> counter_q == base_q + COUNTER_WIDTH'(blocks_q))
  else $error("mnr_sts_keystream_chk: counter is not the starting counter plus the blocks");

  block_bound :
  assert property (blocks_q <= BLOCK_COUNT_WIDTH'(STS_BLOCKS_PER_MESSAGE))
  else $error("mnr_sts_keystream_chk: more blocks than one message");

  start_when_free :
  assert property (start |-> !aes_busy && (!held_q || load))
  else $error("mnr_sts_keystream_chk: block started over a busy core or a held result");

  done_not_held :
  assert property (aes_done |-> !held_q)
  else $error("mnr_sts_keystream_chk: result arrived over a held result");

  next_block_in_flight :
  assert property (load && blocks_q != BLOCK_COUNT_WIDTH'(STS_BLOCKS_PER_MESSAGE) |-> start)
  else $error("mnr_sts_keystream_chk: next block not started at a load");

  // Capture and abort
  restart_clears :
  assert property (restart |=> !sts_client_valid && sts_client_pulse == '0 && !held_q &&
      !aes_busy && blocks_q == '0)
  else $error("mnr_sts_keystream_chk: capture or abort left old state");

  abort_idle :
  assert property (seq_sts_abort |=> !active_q)
  else $error("mnr_sts_keystream_chk: abort did not return to idle");

  capture_counter :
  assert property (seq_sts_capture |=> counter_q == $past(regs_sts_counter))
  else $error("mnr_sts_keystream_chk: starting counter not captured");

endmodule

bind mnr_sts_keystream mnr_sts_keystream_chk u_mnr_sts_keystream_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .regs_sts_counter(regs_sts_counter),
    .seq_sts_capture (seq_sts_capture),
    .seq_sts_abort   (seq_sts_abort),
    .client_sts_ready(client_sts_ready),
    .sts_client_valid(sts_client_valid),
    .sts_client_bit  (sts_client_bit),
    .sts_client_pulse(sts_client_pulse),
    .active_q        (active_q),
    .held_q          (held_q),
    .remaining_q     (remaining_q),
    .blocks_q        (blocks_q),
    .counter_q       (counter_q),
    .restart         (restart),
    .load            (load),
    .start           (start),
    .aes_busy        (aes_busy),
    .aes_done        (aes_done)
);
