// Bit-serial CRC-16

module mnr_crc16
  import mnr_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        load_p0,
    input  logic [15:0] init_p0,
    input  logic        shift_p0,
    input  logic        bit_p0,
    output logic [15:0] crc_q
);

  logic feedback;
  logic [15:0] crc_next;

  // Step one bit, most significant bit out first
  always_comb begin
    feedback = crc_q[15] ^ bit_p0;
    crc_next = {crc_q[14:0], 1'b0} ^ (feedback ? CRC_POLY : 16'h0000);
  end

  // Load wins over a shift in the same clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= '0;
    end else if (load_p0) begin
      crc_q <= init_p0;
    end else if (shift_p0) begin
      crc_q <= crc_next;
    end
  end

endmodule
