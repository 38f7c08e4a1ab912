// Tracking phase divider

module mnr_rx_track_divide #(
    parameter  int DIVIDEND_WIDTH = 30,
    parameter  int DIVISOR_WIDTH  = 13,
    localparam int STEPS          = DIVIDEND_WIDTH
) (
    input logic clk,
    input logic rst_n,

    input logic                             trk_divide_abort,
    input logic                             trk_divide_start,
    input logic signed [DIVIDEND_WIDTH-1:0] trk_divide_dividend,
    input logic        [ DIVISOR_WIDTH-1:0] trk_divide_divisor,

    output logic                             divide_trk_busy,
    output logic                             divide_trk_done,
    output logic signed [DIVIDEND_WIDTH-1:0] divide_trk_quotient
);

  localparam int COUNT_WIDTH = $clog2(STEPS + 1);
  localparam int TRIAL_WIDTH = DIVISOR_WIDTH + 1;

  logic [COUNT_WIDTH-1:0] count_q;
  logic negative_q;
  logic [DIVIDEND_WIDTH-1:0] numerator_q;
  logic [DIVISOR_WIDTH-1:0] divisor_q;
  logic [DIVISOR_WIDTH-1:0] remainder_q;

  // Round half away from zero on the magnitude
  logic [DIVIDEND_WIDTH-1:0] magnitude;

  assign magnitude = (trk_divide_dividend < 0 ? DIVIDEND_WIDTH'(-trk_divide_dividend) :
      DIVIDEND_WIDTH'(trk_divide_dividend)) + DIVIDEND_WIDTH'(trk_divide_divisor >> 1);

  // Restoring step, one quotient bit a clock
  logic [TRIAL_WIDTH-1:0] trial;
  logic [DIVISOR_WIDTH-1:0] difference;
  logic fits;

  assign trial = {remainder_q, numerator_q[DIVIDEND_WIDTH-1]};
  assign difference = DIVISOR_WIDTH'(trial - {1'b0, divisor_q});
  assign fits = trial >= {1'b0, divisor_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      divide_trk_done <= 1'b0;
    end else if (trk_divide_abort) begin
      count_q <= '0;
      divide_trk_done <= 1'b0;
    end else begin
      divide_trk_done <= count_q == COUNT_WIDTH'(1);
      if (trk_divide_start) begin
        count_q <= COUNT_WIDTH'(STEPS);
      end else if (count_q != '0) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trk_divide_start) begin
      negative_q  <= trk_divide_dividend < 0;
      numerator_q <= magnitude;
      divisor_q   <= trk_divide_divisor;
      remainder_q <= '0;
    end else if (count_q != '0) begin
      // The remainder stays below the divisor, so the top bit of the trial is
      // zero whenever it is kept.
      remainder_q <= fits ? difference : trial[DIVISOR_WIDTH-1:0];
      numerator_q <= {numerator_q[DIVIDEND_WIDTH-2:0], fits};
    end
  end

  assign divide_trk_busy = count_q != '0;
  assign divide_trk_quotient = negative_q ? -$signed(numerator_q) : $signed(numerator_q);

endmodule
