// Menorca-UWB top

module mnr_top
  import mnr_pkg::*;
#(
    parameter int NUM_ANTENNAS = mnr_pkg::NUM_ANTENNAS,
    parameter int AXI_ADDR_WIDTH = 40
) (
    input logic clk,
    input logic rst_n,

    // ADC ports
    input mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] adc_mnr_sample,

    // DAC port
    output mnr_iq8_t [NUM_LANES-1:0] mnr_dac_sample,
    output logic                     mnr_dac_enable,

    // RF control port
    output logic                     mnr_rf_valid,
    input  logic                     rf_mnr_ready,
    output logic [RF_GAIN_WIDTH-1:0] mnr_rf_gain,
    output logic [              1:0] mnr_rf_mode,

    // AXI4-Lite register slave
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [AXIL_ADDR_WIDTH-1:0] s_axil_awaddr,
    input  logic [                2:0] s_axil_awprot,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    input  logic [AXIL_DATA_WIDTH-1:0] s_axil_wdata,
    input  logic [                3:0] s_axil_wstrb,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    output logic [                1:0] s_axil_bresp,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    input  logic [AXIL_ADDR_WIDTH-1:0] s_axil_araddr,
    input  logic [                2:0] s_axil_arprot,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    output logic [AXIL_DATA_WIDTH-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,

    // AXI4 master
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    output logic [  AXI_ID_WIDTH-1:0] m_axi_awid,
    output logic [AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    output logic [               7:0] m_axi_awlen,
    output logic [               2:0] m_axi_awsize,
    output logic [               1:0] m_axi_awburst,
    output logic [               3:0] m_axi_awcache,
    output logic [               2:0] m_axi_awprot,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    output logic [AXI_DATA_WIDTH-1:0] m_axi_wdata,
    output logic [               7:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready,
    input  logic [  AXI_ID_WIDTH-1:0] m_axi_bid,
    input  logic [               1:0] m_axi_bresp,
    output logic                      m_axi_arvalid,
    input  logic                      m_axi_arready,
    output logic [  AXI_ID_WIDTH-1:0] m_axi_arid,
    output logic [AXI_ADDR_WIDTH-1:0] m_axi_araddr,
    output logic [               7:0] m_axi_arlen,
    output logic [               2:0] m_axi_arsize,
    output logic [               1:0] m_axi_arburst,
    output logic [               3:0] m_axi_arcache,
    output logic [               2:0] m_axi_arprot,
    input  logic                      m_axi_rvalid,
    output logic                      m_axi_rready,
    input  logic [  AXI_ID_WIDTH-1:0] m_axi_rid,
    input  logic [AXI_DATA_WIDTH-1:0] m_axi_rdata,
    input  logic [               1:0] m_axi_rresp,
    input  logic                      m_axi_rlast,

    // Interrupt
    output logic mnr_host_irq
);

endmodule
