// DMA FIFO proof

module mnr_dma_fifo_formal #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4,
    localparam int PointerWidth = $clog2(DEPTH),
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             track_push
);

  logic [WIDTH-1:0] head_data;
  logic [CountWidth-1:0] count;
  logic full;
  logic empty;
  logic model_push;
  logic model_pop;
  logic track_start;
  logic [CountWidth-1:0] model_count_q;
  logic tracking_q;
  logic [CountWidth-1:0] ahead_q;
  logic [WIDTH-1:0] tracked_data_q;
  logic [PointerWidth-1:0] tracked_slot;
  logic [PointerWidth-1:0] pointer_distance;

  mnr_dma_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .head_data(head_data),
      .count    (count),
      .full     (full),
      .empty    (empty)
  );

  // Start in reset
  mnr_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Count accepted transfers from the inputs alone
  assign model_push = push && (model_count_q != CountWidth'(DEPTH));
  assign model_pop  = pop && (model_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
    end else if (flush) begin
      model_count_q <= '0;
    end else if (model_push != model_pop) begin
      model_count_q <= model_push ? model_count_q + 1'b1 : model_count_q - 1'b1;
    end
  end

  // Follow one entry chosen by the solver
  // The entries ahead of it are counted after a pop in the same clock.
  assign track_start = track_push && model_push && !tracking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
      tracked_data_q <= '0;
    end else if (flush) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
    end else if (track_start) begin
      tracking_q <= 1'b1;
      ahead_q <= model_pop ? model_count_q - 1'b1 : model_count_q;
      tracked_data_q <= push_data;
    end else if (tracking_q && model_pop) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Check flags and count against the model
  always_comb begin
    if (rst_n) begin
      count_matches : assert (count == model_count_q);
      count_in_range : assert (model_count_q <= CountWidth'(DEPTH));
      full_matches : assert (full == (model_count_q == CountWidth'(DEPTH)));
      empty_matches : assert (empty == (model_count_q == '0));
    end
  end

  // Check the followed entry at the head
  always_comb begin
    if (rst_n && tracking_q) begin
      tracked_queued : assert (ahead_q < model_count_q);
      if (ahead_q == '0) begin
        tracked_at_head : assert (head_data == tracked_data_q);
      end
    end
  end

  // Tie storage and pointers to the model
  // These only strengthen the induction step and say nothing new.
  assign tracked_slot = u_fifo.read_pointer_q + PointerWidth'(ahead_q);
  assign pointer_distance = u_fifo.write_pointer_q - u_fifo.read_pointer_q;

  always_comb begin
    if (rst_n) begin
      pointers_match_count : assert (pointer_distance == PointerWidth'(model_count_q));
      if (tracking_q) begin
        tracked_stored : assert (u_fifo.storage_q[tracked_slot] == tracked_data_q);
      end
    end
  end

  // Reach a full FIFO and a tracked entry at the head
  always_comb begin
    if (rst_n) begin
      reach_full : cover (full);
      reach_tracked_pop : cover (tracking_q && ahead_q == '0 && pop && full);
    end
  end

endmodule
