// Register bus slave

module mnr_regs_axil
  import mnr_pkg::*;
#(
    localparam int STROBE_WIDTH = AXIL_DATA_WIDTH / 8
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    // verilator lint_off UNUSEDSIGNAL
    // Address bits 1:0 are ignored because every register is a whole word.
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [AXIL_ADDR_WIDTH-1:0] s_axil_awaddr,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    input  logic [AXIL_DATA_WIDTH-1:0] s_axil_wdata,
    input  logic [   STROBE_WIDTH-1:0] s_axil_wstrb,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    output logic [                1:0] s_axil_bresp,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    input  logic [AXIL_ADDR_WIDTH-1:0] s_axil_araddr,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    output logic [AXIL_DATA_WIDTH-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,

    // Write to the registers
    output logic                       axil_regs_write,
    output logic [AXIL_ADDR_WIDTH-1:0] axil_regs_write_address,
    output logic [AXIL_DATA_WIDTH-1:0] axil_regs_write_data,
    output logic [AXIL_DATA_WIDTH-1:0] axil_regs_write_mask,
    output logic [AXIL_DATA_WIDTH-1:0] axil_regs_write_bits,
    output logic [AXIL_DATA_WIDTH-1:0] axil_regs_write_merged,
    input  logic [AXIL_DATA_WIDTH-1:0] regs_axil_write_image,
    input  logic                       regs_axil_write_known,

    // Read from the registers
    output logic                       axil_regs_read,
    output logic [AXIL_ADDR_WIDTH-1:0] axil_regs_read_address,
    input  logic [AXIL_DATA_WIDTH-1:0] regs_axil_read_image,
    input  logic                       regs_axil_read_known
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int ADDRESS_LOW = 2;

  logic                                 accept_q;
  logic                                 aw_held_q;
  logic [AXIL_ADDR_WIDTH-1:ADDRESS_LOW] aw_address_q;
  logic                                 w_held_q;
  logic [          AXIL_DATA_WIDTH-1:0] w_data_q;
  logic [             STROBE_WIDTH-1:0] w_strobe_q;
  logic                                 b_valid_q;
  logic [                          1:0] b_resp_q;
  logic                                 r_valid_q;
  logic [          AXIL_DATA_WIDTH-1:0] r_data_q;
  logic [                          1:0] r_resp_q;

  logic                                 aw_fire_p0;
  logic                                 w_fire_p0;
  logic                                 ar_fire_p0;
  logic                                 write_fire_p0;
  logic [          AXIL_ADDR_WIDTH-1:0] write_address_p0;
  logic [          AXIL_DATA_WIDTH-1:0] write_raw_p0;
  logic [          AXIL_DATA_WIDTH-1:0] write_mask_p0;
  logic [          AXIL_DATA_WIDTH-1:0] write_bits_p0;
  logic [          AXIL_DATA_WIDTH-1:0] write_merged_p0;
  logic [          AXIL_ADDR_WIDTH-1:0] read_address_p0;

  // Accept after the synchronized reset release only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
    end else if (!accept_q) begin
      accept_q <= 1'b1;
    end
  end

  assign s_axil_awready = accept_q && !aw_held_q && !b_valid_q;
  assign s_axil_wready = accept_q && !w_held_q && !b_valid_q;
  assign s_axil_arready = accept_q && !r_valid_q;

  assign aw_fire_p0 = s_axil_awvalid && s_axil_awready;
  assign w_fire_p0 = s_axil_wvalid && s_axil_wready;
  assign ar_fire_p0 = s_axil_arvalid && s_axil_arready;
  assign write_fire_p0 = (aw_held_q || aw_fire_p0) && (w_held_q || w_fire_p0);

  // Hold whichever half of a write arrives first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
    end else if (aw_fire_p0 || write_fire_p0) begin
      aw_held_q <= !write_fire_p0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_address_q <= '0;
    end else if (aw_fire_p0) begin
      aw_address_q <= s_axil_awaddr[AXIL_ADDR_WIDTH-1:ADDRESS_LOW];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_held_q <= 1'b0;
    end else if (w_fire_p0 || write_fire_p0) begin
      w_held_q <= !write_fire_p0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_data_q   <= '0;
      w_strobe_q <= '0;
    end else if (w_fire_p0) begin
      w_data_q   <= s_axil_wdata;
      w_strobe_q <= s_axil_wstrb;
    end
  end

  // Select the write and merge its strobes
  assign write_address_p0 = {
    aw_held_q ? aw_address_q : s_axil_awaddr[AXIL_ADDR_WIDTH-1:ADDRESS_LOW], 2'b00
  };
  assign write_raw_p0 = w_held_q ? w_data_q : s_axil_wdata;

  for (genvar lane = 0; lane < STROBE_WIDTH; lane++) begin : g_strobe
    assign write_mask_p0[8*lane+:8] = {8{w_held_q ? w_strobe_q[lane] : s_axil_wstrb[lane]}};
  end

  assign write_bits_p0   = write_raw_p0 & write_mask_p0;
  assign write_merged_p0 = (regs_axil_write_image & ~write_mask_p0) | write_bits_p0;

  // Write response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
    end else if (write_fire_p0 || (b_valid_q && s_axil_bready)) begin
      b_valid_q <= write_fire_p0;
      b_resp_q  <= regs_axil_write_known ? RESP_OKAY : RESP_SLVERR;
    end
  end

  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp = b_resp_q;

  // Read data, sampled at the AR handshake
  assign read_address_p0 = {s_axil_araddr[AXIL_ADDR_WIDTH-1:ADDRESS_LOW], 2'b00};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= RESP_OKAY;
    end else if (ar_fire_p0 || (r_valid_q && s_axil_rready)) begin
      r_valid_q <= ar_fire_p0;
      r_data_q  <= regs_axil_read_known ? regs_axil_read_image : '0;
      r_resp_q  <= regs_axil_read_known ? RESP_OKAY : RESP_SLVERR;
    end
  end

  assign s_axil_rvalid           = r_valid_q;
  assign s_axil_rdata            = r_data_q;
  assign s_axil_rresp            = r_resp_q;

  assign axil_regs_write         = write_fire_p0;
  assign axil_regs_write_address = write_address_p0;
  assign axil_regs_write_data    = write_raw_p0;
  assign axil_regs_write_mask    = write_mask_p0;
  assign axil_regs_write_bits    = write_bits_p0;
  assign axil_regs_write_merged  = write_merged_p0;
  assign axil_regs_read          = ar_fire_p0;
  assign axil_regs_read_address  = read_address_p0;

endmodule
