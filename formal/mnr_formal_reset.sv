// Formal start in reset

module mnr_formal_reset (
    input logic clk,
    input logic rst_n
);

  // The formal tools take this initial value, and reset follows from it.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

endmodule
