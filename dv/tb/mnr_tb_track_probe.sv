// Tracking probe of the main instance

module mnr_tb_track_probe (
    input logic clk
);
  import mnr_tb_pkg::*;

  // Read the offsets once
  initial begin
    int value;
    if ($value$plusargs("acq_carrier_offset=%d", value)) mnr_tb_track_log::carrier_offset = value;
    if ($value$plusargs("acq_clock_offset=%d", value)) mnr_tb_track_log::clock_offset = value;
    if (mnr_tb_track_log::carrier_offset != 0 || mnr_tb_track_log::clock_offset != 0)
      $display(
          "[0] tb: acquisition rate loads offset by %0d (carrier) and %0d (clock)",
          mnr_tb_track_log::carrier_offset,
          mnr_tb_track_log::clock_offset
      );
  end

  // Offset the acquisition's rate load for the one clock in which it is presented. The force
  // acts on the driver, so the tracking unit and the front take the same value, and the release
  // comes after the edge that takes it.
  always @(posedge clk) begin
    #1;
    if ((mnr_tb_track_log::carrier_offset != 0 || mnr_tb_track_log::clock_offset != 0) &&
        mnr_tb_top.harness.dut.u_rx.u_acq.acq_front_rate_load) begin
      logic signed [31:0] carrier;
      logic signed [31:0] clock_rate;
      carrier = mnr_tb_top.harness.dut.u_rx.u_acq.acq_front_carrier_rate +
          32'(mnr_tb_track_log::carrier_offset);
      clock_rate = mnr_tb_top.harness.dut.u_rx.u_acq.acq_front_clock_rate +
          32'(mnr_tb_track_log::clock_offset);
      force mnr_tb_top.harness.dut.u_rx.u_acq.acq_front_carrier_rate = carrier;
      force mnr_tb_top.harness.dut.u_rx.u_acq.acq_front_clock_rate = clock_rate;
      mnr_tb_track_log::forced_loads++;
      @(posedge clk);
      #1;
      release mnr_tb_top.harness.dut.u_rx.u_acq.acq_front_carrier_rate;
      release mnr_tb_top.harness.dut.u_rx.u_acq.acq_front_clock_rate;
    end
  end

  // Record every rate load that the tracking unit presents to the front
  always @(posedge clk) begin
    if (mnr_tb_top.harness.dut.u_rx.u_track.trk_front_carrier_load ||
        mnr_tb_top.harness.dut.u_rx.u_track.trk_front_clock_load)
      mnr_tb_track_log::record(mnr_tb_top.sys.cycle,
                               mnr_tb_top.harness.dut.u_rx.u_track.trk_front_carrier_load,
                               mnr_tb_top.harness.dut.u_rx.u_track.trk_front_clock_load,
                               mnr_tb_top.harness.dut.u_rx.u_track.trk_front_carrier_rate,
                               mnr_tb_top.harness.dut.u_rx.u_track.trk_front_clock_rate);
    if (mnr_tb_top.harness.dut.u_rx.u_track.trk_ctl_lock_lost)
      mnr_tb_track_log::lock_losses.push_back(mnr_tb_top.sys.cycle);
  end
endmodule
