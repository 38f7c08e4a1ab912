// Testbench clock and reset

interface mnr_tb_sys_if (
    input logic clk
);
  logic rst_n;
  longint unsigned cycle;

  // Count clocks from time zero
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface
