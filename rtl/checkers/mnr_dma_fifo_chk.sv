// DMA FIFO checker

module mnr_dma_fifo_chk #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 16,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    input logic                   push,
    input logic [      WIDTH-1:0] push_data,
    input logic                   pop,
    input logic [      WIDTH-1:0] head_data,
    input logic [COUNT_WIDTH-1:0] count,
    input logic                   full,
    input logic                   empty
);

  logic checking_q;
  logic [WIDTH-1:0] shadow_q[$];
  logic shadow_push;
  logic shadow_pop;
  logic [COUNT_WIDTH-1:0] shadow_count;
  logic [WIDTH-1:0] shadow_head;

  // Check from the first clock after reset
  // Reset is used only asynchronously, so it stays off every synchronous path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  // Keep a shadow queue of accepted words
  // Acceptance is decided from the shadow alone, so a push into a full FIFO or
  // a pop from an empty one must leave the design unchanged as well.
  assign shadow_push = push && shadow_q.size() < DEPTH;
  assign shadow_pop  = pop && shadow_q.size() != 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.delete();
    end else if (flush) begin
      shadow_q.delete();
    end else begin
      if (shadow_pop) begin
        void'(shadow_q.pop_front());
      end
      if (shadow_push) begin
        shadow_q.push_back(push_data);
      end
    end
  end

  always_comb begin
    shadow_count = COUNT_WIDTH'(shadow_q.size());
    shadow_head  = (shadow_q.size() != 0) ? shadow_q[0] : '0;
  end

  // Compare flags, count and head with the shadow
  count_matches :
  assert property (@(posedge clk) disable iff (!checking_q) count == shadow_count)
  else $error("FIFO count %0d, %0d words accepted", count, shadow_count);

  full_matches :
  assert property (@(posedge clk) disable iff (!checking_q) full == (shadow_count == COUNT_WIDTH'(DEPTH)))
  else $error("FIFO full flag wrong");

  empty_matches :
  assert property (@(posedge clk) disable iff (!checking_q) empty == (shadow_count == '0))
  else $error("FIFO empty flag wrong");

  head_matches :
  assert property (@(posedge clk) disable iff (!checking_q) !empty |-> head_data == shadow_head)
  else $error("FIFO head word lost, duplicated or out of order");

  // Guard both ends
  fifo_overflow :
  assert property (@(posedge clk) disable iff (!checking_q) push && !flush |-> !full)
  else $error("push into a full FIFO");

  fifo_underflow :
  assert property (@(posedge clk) disable iff (!checking_q) pop && !flush |-> !empty)
  else $error("pop from an empty FIFO");

  fifo_count :
  assert property (@(posedge clk) disable iff (!checking_q) count <= COUNT_WIDTH'(DEPTH))
  else $error("FIFO count %0d over depth", count);

endmodule

bind mnr_dma_fifo mnr_dma_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mnr_dma_fifo_chk (.*);
