// Time base

module mnr_timebase
  import mnr_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  regs_timebase_load,
    input  logic [TIME_WIDTH-1:0] regs_timebase_value,
    output logic [TIME_WIDTH-1:0] timebase_all_now
);

  logic [TIME_WIDTH-1:0] now_q;

  // Count units, wrapping at 2^40, or take a host load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else if (regs_timebase_load) begin
      now_q <= regs_timebase_value;
    end else begin
      now_q <= now_q + TIME_WIDTH'(UNITS_PER_CLOCK);
    end
  end

  assign timebase_all_now = now_q;

endmodule
