// DMA flop FIFO

module mnr_dma_fifo #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 16,
    localparam int POINTER_WIDTH = $clog2(DEPTH),
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   flush,
    input  logic                   push,
    input  logic [      WIDTH-1:0] push_data,
    input  logic                   pop,
    output logic [      WIDTH-1:0] head_data,
    output logic [COUNT_WIDTH-1:0] count,
    output logic                   full,
    output logic                   empty
);

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [POINTER_WIDTH-1:0] write_pointer_q;
  logic [POINTER_WIDTH-1:0] read_pointer_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic push_enable;
  logic pop_enable;

  // Require a power-of-two depth
  if (DEPTH != 2 ** POINTER_WIDTH) begin : g_depth_check
    $error("mnr_dma_fifo: DEPTH must be a power of two");
  end

  // Guard the pointers
  assign push_enable = push && !full;
  assign pop_enable  = pop && !empty;

  // Advance pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
    end else if (flush) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
    end else begin
      if (push_enable) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (pop_enable) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      if (push_enable != pop_enable) begin
        count_q <= push_enable ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Write storage, not reset
  always_ff @(posedge clk) begin
    if (push_enable && !flush) begin
      storage_q[write_pointer_q] <= push_data;
    end
  end

  assign head_data = storage_q[read_pointer_q];
  assign count = count_q;
  assign full = count_q == COUNT_WIDTH'(DEPTH);
  assign empty = count_q == '0;

endmodule
