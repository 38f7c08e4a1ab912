// Pulse shaper checks

module mnr_tx_shaper_chk
  import mnr_pkg::*;
  import mnr_tx_pkg::*;
#(
    parameter int WINDOW_SAMPLES = 9
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               slot_p0,
    input logic                               stop_p0,
    input logic                               pulse_p0,
    input mnr_tx_pulse_t [WINDOW_SAMPLES-1:0] window_p1
);

  localparam int FIRST_OUTPUT = WINDOW_SAMPLES - NUM_LANES;

  logic [WINDOW_SAMPLES-1:0] active;

  always_comb begin
    for (int sample = 0; sample < WINDOW_SAMPLES; sample ++) begin
      active[sample] = window_p1[sample].active;
    end
  end

  logic checking_q;

  // Gate the checks with a flop so that reset is only used asynchronously
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!checking_q);

  // One pulse at most under any output, so the sum fits the DAC width
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    pulse_spacing :
    assert property ($countones(active[FIRST_OUTPUT+lane-:PULSE_TAPS]) <= 1)
    else $error("mnr_tx_shaper_chk: two pulses under lane %0d", lane);
  end

  // Slots come at least two clocks apart
  slot_spacing :
  assert property (slot_p0 |=> !slot_p0)
  else $error("mnr_tx_shaper_chk: slots on two clocks in a row");

  stop_silent :
  assert property (stop_p0 |-> !pulse_p0)
  else $error("mnr_tx_shaper_chk: pulse on the stop slot");

endmodule

bind mnr_tx_shaper mnr_tx_shaper_chk #(
    .WINDOW_SAMPLES(WINDOW_SAMPLES)
) u_mnr_tx_shaper_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .slot_p0  (builder_shaper_impulse_p0.valid),
    .stop_p0  (builder_shaper_impulse_p0.stop),
    .pulse_p0 (builder_shaper_impulse_p0.pulse.active),
    .window_p1(window_p1)
);
