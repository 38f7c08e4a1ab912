// Engine read stream assertions

module mnr_rx_engine_read_chk
  import mnr_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [$clog2(DEPTH+1)-1:0] count_q,
    input logic inflight_q,
    input logic pop,
    input logic engine_read_start,
    input logic engine_read_stop,
    input logic read_ram_enable,
    input logic active_q
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1) + 1;

  // Output FIFO
  a_count_in_range :
  assert property (COUNT_WIDTH'(count_q) <= COUNT_WIDTH'(DEPTH));

  a_room_for_inflight :
  assert property ((COUNT_WIDTH'(count_q) + COUNT_WIDTH'(inflight_q)) <= COUNT_WIDTH'(DEPTH));

  a_no_pop_when_empty :
  assert property (pop |-> (count_q != '0));

  // A stream starts empty
  a_start_when_idle :
  assert property ((engine_read_start && !active_q) |-> (count_q == '0 && !inflight_q));

  // A stop empties the stream
  a_stop_reads_nothing :
  assert property (engine_read_stop |-> !read_ram_enable);

  a_stop_empties :
  assert property (engine_read_stop |=> (count_q == '0 && !inflight_q && !active_q));

endmodule

bind mnr_rx_engine_read mnr_rx_engine_read_chk #(
    .DEPTH(DEPTH)
) u_mnr_rx_engine_read_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .count_q          (count_q),
    .inflight_q       (inflight_q),
    .pop              (pop),
    .engine_read_start(engine_read_start),
    .engine_read_stop (engine_read_stop),
    .read_ram_enable  (read_ram_enable),
    .active_q         (active_q)
);
