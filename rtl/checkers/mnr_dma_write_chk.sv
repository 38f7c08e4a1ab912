// DMA write engine checker

module mnr_dma_write_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] client_request,
    input logic       job_full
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

  // Check job queue room
  // Every client holds no more jobs than tags, so the queue never fills.
  write_job_room :
  assert property (@(posedge clk) disable iff (!checking_q) |client_request |-> !job_full)
  else $error("write job queue full");

endmodule

bind mnr_dma_write mnr_dma_write_chk u_mnr_dma_write_chk (.*);
