// DMA transmit fetch checker

module mnr_dma_read_chk #(
    parameter  int FIFO_DEPTH  = 16,
    localparam int COUNT_WIDTH = $clog2(FIFO_DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [COUNT_WIDTH-1:0] fifo_count,
    input logic [COUNT_WIDTH-1:0] reserved_q,
    input logic                   retire,
    input logic                   start_open,
    input logic                   dma_tx_byte_valid,
    input logic [            7:0] dma_tx_byte,
    input logic                   tx_dma_byte_ready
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

  // Keep reservations within depth
  read_reserve :
  assert property (@(posedge clk) disable iff (!checking_q)
      (COUNT_WIDTH + 1)'(fifo_count) + (COUNT_WIDTH + 1)'(reserved_q) <=
      (COUNT_WIDTH + 1)'(FIFO_DEPTH))
  else $error("fetch FIFO over-reserved: %0d + %0d", fifo_count, reserved_q);

  // Hold a byte until taken
  read_byte_hold :
  assert property (@(posedge clk) disable iff (!checking_q)
      dma_tx_byte_valid && !tx_dma_byte_ready && !retire && !start_open |=>
      dma_tx_byte_valid && $stable(
      dma_tx_byte
  ))
  else $error("transmit byte dropped before ready");

endmodule

bind mnr_dma_read mnr_dma_read_chk #(.FIFO_DEPTH(FIFO_DEPTH)) u_mnr_dma_read_chk (.*);
