// Carrier NCO and derotator

module mnr_rx_derot
  import mnr_pkg::*;
  import mnr_rx_derot_table_pkg::*;
#(
    localparam int PHASE_WIDTH = 32
) (
    input logic clk,
    input logic rst_n,

    // Each unit reads only its own fields of the configuration.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    input logic                          front_derot_enable_p0,
    input mnr_lanes_t [NUM_ANTENNAS-1:0] cond_derot_lanes_p0,

    input logic                   trk_derot_rate_load_p0,
    input logic [PHASE_WIDTH-1:0] trk_derot_rate_p0,

    output mnr_lanes_t [NUM_ANTENNAS-1:0] derot_corr_lanes_p4
);

  localparam int PRODUCT_WIDTH = SAMPLE_WIDTH + TABLE_WIDTH - 1;
  localparam int ROTATED_WIDTH = PRODUCT_WIDTH + 1;
  localparam int ROUND_SHIFT = 8;

  localparam int INDEX_LOW = PHASE_WIDTH - TABLE_INDEX_WIDTH;
  localparam logic signed [ROTATED_WIDTH-1:0] ROUND_HALF = ROTATED_WIDTH'(1) << (ROUND_SHIFT - 1);
  localparam logic signed [ROTATED_WIDTH-ROUND_SHIFT-1:0] SAMPLE_MAX =
      (ROTATED_WIDTH - ROUND_SHIFT)'(2 ** (SAMPLE_WIDTH - 1) - 1);
  localparam logic signed [ROTATED_WIDTH-ROUND_SHIFT-1:0] SAMPLE_MIN = -SAMPLE_MAX;

  typedef struct packed {
    logic signed [TABLE_WIDTH-1:0] cos;
    logic signed [TABLE_WIDTH-1:0] sin;
  } phasor_t;

  typedef struct packed {
    logic signed [PRODUCT_WIDTH-1:0] i_cos;
    logic signed [PRODUCT_WIDTH-1:0] q_sin;
    logic signed [PRODUCT_WIDTH-1:0] q_cos;
    logic signed [PRODUCT_WIDTH-1:0] i_sin;
  } products_t;

  // Enable pipeline
  logic enable_p1, enable_p2, enable_p3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_p1 <= 1'b0;
      enable_p2 <= 1'b0;
      enable_p3 <= 1'b0;
    end else begin
      enable_p1 <= front_derot_enable_p0;
      enable_p2 <= enable_p1;
      enable_p3 <= enable_p2;
    end
  end

  // Carrier NCO
  logic [PHASE_WIDTH-1:0] phase_q, rate_q, rate_triple_q;

  function automatic logic [PHASE_WIDTH-1:0] triple(input logic [PHASE_WIDTH-1:0] rate);
    return rate + (rate << 1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
      rate_q <= '0;
      rate_triple_q <= '0;
    end else if (!front_derot_enable_p0) begin
      phase_q <= '0;
      rate_q <= cfg.carrier_rate;
      rate_triple_q <= triple(cfg.carrier_rate);
    end else begin
      phase_q <= phase_q + rate_triple_q;
      if (trk_derot_rate_load_p0) begin
        rate_q <= trk_derot_rate_p0;
        rate_triple_q <= triple(trk_derot_rate_p0);
      end
    end
  end

  // Lane phases
  // Keep only the bits that select and round the table entry
  function automatic logic [PHASE_WIDTH-1:INDEX_LOW-1] lane_phase(
      input logic [PHASE_WIDTH-1:0] phase, input logic [PHASE_WIDTH-1:0] rate, input int lane);
    // verilator lint_off UNUSEDSIGNAL
    logic [PHASE_WIDTH-1:0] sum;
    // verilator lint_on UNUSEDSIGNAL
    sum = phase + rate * PHASE_WIDTH'(lane);
    return sum[PHASE_WIDTH-1:INDEX_LOW-1];
  endfunction

  logic [PHASE_WIDTH-1:INDEX_LOW-1] lane_phase_p1[NUM_LANES];
  mnr_lanes_t [NUM_ANTENNAS-1:0] lanes_p1;

  always_ff @(posedge clk) begin
    if (front_derot_enable_p0) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_phase_p1[lane] <= lane_phase(phase_q, rate_q, lane);
      end
      lanes_p1 <= cond_derot_lanes_p0;
    end
  end

  // Look up the phasors
  phasor_t phasor_p2[NUM_LANES];
  mnr_lanes_t [NUM_ANTENNAS-1:0] lanes_p2;

  // Rounding the phase to the nearest entry only needs the bit below the index.
  function automatic phasor_t lookup(input logic [PHASE_WIDTH-1:INDEX_LOW-1] phase);
    logic [TABLE_INDEX_WIDTH-1:0] index;
    index = phase[PHASE_WIDTH-1:INDEX_LOW] + TABLE_INDEX_WIDTH'(phase[INDEX_LOW-1]);
    return '{cos: COS_TABLE[index], sin: SIN_TABLE[index]};
  endfunction

  always_ff @(posedge clk) begin
    if (enable_p1) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        phasor_p2[lane] <= lookup(lane_phase_p1[lane]);
      end
      lanes_p2 <= lanes_p1;
    end
  end

  // Multiply
  products_t products_p3[NUM_ANTENNAS][NUM_LANES];
  logic [NUM_ANTENNAS-1:0][NUM_LANES-1:0] valid_p3;

  always_ff @(posedge clk) begin
    if (enable_p2) begin
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          products_p3[antenna][lane].i_cos <= lanes_p2[antenna].sample[lane].i * phasor_p2[lane].cos;
          products_p3[antenna][lane].q_sin <= lanes_p2[antenna].sample[lane].q * phasor_p2[lane].sin;
          products_p3[antenna][lane].q_cos <= lanes_p2[antenna].sample[lane].q * phasor_p2[lane].cos;
          products_p3[antenna][lane].i_sin <= lanes_p2[antenna].sample[lane].i * phasor_p2[lane].sin;
        end
        valid_p3[antenna] <= lanes_p2[antenna].valid;
      end
    end
  end

  // Round, shift and saturate
  function automatic logic signed [SAMPLE_WIDTH-1:0] scale(
      input logic signed [PRODUCT_WIDTH-1:0] first, input logic signed [PRODUCT_WIDTH-1:0] second,
      input logic subtract);
    // The shift drops the low bits of the sum.
    // verilator lint_off UNUSEDSIGNAL
    logic signed [ROTATED_WIDTH-1:0] sum;
    // verilator lint_on UNUSEDSIGNAL
    logic signed [ROTATED_WIDTH-ROUND_SHIFT-1:0] shifted;
    if (subtract) begin
      sum = ROTATED_WIDTH'(first) - ROTATED_WIDTH'(second) + ROUND_HALF;
    end else begin
      sum = ROTATED_WIDTH'(first) + ROTATED_WIDTH'(second) + ROUND_HALF;
    end
    shifted = sum[ROTATED_WIDTH-1:ROUND_SHIFT];
    if (shifted > SAMPLE_MAX) begin
      return SAMPLE_MAX[SAMPLE_WIDTH-1:0];
    end else if (shifted < SAMPLE_MIN) begin
      return SAMPLE_MIN[SAMPLE_WIDTH-1:0];
    end
    return shifted[SAMPLE_WIDTH-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derot_corr_lanes_p4 <= '0;
    end else if (!enable_p3) begin
      derot_corr_lanes_p4 <= '0;
    end else begin
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          derot_corr_lanes_p4[antenna].sample[lane].i <= scale(
              products_p3[antenna][lane].i_cos, products_p3[antenna][lane].q_sin, 1'b0
          );
          derot_corr_lanes_p4[antenna].sample[lane].q <= scale(
              products_p3[antenna][lane].q_cos, products_p3[antenna][lane].i_sin, 1'b1
          );
        end
        derot_corr_lanes_p4[antenna].valid <= valid_p3[antenna];
      end
    end
  end

endmodule
