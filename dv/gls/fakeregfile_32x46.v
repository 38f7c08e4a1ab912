// Register-file macro model, 32 words of 46 bits

module fakeregfile_32x46 (
    input             rclk,
    input             ren_in,
    input      [ 4:0] raddr_in,
    output reg [45:0] rdata_out,
    input             wclk,
    input             wen_in,
    input      [ 4:0] waddr_in,
    input      [45:0] wdata_in,
    input      [45:0] wmask_in
);
  reg [45:0] memory[0:31];

  // Write the bits of the mask
  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Register the read, old data on a write to the same word
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end
endmodule
