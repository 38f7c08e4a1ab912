// DMA write client checker

module mnr_dma_write_client_chk #(
    parameter  int FIFO_DEPTH  = 16,
    localparam int COUNT_WIDTH = $clog2(FIFO_DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [COUNT_WIDTH-1:0] fifo_count,
    input logic [COUNT_WIDTH-1:0] reserved_q,
    input logic                   fifo_empty,
    input logic                   write_client_pop,
    input logic                   retire,
    input logic                   open_q,
    input logic                   seq_client_start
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

  // Check granted words are buffered
  write_reserve :
  assert property (@(posedge clk) disable iff (!checking_q) reserved_q <= fifo_count)
  else $error("write client reserved %0d of %0d words", reserved_q, fifo_count);

  write_pop :
  assert property (@(posedge clk) disable iff (!checking_q) write_client_pop && !retire |-> !fifo_empty)
  else $error("write beat with no buffered word");

  // Flag a restart of an open operation
  write_restart :
  assert property (@(posedge clk) disable iff (!checking_q) seq_client_start |-> !open_q)
  else $error("start while the operation is open");

endmodule

bind mnr_dma_write_client mnr_dma_write_client_chk #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_mnr_dma_write_client_chk (.*);
