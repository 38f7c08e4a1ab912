// DMA outstanding transaction tags

module mnr_dma_tags #(
    parameter int DEPTH = 4,
    localparam int POINTER_WIDTH = $clog2(DEPTH)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic push,
    input  logic pop,
    input  logic retire,
    input  logic retire_timeout,
    output logic full,
    output logic head_live,
    output logic any_live,
    output logic any_timed_out
);

  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0] live_q;
  logic [DEPTH-1:0] timed_out_q;
  logic [POINTER_WIDTH-1:0] write_pointer_q;
  logic [POINTER_WIDTH-1:0] read_pointer_q;
  logic empty;
  logic push_enable;
  logic pop_enable;

  // Require a power-of-two depth
  if (DEPTH != 2 ** POINTER_WIDTH) begin : g_depth_check
    $error("mnr_dma_tags: DEPTH must be a power of two");
  end

  assign full = valid_q[write_pointer_q];
  assign empty = !valid_q[read_pointer_q];
  assign push_enable = push && !full;
  assign pop_enable = pop && !empty;

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
    end else begin
      if (push_enable) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (pop_enable) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
    end
  end

  // Update entry flags
  // A retired entry stays until its response arrives, because AXI lets no
  // master abandon an issued transaction.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      live_q <= '0;
      timed_out_q <= '0;
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (pop_enable && POINTER_WIDTH'(slot) == read_pointer_q) begin
          valid_q[slot] <= 1'b0;
          live_q[slot] <= 1'b0;
          timed_out_q[slot] <= 1'b0;
        end else if (push_enable && POINTER_WIDTH'(slot) == write_pointer_q) begin
          valid_q[slot] <= 1'b1;
          live_q[slot] <= 1'b1;
          timed_out_q[slot] <= 1'b0;
        end else if (valid_q[slot] && (retire || retire_timeout)) begin
          live_q[slot] <= 1'b0;
          timed_out_q[slot] <= timed_out_q[slot] || retire_timeout;
        end
      end
    end
  end

  assign head_live = valid_q[read_pointer_q] && live_q[read_pointer_q];
  assign any_live = |(valid_q & live_q);
  assign any_timed_out = |(valid_q & timed_out_q);

endmodule
