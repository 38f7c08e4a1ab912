// Design under test and its port checker

module mnr_tb_harness #(
    parameter int ADDR_WIDTH = 40
) (
    input logic clk,
    mnr_tb_sys_if sys,
    mnr_tb_axil_if axil,
    mnr_tb_axi_if axi,
    mnr_tb_radio_if radio
);
  mnr_top #(
      .AXI_ADDR_WIDTH(ADDR_WIDTH)
  ) dut (
      .clk           (clk),
      .rst_n         (sys.rst_n),
      .adc_mnr_sample(radio.adc_sample),
      .mnr_dac_sample(radio.dac_sample),
      .mnr_dac_enable(radio.dac_enable),
      .mnr_rf_valid  (radio.rf_valid),
      .rf_mnr_ready  (radio.rf_ready),
      .mnr_rf_gain   (radio.rf_gain),
      .mnr_rf_mode   (radio.rf_mode),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .m_axi_awvalid (axi.awvalid),
      .m_axi_awready (axi.awready),
      .m_axi_awid    (axi.awid),
      .m_axi_awaddr  (axi.awaddr),
      .m_axi_awlen   (axi.awlen),
      .m_axi_awsize  (axi.awsize),
      .m_axi_awburst (axi.awburst),
      .m_axi_awcache (axi.awcache),
      .m_axi_awprot  (axi.awprot),
      .m_axi_wvalid  (axi.wvalid),
      .m_axi_wready  (axi.wready),
      .m_axi_wdata   (axi.wdata),
      .m_axi_wstrb   (axi.wstrb),
      .m_axi_wlast   (axi.wlast),
      .m_axi_bvalid  (axi.bvalid),
      .m_axi_bready  (axi.bready),
      .m_axi_bid     (axi.bid),
      .m_axi_bresp   (axi.bresp),
      .m_axi_arvalid (axi.arvalid),
      .m_axi_arready (axi.arready),
      .m_axi_arid    (axi.arid),
      .m_axi_araddr  (axi.araddr),
      .m_axi_arlen   (axi.arlen),
      .m_axi_arsize  (axi.arsize),
      .m_axi_arburst (axi.arburst),
      .m_axi_arcache (axi.arcache),
      .m_axi_arprot  (axi.arprot),
      .m_axi_rvalid  (axi.rvalid),
      .m_axi_rready  (axi.rready),
      .m_axi_rid     (axi.rid),
      .m_axi_rdata   (axi.rdata),
      .m_axi_rresp   (axi.rresp),
      .m_axi_rlast   (axi.rlast),
      .mnr_host_irq  (axil.irq)
  );

  mnr_tb_protocol_chk #(
      .ADDR_WIDTH(ADDR_WIDTH)
  ) protocol_chk (
      .clk     (clk),
      .rst_n   (sys.rst_n),
      .axil    (axil),
      .axi     (axi),
      .radio   (radio),
      .host_irq(axil.irq)
  );
endmodule
