// Correlator assertions

module mnr_rx_corr_chk
  import mnr_pkg::*;
  import mnr_rx_corr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [CODE_LEN_WIDTH-1:0] length_q,
    input logic [CORR_GROUPS-1:0] insert_q,
    input logic [CORR_GROUPS-1:0] shift_q,
    input logic [NUM_LANES-1:0] lane_valid,
    input logic [NUM_LANES-1:0][TAP_WIDTH-1:0] lane_tap
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Delay line shape
  a_insert_onehot :
  assert property ((length_q != '0) |-> $onehot(insert_q));

  a_shift_below_insert :
  assert property ((length_q != '0) |-> (shift_q == ((insert_q << 1) - 1'b1)));

  a_insert_legal :
  assert property ((length_q >= CODE_LEN_WIDTH'(CODE_LEN_MIN)) || (length_q == '0));

  // Output lanes
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    a_valid_has_tap :
    assert property (lane_valid[l] |-> (lane_tap[l] < {length_q, 3'b000}));
  end

endmodule

bind mnr_rx_corr mnr_rx_corr_chk u_mnr_rx_corr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .length_q(length_q),
    .insert_q(insert_q),
    .shift_q(shift_q),
    .lane_valid({
      corr_eng_bundle_p5.label.lane[2].valid,
      corr_eng_bundle_p5.label.lane[1].valid,
      corr_eng_bundle_p5.label.lane[0].valid
    }),
    .lane_tap({
      corr_eng_bundle_p5.label.lane[2].tap,
      corr_eng_bundle_p5.label.lane[1].tap,
      corr_eng_bundle_p5.label.lane[0].tap
    })
);
