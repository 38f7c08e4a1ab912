// Netlist reset from unknown state
`timescale 1ps / 1ps

module mnr_gls_reset_tb;
  localparam integer HalfPeriodPs = 1502;
  localparam integer ResetClocks = 16;
  localparam integer RunClocks = 256;
  localparam integer AdcWidth = 2 * 3 * 16;
  localparam integer AxilAddrWidth = 12;
  localparam integer AxilDataWidth = 32;
  localparam integer AxiAddrWidth = 40;
  localparam integer AxiDataWidth = 64;
  localparam integer AxiIdWidth = 4;
  localparam integer DataBits = 290;
  localparam integer CountBits = 512;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #(HalfPeriodPs) clk = ~clk;

  // Inputs held idle and known
  reg [AdcWidth-1:0] adc_mnr_sample = '0;
  reg rf_mnr_ready = 1'b0;
  reg s_axil_awvalid = 1'b0;
  reg [AxilAddrWidth-1:0] s_axil_awaddr = '0;
  reg [2:0] s_axil_awprot = '0;
  reg s_axil_wvalid = 1'b0;
  reg [AxilDataWidth-1:0] s_axil_wdata = '0;
  reg [3:0] s_axil_wstrb = '0;
  reg s_axil_bready = 1'b0;
  reg s_axil_arvalid = 1'b0;
  reg [AxilAddrWidth-1:0] s_axil_araddr = '0;
  reg [2:0] s_axil_arprot = '0;
  reg s_axil_rready = 1'b0;
  reg m_axi_awready = 1'b0;
  reg m_axi_wready = 1'b0;
  reg m_axi_bvalid = 1'b0;
  reg [AxiIdWidth-1:0] m_axi_bid = '0;
  reg [1:0] m_axi_bresp = '0;
  reg m_axi_arready = 1'b0;
  reg m_axi_rvalid = 1'b0;
  reg [AxiIdWidth-1:0] m_axi_rid = '0;
  reg [AxiDataWidth-1:0] m_axi_rdata = '0;
  reg [1:0] m_axi_rresp = '0;
  reg m_axi_rlast = 1'b0;

  // Control outputs
  wire mnr_dac_enable;
  wire mnr_rf_valid;
  wire [1:0] mnr_rf_mode;
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire mnr_host_irq;

  // Data outputs
  wire [3*16-1:0] mnr_dac_sample;
  wire [5:0] mnr_rf_gain;
  wire [1:0] s_axil_bresp;
  wire [AxilDataWidth-1:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire [AxiIdWidth-1:0] m_axi_awid;
  wire [AxiAddrWidth-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire [AxiDataWidth-1:0] m_axi_wdata;
  wire [7:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire [AxiIdWidth-1:0] m_axi_arid;
  wire [AxiAddrWidth-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;

  mnr_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .adc_mnr_sample(adc_mnr_sample),
      .mnr_dac_sample(mnr_dac_sample),
      .mnr_dac_enable(mnr_dac_enable),
      .mnr_rf_valid  (mnr_rf_valid),
      .rf_mnr_ready  (rf_mnr_ready),
      .mnr_rf_gain   (mnr_rf_gain),
      .mnr_rf_mode   (mnr_rf_mode),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .mnr_host_irq  (mnr_host_irq)
  );

  wire [15:0] control = {
    mnr_dac_enable,
    mnr_rf_valid,
    mnr_rf_mode,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    mnr_host_irq,
    m_axi_wlast
  };

  wire [DataBits-1:0] data = {
    mnr_dac_sample,
    mnr_rf_gain,
    s_axil_bresp,
    s_axil_rdata,
    s_axil_rresp,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot
  };

  // Count the unknown bits of a vector
  function automatic integer unknown_bits(input [CountBits-1:0] value);
    integer bit_index;
    begin
      unknown_bits = 0;
      for (bit_index = 0; bit_index < CountBits; bit_index = bit_index + 1) begin
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
          unknown_bits = unknown_bits + 1;
        end
      end
    end
  endfunction

  integer clock_count = 0;
  integer unknown_clocks = 0;
  integer first_unknown = -1;

  // Check the control outputs on every clock, in reset and after it
  always @(negedge clk) begin
    clock_count = clock_count + 1;
    if (clock_count > 2 && unknown_bits(control) != 0) begin
      if (unknown_clocks < 8) begin
        $display("[gls] clock %0d: control outputs %b", clock_count, control);
      end
      if (first_unknown < 0) first_unknown = clock_count;
      unknown_clocks = unknown_clocks + 1;
    end
  end

  initial begin
    $display("[gls] netlist starts from X, reset asserted for %0d clocks", ResetClocks);
    repeat (ResetClocks) @(posedge clk);
    #(HalfPeriodPs / 2) rst_n = 1'b1;
    $display("[gls] reset released, running %0d clocks", RunClocks);
    repeat (RunClocks) @(posedge clk);
    @(negedge clk);
    $display("[gls] control outputs %b", control);
    $display("[gls] unknown data output bits after reset: %0d of %0d", unknown_bits(data),
             DataBits);
    if (unknown_clocks != 0) begin
      $display("TEST FAILED gls_reset: control outputs unknown in %0d clocks, first at clock %0d",
               unknown_clocks, first_unknown);
    end else begin
      $display("TEST PASSED gls_reset: every control output known in %0d clocks",
               ResetClocks + RunClocks);
    end
    $finish;
  end
endmodule
