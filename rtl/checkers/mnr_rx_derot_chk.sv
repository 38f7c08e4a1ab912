// Derotator checker

module mnr_rx_derot_chk
  import mnr_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          front_derot_enable_p0,
    input logic                          enable_p3,
    input logic       [            31:0] phase_q,
    input mnr_lanes_t [NUM_ANTENNAS-1:0] derot_corr_lanes_p4
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Symmetric output range
  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : g_antenna
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      sample_range :
      assert property (derot_corr_lanes_p4[antenna].sample[lane].i != -8'sd128 &&
                       derot_corr_lanes_p4[antenna].sample[lane].q != -8'sd128)
      else $error("derotated sample of antenna %0d lane %0d reaches -128", antenna, lane);
    end
  end

  // Idle values
  idle_phase :
  assert property (!front_derot_enable_p0 |=> phase_q == '0)
  else $error("carrier phase not zero after an idle clock");

  idle_output :
  assert property (!enable_p3 |=> derot_corr_lanes_p4 == '0)
  else $error("derotated output not idle while disabled");

endmodule

bind mnr_rx_derot mnr_rx_derot_chk u_mnr_rx_derot_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .front_derot_enable_p0(front_derot_enable_p0),
    .enable_p3            (enable_p3),
    .phase_q              (phase_q),
    .derot_corr_lanes_p4  (derot_corr_lanes_p4)
);
