// DMA tag queue checker

module mnr_dma_tags_chk (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic full,
    input logic empty
);

  logic checking_q;

  // Check from the first clock after reset
  // Reset is used only asynchronously, so it stays off every synchronous path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  // Match responses to transactions
  tags_overflow :
  assert property (@(posedge clk) disable iff (!checking_q) push |-> !full)
  else $error("more transactions issued than tags");

  tags_underflow :
  assert property (@(posedge clk) disable iff (!checking_q) pop |-> !empty)
  else $error("response with no transaction outstanding");

endmodule

bind mnr_dma_tags mnr_dma_tags_chk u_mnr_dma_tags_chk (.*);
