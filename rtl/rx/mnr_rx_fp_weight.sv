// RAKE weight scaler

module mnr_rx_fp_weight
  import mnr_pkg::*;
  import mnr_rx_header_pkg::*;
#(
    parameter type estimate_t = mnr_iq27_t,
    localparam int ESTIMATE_WIDTH = $bits(estimate_t) / 2
) (
    input logic clk,
    input logic rst_n,

    input logic [4:0] cfg_weight_rake_shift,

    input logic                             fp_weight_clear,
    input logic                             fp_weight_abort,
    input logic                             fp_weight_valid_p0,
    input logic      [RAKE_INDEX_WIDTH-1:0] fp_weight_index_p0,
    input estimate_t [    NUM_ANTENNAS-1:0] fp_weight_h_p0,
    input logic                             fp_weight_scale,

    output logic                             weight_hdr_load,
    output rake_weights_t [NUM_ANTENNAS-1:0] weight_hdr_weight
);

  localparam int SHIFT_WIDTH = 6;
  localparam int LEAD_WIDTH = $clog2(ESTIMATE_WIDTH);
  localparam int WEIGHT_LEAD = $clog2(WEIGHT_LIMIT + 1) - 1;
  localparam int WEIGHT_BITS = WEIGHT_LEAD + 1;

  typedef struct packed {
    logic negative;
    logic [ESTIMATE_WIDTH-1:0] magnitude;
  } polar_t;

  typedef struct packed {
    polar_t i;
    polar_t q;
  } polar_iq_t;

  polar_iq_t [NUM_ANTENNAS-1:0] polar_p0;
  logic [ESTIMATE_WIDTH-1:0] bits_p0;
  polar_iq_t [NUM_ANTENNAS-1:0][RAKE_TAPS-1:0] taps_q;
  logic [ESTIMATE_WIDTH-1:0] bits_q;

  logic [LEAD_WIDTH-1:0] lead;
  logic [SHIFT_WIDTH-1:0] shift;
  logic [SHIFT_WIDTH-1:0] shift_q;
  logic scale_q;
  logic [RAKE_INDEX_WIDTH-1:0] tap_q;
  logic scale_last;

  function automatic polar_t to_polar(input logic signed [ESTIMATE_WIDTH-1:0] value);
    polar_t result;
    result.negative  = value[ESTIMATE_WIDTH-1];
    result.magnitude = value[ESTIMATE_WIDTH-1] ? ESTIMATE_WIDTH'(-value) : ESTIMATE_WIDTH'(value);
    return result;
  endfunction

  // Truncate toward zero, so h and -h give weights of equal magnitude
  function automatic logic signed [SAMPLE_WIDTH-1:0] to_weight(
      input polar_t value, input logic [SHIFT_WIDTH-1:0] amount);
    // The shift leaves nothing above the weight bits, as the checker asserts
    // verilator lint_off UNUSEDSIGNAL
    logic [ESTIMATE_WIDTH-1:0] shifted;
    // verilator lint_on UNUSEDSIGNAL
    logic [  SAMPLE_WIDTH-1:0] kept;
    shifted = value.magnitude >> amount;
    kept = {1'b0, shifted[WEIGHT_BITS-1:0]};
    return value.negative ? -kept : kept;
  endfunction

  // Split the streamed taps into sign and magnitude
  always_comb begin
    bits_p0 = '0;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      polar_p0[a].i = to_polar(fp_weight_h_p0[a].i);
      polar_p0[a].q = to_polar(fp_weight_h_p0[a].q);
      bits_p0 |= polar_p0[a].i.magnitude | polar_p0[a].q.magnitude;
    end
  end

  // Keep the window taps and the OR of their magnitudes
  // The OR has its leading one where the largest magnitude has it, so the
  // stream needs no compare.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bits_q <= '0;
    end else if (fp_weight_clear) begin
      bits_q <= '0;
    end else if (fp_weight_valid_p0) begin
      bits_q <= bits_q | bits_p0;
    end
  end

  always_ff @(posedge clk) begin
    if (fp_weight_valid_p0) begin
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        taps_q[a][fp_weight_index_p0] <= polar_p0[a];
      end
    end
  end

  // Find the shift from the leading one
  always_comb begin
    lead = '0;
    for (int b = 1; b < ESTIMATE_WIDTH; b++) begin
      if (bits_q[b]) begin
        lead = LEAD_WIDTH'(b);
      end
    end
    shift = SHIFT_WIDTH'(cfg_weight_rake_shift);
    if (lead > LEAD_WIDTH'(WEIGHT_LEAD)) begin
      shift = shift + SHIFT_WIDTH'(lead - LEAD_WIDTH'(WEIGHT_LEAD));
    end
  end

  // Scale one tap of both antennas a clock
  // Four shifters serve the 32 components, because the header needs the
  // weights only after the guard.
  assign scale_last = scale_q && (tap_q == RAKE_INDEX_WIDTH'(RAKE_TAPS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_q <= 1'b0;
      tap_q <= '0;
      shift_q <= '0;
      weight_hdr_load <= 1'b0;
    end else if (fp_weight_abort) begin
      scale_q <= 1'b0;
      tap_q <= '0;
      weight_hdr_load <= 1'b0;
    end else begin
      weight_hdr_load <= scale_last;
      if (fp_weight_scale) begin
        scale_q <= 1'b1;
        tap_q   <= '0;
        shift_q <= shift;
      end else if (scale_last) begin
        scale_q <= 1'b0;
        tap_q   <= '0;
      end else if (scale_q) begin
        tap_q <= tap_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scale_q) begin
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        weight_hdr_weight[a][tap_q].i <= to_weight(taps_q[a][tap_q].i, shift_q);
        weight_hdr_weight[a][tap_q].q <= to_weight(taps_q[a][tap_q].q, shift_q);
      end
    end
  end

endmodule
