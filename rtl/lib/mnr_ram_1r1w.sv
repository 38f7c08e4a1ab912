// One-read one-write RAM wrapper

module mnr_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  read_enable,
    input  logic [ADDR_WIDTH-1:0] read_addr,
    output logic [     WIDTH-1:0] read_data,
    input  logic                  write_enable,
    input  logic [ADDR_WIDTH-1:0] write_addr,
    input  logic [     WIDTH-1:0] write_data
);

`ifdef MNR_ASAP7_MACROS
  // Map to the register-file macros of the PDK
  if (DEPTH == 128 && WIDTH == 64) begin : g_rf128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_addr),
        .rdata_out(read_data),
        .wclk     (clk),
        .wen_in   (write_enable),
        .waddr_in (write_addr),
        .wdata_in (write_data),
        .wmask_in ({WIDTH{1'b1}})
    );
  end else if (DEPTH == 32 && WIDTH == 46) begin : g_rf32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_addr),
        .rdata_out(read_data),
        .wclk     (clk),
        .wen_in   (write_enable),
        .waddr_in (write_addr),
        .wdata_in (write_data),
        .wmask_in ({WIDTH{1'b1}})
    );
  end else begin : g_unsupported
    $error("mnr_ram_1r1w: no macro for this shape");
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];

  // Write port
  always_ff @(posedge clk) begin
    if (write_enable) begin
      mem[write_addr] <= write_data;
    end
  end

  // Registered read, old data on a same-address write
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= mem[read_addr];
    end
  end
`endif

endmodule
