// AES-128 core assertions

module mnr_aes128_chk
  import mnr_aes128_pkg::*;
#(
    localparam int LATENCY = 2 * AES_ROUNDS + 1,
    localparam int ELAPSED_WIDTH = $clog2(LATENCY + 1)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             client_aes_start,
    input logic                             client_aes_abort,
    input logic                             aes_client_busy,
    input logic                             aes_client_done,
    input aes_block_t                       aes_client_block,
    input logic                             substituting,
    input logic                             mixing,
    input logic       [AES_ROUND_WIDTH-1:0] round_q
);

  logic                     checking_q;
  logic [ELAPSED_WIDTH-1:0] elapsed_q;
  logic                     accepted;

  // Gate the checks with a flop so that reset is only used asynchronously
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  assign accepted = client_aes_start && !client_aes_abort && !aes_client_busy;

  // Count clocks since the accepted start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q <= '0;
    end else if (accepted) begin
      elapsed_q <= ELAPSED_WIDTH'(1);
    end else if (aes_client_busy) begin
      elapsed_q <= elapsed_q + ELAPSED_WIDTH'(1);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!checking_q);

  // Start and busy
  busy_after_start :
  assert property (accepted |=> aes_client_busy)
  else $error("mnr_aes128_chk: accepted start did not raise busy");

  phases_alternate :
  assert property (substituting && !client_aes_abort |=> mixing)
  else $error("mnr_aes128_chk: substitution not followed by mixing");

  round_in_range :
  assert property (aes_client_busy |-> round_q >= AES_ROUND_WIDTH'(1) &&
      round_q <= AES_ROUND_WIDTH'(AES_ROUNDS))
  else $error("mnr_aes128_chk: round %0d out of range", round_q);

  // Done
  done_at_latency :
  assert property (aes_client_done |-> elapsed_q == ELAPSED_WIDTH'(LATENCY))
  else $error("mnr_aes128_chk: done after %0d clocks", elapsed_q);

  done_when_due :
  assert property (aes_client_busy && !client_aes_abort &&
      elapsed_q == ELAPSED_WIDTH'(LATENCY - 1) |=> aes_client_done)
  else $error("mnr_aes128_chk: done missing");

  done_idle :
  assert property (aes_client_done |-> !aes_client_busy)
  else $error("mnr_aes128_chk: done while busy");

  done_single :
  assert property (aes_client_done |=> !aes_client_done)
  else $error("mnr_aes128_chk: done longer than one clock");

  busy_ends_done :
  assert property (aes_client_busy && !client_aes_abort ##1 !aes_client_busy |-> aes_client_done)
  else $error("mnr_aes128_chk: busy fell without done");

  // Result
  result_held :
  assert property (!aes_client_busy && !accepted |=> $stable(aes_client_block))
  else $error("mnr_aes128_chk: result changed while idle");

  // Abort
  abort_idle :
  assert property (client_aes_abort |=> !aes_client_busy && !aes_client_done)
  else $error("mnr_aes128_chk: abort did not return to idle");

endmodule

bind mnr_aes128 mnr_aes128_chk u_mnr_aes128_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .client_aes_start(client_aes_start),
    .client_aes_abort(client_aes_abort),
    .aes_client_busy (aes_client_busy),
    .aes_client_done (aes_client_done),
    .aes_client_block(aes_client_block),
    .substituting    (phase_q == AES_SUBSTITUTE),
    .mixing          (phase_q == AES_MIX),
    .round_q         (round_q)
);
