// Notch pair checker

module mnr_rx_notch_pair_chk
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] open_state,
    input logic [1:0] find,
    input logic [1:0] target,
    input logic [1:0] pair_host_found_q
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // A tone goes only to a searching notch
  for (genvar notch = 0; notch < 2; notch++) begin : g_notch
    find_to_search :
    assert property (find[notch] |-> open_state[notch])
    else $error("notch search gave a tone to notch %0d while it does not search", notch);
  end

  // Notch 1 is searched for only while notch 0 tracks or is off
  second_after_first :
  assert property (target[1] |-> !target[0])
  else $error("notch search served notch 1 while notch 0 searched");

  // Cover both notches tracking
  c_both_found :
  cover property (pair_host_found_q == 2'b11);

endmodule

bind mnr_rx_notch_pair mnr_rx_notch_pair_chk u_notch_pair_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .open_state       (open_state),
    .find             (find),
    .target           (target),
    .pair_host_found_q(pair_host_found_q)
);
