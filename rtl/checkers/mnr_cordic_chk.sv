// Shared CORDIC checker

module mnr_cordic_chk #(
    parameter int LATENCY = 20
) (
    input logic clk,
    input logic rst_n,
    input logic client_cordic_flush,
    input logic client_cordic_valid,
    input logic cordic_client_busy,
    input logic cordic_client_valid
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // A new input restarts the count, so it must wait for the previous angle
  a_input_when_free :
  assert property (client_cordic_valid && !client_cordic_flush |-> !cordic_client_busy);

  // An input that is neither flushed nor replaced leaves as an angle after LATENCY clocks
  a_latency :
  assert property (client_cordic_valid && !client_cordic_flush ##1
      (!client_cordic_flush && !client_cordic_valid) [* LATENCY - 1] |=> cordic_client_valid);

  // Every angle belongs to an input
  a_valid_after_busy :
  assert property (cordic_client_valid |-> $past(cordic_client_busy));

endmodule

bind mnr_cordic mnr_cordic_chk #(
    .LATENCY(LATENCY)
) u_cordic_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .client_cordic_flush(client_cordic_flush),
    .client_cordic_valid(client_cordic_valid),
    .cordic_client_busy (cordic_client_busy),
    .cordic_client_valid(cordic_client_valid)
);
