// First-path power pipeline

module mnr_rx_fp_power
  import mnr_pkg::*;
#(
    parameter type estimate_t = mnr_iq27_t,
    parameter int POWER_WIDTH = 32,
    localparam int ESTIMATE_WIDTH = $bits(estimate_t) / 2
) (
    input logic clk,
    input logic rst_n,

    input logic [4:0] cfg_power_shift,

    input logic                         fp_power_flush,
    input logic                         fp_power_valid_p0,
    input logic                         fp_power_last_p0,
    input logic      [   TAP_WIDTH-1:0] fp_power_tap_p0,
    input estimate_t [NUM_ANTENNAS-1:0] fp_power_h_p0,

    output logic                         power_fp_valid_p5,
    output logic                         power_fp_last_p5,
    output logic      [   TAP_WIDTH-1:0] power_fp_tap_p5,
    output estimate_t [NUM_ANTENNAS-1:0] power_fp_h_p5,
    output logic      [ POWER_WIDTH-1:0] power_fp_power_p5
);

  localparam int ROOT_WIDTH = POWER_WIDTH / 2;
  localparam int COMPONENTS = 2 * NUM_ANTENNAS;
  localparam int PAIR_WIDTH = POWER_WIDTH + 1;
  localparam int TOTAL_WIDTH = PAIR_WIDTH + $clog2(NUM_ANTENNAS);
  localparam logic [POWER_WIDTH-1:0] POWER_MAX = '1;

  typedef struct packed {
    logic last;
    logic [TAP_WIDTH-1:0] tap;
    estimate_t [NUM_ANTENNAS-1:0] h;
  } carry_t;

  logic [5:1] valid_q;
  carry_t carry_p1;
  carry_t carry_p2;
  carry_t carry_p3;
  carry_t carry_p4;
  carry_t carry_p5;

  logic signed [ESTIMATE_WIDTH-1:0] component_p1[COMPONENTS];
  logic signed [ESTIMATE_WIDTH-1:0] shifted_p1[COMPONENTS];
  logic [ESTIMATE_WIDTH-1:0] magnitude_p1[COMPONENTS];
  logic [ROOT_WIDTH-1:0] root_p2[COMPONENTS];
  logic overflow_p2;
  logic [POWER_WIDTH-1:0] square_p3[COMPONENTS];
  logic overflow_p3;
  logic [PAIR_WIDTH-1:0] pair_p4[NUM_ANTENNAS];
  logic overflow_p4;
  logic [TOTAL_WIDTH-1:0] total_p4;
  logic [POWER_WIDTH-1:0] power_p5;

  // Advance valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (fp_power_flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[4:1], fp_power_valid_p0};
    end
  end

  // Register the accepted word
  always_ff @(posedge clk) begin
    if (fp_power_valid_p0) begin
      carry_p1.last <= fp_power_last_p0;
      carry_p1.tap  <= fp_power_tap_p0;
      carry_p1.h    <= fp_power_h_p0;
    end
  end

  // Shift and take magnitudes
  always_comb begin
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      component_p1[2*a]   = carry_p1.h[a].i;
      component_p1[2*a+1] = carry_p1.h[a].q;
    end
    for (int c = 0; c < COMPONENTS; c++) begin
      shifted_p1[c] = component_p1[c] >>> cfg_power_shift;
      magnitude_p1[c] = shifted_p1[c][ESTIMATE_WIDTH-1] ? ESTIMATE_WIDTH'(-shifted_p1[c]) : ESTIMATE_WIDTH'(shifted_p1[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      carry_p2 <= carry_p1;
      overflow_p2 <= 1'b0;
      for (int c = 0; c < COMPONENTS; c++) begin
        root_p2[c] <= magnitude_p1[c][ROOT_WIDTH-1:0];
        if (magnitude_p1[c][ESTIMATE_WIDTH-1:ROOT_WIDTH] != '0) begin
          overflow_p2 <= 1'b1;
        end
      end
    end
  end

  // Square each component
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      carry_p3 <= carry_p2;
      overflow_p3 <= overflow_p2;
      for (int c = 0; c < COMPONENTS; c++) begin
        square_p3[c] <= root_p2[c] * root_p2[c];
      end
    end
  end

  // Sum per antenna
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      carry_p4 <= carry_p3;
      overflow_p4 <= overflow_p3;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        pair_p4[a] <= PAIR_WIDTH'(square_p3[2*a]) + PAIR_WIDTH'(square_p3[2*a+1]);
      end
    end
  end

  // Sum the antennas and saturate
  always_comb begin
    total_p4 = '0;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      total_p4 = total_p4 + TOTAL_WIDTH'(pair_p4[a]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      carry_p5 <= carry_p4;
      if (overflow_p4 || (total_p4[TOTAL_WIDTH-1:POWER_WIDTH] != '0)) begin
        power_p5 <= POWER_MAX;
      end else begin
        power_p5 <= total_p4[POWER_WIDTH-1:0];
      end
    end
  end

  assign power_fp_valid_p5 = valid_q[5];
  assign power_fp_last_p5  = carry_p5.last;
  assign power_fp_tap_p5   = carry_p5.tap;
  assign power_fp_h_p5     = carry_p5.h;
  assign power_fp_power_p5 = power_p5;

endmodule
