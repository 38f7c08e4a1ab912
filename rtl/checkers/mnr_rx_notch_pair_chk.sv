// Notch pair checker

module mnr_rx_notch_pair_chk
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       first_enable,
    input logic       cond_pair_enable_p0,
    input logic [1:0] open_state,
    input logic [1:0] find,
    input logic       first_find,
    input logic [1:0] pair_host_found_q
);

  // Shortest run to a decision, from its first record to the record before the decision clock
  localparam int RUN_RECORDS = NOTCH_BLOCK_SPACING * (NOTCH_DECIDE_BLOCK + 2) + NOTCH_DECIDE_OFFSET;
  localparam int HOLD_CLOCKS = 2 ** NOTCH_HOLD_LOG2;
  localparam int FOUND_BEFORE_FIND = HOLD_CLOCKS + RUN_RECORDS - 1;
  localparam int FOUND_WIDTH = $clog2(FOUND_BEFORE_FIND + 1);
  localparam int ENABLE_WIDTH = $clog2(NOTCH_LATENCY + 1);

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

  // Count the clocks for which notch 0 has reported FOUND without a break
  logic [FOUND_WIDTH-1:0] found_clocks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_clocks_q <= '0;
    end else if (!pair_host_found_q[0]) begin
      found_clocks_q <= '0;
    end else if (found_clocks_q != FOUND_WIDTH'(FOUND_BEFORE_FIND)) begin
      found_clocks_q <= found_clocks_q + 1'b1;
    end
  end

  // Every record of a run for notch 1 needs FOUND of notch 0 in the 256 clocks before it, and a
  // decision comes at least RUN_RECORDS records after the first record of its run.
  second_after_first :
  assert property (find[1] |-> !first_enable || $past(
      found_clocks_q
  ) == FOUND_WIDTH'(FOUND_BEFORE_FIND))
  else
    $error(
        "notch search served notch 1 before notch 0 had held its tone for %0d clocks", HOLD_CLOCKS
    );

  // Count the clocks since the last low enable
  logic [ENABLE_WIDTH-1:0] enable_clocks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_clocks_q <= '0;
    end else if (!cond_pair_enable_p0) begin
      enable_clocks_q <= '0;
    end else if (enable_clocks_q != ENABLE_WIDTH'(NOTCH_LATENCY)) begin
      enable_clocks_q <= enable_clocks_q + 1'b1;
    end
  end

  // A decision of the engine on records taken before a restart of notch 0 never reaches it
  first_find_current :
  assert property (first_find |-> enable_clocks_q == ENABLE_WIDTH'(NOTCH_LATENCY))
  else $error("notch 0 took a tone within %0d clocks of a low enable", NOTCH_LATENCY);

  // Cover both notches tracking and a find of notch 1
  c_both_found :
  cover property (pair_host_found_q == 2'b11);

  c_second_find :
  cover property (find[1]);

endmodule

bind mnr_rx_notch_pair mnr_rx_notch_pair_chk u_notch_pair_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .first_enable       (cfg[0].enable),
    .cond_pair_enable_p0(cond_pair_enable_p0),
    .open_state         (open_state),
    .find               (find),
    .first_find         (first_find),
    .pair_host_found_q  (pair_host_found_q)
);
