// DMA FIFO checker

module mnr_dma_fifo_chk #(
    parameter int DEPTH = 16,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic                  push,
    input logic                  pop,
    input logic [CountWidth-1:0] count,
    input logic                  full,
    input logic                  empty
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

  // Guard both ends
  fifo_overflow :
  assert property (@(posedge clk) disable iff (!checking_q) push && !flush |-> !full)
  else $error("push into a full FIFO");

  fifo_underflow :
  assert property (@(posedge clk) disable iff (!checking_q) pop && !flush |-> !empty)
  else $error("pop from an empty FIFO");

  fifo_count :
  assert property (@(posedge clk) disable iff (!checking_q) count <= CountWidth'(DEPTH))
  else $error("FIFO count %0d over depth", count);

endmodule

bind mnr_dma_fifo mnr_dma_fifo_chk #(.DEPTH(DEPTH)) u_mnr_dma_fifo_chk (.*);
