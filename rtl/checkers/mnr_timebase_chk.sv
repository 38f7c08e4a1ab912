// Time base checker

module mnr_timebase_chk
  import mnr_pkg::*;
(
    input logic                  clk,
    // The reset only disables the properties and is checked in reset.
    // verilator lint_off SYNCASYNCNET
    input logic                  rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic                  load,
    input logic [TIME_WIDTH-1:0] value,
    input logic [TIME_WIDTH-1:0] time_now
);

  assert property (@(posedge clk) !rst_n |-> time_now == '0)
  else $error("timebase: not zero in reset");

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      load
  ) |-> time_now == $past(
      time_now
  ) + TIME_WIDTH'(UNITS_PER_CLOCK))
  else $error("timebase: step other than 192");

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      load
  ) |-> time_now == $past(
      value
  ))
  else $error("timebase: load not taken");

  // Keep the time of the clock before
  logic [TIME_WIDTH-1:0] previous_time_q;
  logic previous_load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_time_q <= '0;
      previous_load_q <= 1'b1;
    end else begin
      previous_time_q <= time_now;
      previous_load_q <= load;
    end
  end

  // Cover the wrap of the time base
  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      !previous_load_q && time_now < previous_time_q);

endmodule

bind mnr_timebase mnr_timebase_chk u_timebase_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .load    (regs_timebase_load),
    .value   (regs_timebase_value),
    .time_now(timebase_all_now)
);
