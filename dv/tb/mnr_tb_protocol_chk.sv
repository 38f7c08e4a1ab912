// Port protocol checks

module mnr_tb_protocol_chk
  import mnr_pkg::*;
#(
    parameter int ADDR_WIDTH = 40
) (
    input logic clk,
    input logic rst_n,
    mnr_tb_axil_if axil,
    mnr_tb_axi_if axi,
    mnr_tb_radio_if radio,
    input logic host_irq
);
  import mnr_tb_pkg::*;

  // Clocks since the reset release, saturating
  logic [2:0] since_release;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_release <= '0;
    else if (since_release != 3'd7) since_release <= since_release + 3'd1;
  end

  // Checks start with the first reset, because the state before it is random
  logic armed;
  initial armed = 1'b0;
  always @(negedge rst_n) armed <= 1'b1;

  // Keep every port quiet until the synchronized release
  logic in_reset;
  assign in_reset = !rst_n || since_release < 3'd3;

  a_quiet_in_reset :
  assert property (@(posedge clk) armed && in_reset |->
      !axil.awready && !axil.wready && !axil.arready && !axi.awvalid && !axi.wvalid &&
      !axi.arvalid && !radio.dac_enable && radio.dac_sample == '0 && !radio.rf_valid && !host_irq)
  else mnr_tb_log::error("chk", "a port is active before the synchronized reset release");

  // Hold register responses until taken
  a_axil_b_hold :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      axil.bvalid && !axil.bready |=> axil.bvalid && $stable(
      axil.bresp
  ))
  else mnr_tb_log::error("chk", "BVALID or BRESP changed before BREADY");

  a_axil_r_hold :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      axil.rvalid && !axil.rready |=> axil.rvalid && $stable(
      axil.rdata
  ) && $stable(
      axil.rresp
  ))
  else mnr_tb_log::error("chk", "RVALID, RDATA or RRESP changed before RREADY");

  // Hold memory requests until taken
  a_axi_aw_hold :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      axi.awvalid && !axi.awready |=> axi.awvalid && $stable(
      axi.awaddr
  ) && $stable(
      axi.awlen
  ) && $stable(
      axi.awid
  ) && $stable(
      axi.awsize
  ) && $stable(
      axi.awburst
  ))
  else mnr_tb_log::error("chk", "AW request changed before AWREADY");

  a_axi_w_hold :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      axi.wvalid && !axi.wready |=> axi.wvalid && $stable(
      axi.wdata
  ) && $stable(
      axi.wstrb
  ) && $stable(
      axi.wlast
  ))
  else mnr_tb_log::error("chk", "W beat changed before WREADY");

  a_axi_ar_hold :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      axi.arvalid && !axi.arready |=> axi.arvalid && $stable(
      axi.araddr
  ) && $stable(
      axi.arlen
  ) && $stable(
      axi.arid
  ) && $stable(
      axi.arsize
  ) && $stable(
      axi.arburst
  ))
  else mnr_tb_log::error("chk", "AR request changed before ARREADY");

  // Keep handshakes known out of reset
  a_known_valids :
  assert property (@(posedge clk) disable iff (!armed || in_reset) !$isunknown(
      {
        axil.awready,
        axil.wready,
        axil.bvalid,
        axil.arready,
        axil.rvalid,
        axi.awvalid,
        axi.wvalid,
        axi.bready,
        axi.arvalid,
        axi.rready,
        radio.dac_enable,
        radio.rf_valid,
        host_irq
      }
  ))
  else mnr_tb_log::error("chk", "a handshake or enable output is unknown");

  // Hold the RF request while it waits
  a_rf_hold :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      radio.rf_valid && !radio.rf_ready ##1 radio.rf_valid |->
      $stable(
      radio.rf_gain
  ) && $stable(
      radio.rf_mode
  ))
  else mnr_tb_log::error("chk", "RF gain or mode changed while the request waited");

  // Keep the DAC quiet outside a frame
  a_dac_quiet :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) !radio.dac_enable |-> radio.dac_sample == '0)
  else mnr_tb_log::error("chk", "DAC sample non-zero with the enable low");
endmodule
