// Correlator label delay assertions

module mnr_rx_corr_label_chk
  import mnr_pkg::*;
#(
    parameter  int EVENT_DEPTH = 8,
    localparam int COUNT_WIDTH = $clog2(EVENT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic corr_label_flush,
    input logic push,
    input logic pop,
    input logic [COUNT_WIDTH-1:0] count_q
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Event FIFO
  a_count_in_range :
  assert property (count_q <= COUNT_WIDTH'(EVENT_DEPTH));

  a_no_pop_when_empty :
  assert property (pop |-> (count_q != '0));

  a_no_push_when_full :
  assert property ((push && !pop) |-> (count_q < COUNT_WIDTH'(EVENT_DEPTH)));

  a_flush_empties :
  assert property (corr_label_flush |=> (count_q == '0));

  a_power_of_two :
  assert property ((EVENT_DEPTH & (EVENT_DEPTH - 1)) == 0);

endmodule

bind mnr_rx_corr_label mnr_rx_corr_label_chk #(
    .EVENT_DEPTH(EVENT_DEPTH)
) u_mnr_rx_corr_label_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .corr_label_flush(corr_label_flush),
    .push            (push),
    .pop             (pop),
    .count_q         (count_q)
);
