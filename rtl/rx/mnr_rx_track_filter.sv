// Tracking loop filters

module mnr_rx_track_filter
  import mnr_pkg::*;
#(
    localparam int STEP_WIDTH = 6,
    localparam int RATE_WIDTH = 32,
    localparam int ANGLE_WIDTH = 16,
    localparam int PHASE_WIDTH = 16,
    localparam int WIDE_WIDTH = 32,
    localparam int RECIP_WIDTH = 17,
    localparam int SHIFT_WIDTH = 5,
    localparam int RATIO_WIDTH = 16,
    localparam int OPERAND_A_WIDTH = 17,
    localparam int OPERAND_B_WIDTH = 18,
    localparam int PRODUCT_WIDTH = OPERAND_A_WIDTH + OPERAND_B_WIDTH
) (
    input logic clk,

    input logic [STEP_WIDTH-1:0] trk_filter_step,
    input logic                  trk_filter_sequence,
    input logic                  trk_filter_data,
    input logic                  trk_filter_last,

    input logic [RECIP_WIDTH-1:0] trk_filter_recip,
    input logic [RATIO_WIDTH-1:0] cfg_filter_clock_ratio,
    input logic [SHIFT_WIDTH-1:0] cfg_filter_carrier_kp_shift,
    input logic [SHIFT_WIDTH-1:0] cfg_filter_carrier_ki_shift,
    input logic [SHIFT_WIDTH-1:0] cfg_filter_clock_kp_shift,
    input logic [SHIFT_WIDTH-1:0] cfg_filter_clock_ki_shift,
    input logic [SHIFT_WIDTH-1:0] cfg_filter_seq_carrier_kp_shift,
    input logic [SHIFT_WIDTH-1:0] cfg_filter_seq_carrier_ki_shift,
    input logic [SHIFT_WIDTH-1:0] cfg_filter_seq_clock_kp_shift,
    input logic [SHIFT_WIDTH-1:0] cfg_filter_seq_clock_ki_shift,

    input logic        [ANGLE_WIDTH-1:0] detect_filter_angle,
    input logic signed [PHASE_WIDTH-1:0] trk_filter_reference,
    input logic signed [ WIDE_WIDTH-1:0] trk_filter_template,
    input logic        [ RATE_WIDTH-1:0] trk_filter_carrier_integral,
    input logic        [ RATE_WIDTH-1:0] trk_filter_clock_integral,

    output logic signed [OPERAND_A_WIDTH-1:0] filter_detect_multiply_a0,
    output logic signed [OPERAND_B_WIDTH-1:0] filter_detect_multiply_b0,
    output logic signed [OPERAND_A_WIDTH-1:0] filter_detect_multiply_a1,
    output logic signed [OPERAND_B_WIDTH-1:0] filter_detect_multiply_b1,
    input  logic signed [  PRODUCT_WIDTH-1:0] detect_filter_product0,
    // Only the upper half of the low aid product is added.
    // verilator lint_off UNUSEDSIGNAL
    input  logic signed [  PRODUCT_WIDTH-1:0] detect_filter_product1,
    // verilator lint_on UNUSEDSIGNAL

    output logic [RATE_WIDTH-1:0] filter_trk_carrier_integral,
    output logic [RATE_WIDTH-1:0] filter_trk_clock_integral,
    output logic [RATE_WIDTH-1:0] filter_trk_aid,
    output logic [RATE_WIDTH-1:0] filter_trk_carrier_rate,
    output logic [RATE_WIDTH-1:0] filter_trk_clock_rate
);

  localparam int VALUE_WIDTH = 16;
  localparam int RECIP_SHIFT = 8;
  localparam int HALF_WIDTH = RATE_WIDTH / 2;

  // Steps of the update, counted from the record
  localparam logic [STEP_WIDTH-1:0] CARRIER_MULTIPLY_STEP = STEP_WIDTH'(34);
  localparam logic [STEP_WIDTH-1:0] CARRIER_STEP_STEP = STEP_WIDTH'(36);
  localparam logic [STEP_WIDTH-1:0] CARRIER_INTEGRAL_STEP = STEP_WIDTH'(37);
  localparam logic [STEP_WIDTH-1:0] CARRIER_RATE_STEP = STEP_WIDTH'(38);
  localparam logic [STEP_WIDTH-1:0] AID_MULTIPLY_STEP = STEP_WIDTH'(38);
  localparam logic [STEP_WIDTH-1:0] AID_STEP = STEP_WIDTH'(40);
  localparam logic [STEP_WIDTH-1:0] DIFFERENCE_STEP = STEP_WIDTH'(51);
  localparam logic [STEP_WIDTH-1:0] ERROR_STEP = STEP_WIDTH'(52);
  localparam logic [STEP_WIDTH-1:0] TIMING_MULTIPLY_STEP = STEP_WIDTH'(53);
  localparam logic [STEP_WIDTH-1:0] TIMING_STEP_STEP = STEP_WIDTH'(55);
  localparam logic [STEP_WIDTH-1:0] CLOCK_INTEGRAL_STEP = STEP_WIDTH'(56);
  localparam logic [STEP_WIDTH-1:0] CLOCK_PARTIAL_STEP = STEP_WIDTH'(57);
  localparam logic [STEP_WIDTH-1:0] CLOCK_RATE_STEP = STEP_WIDTH'(58);

  // Rate step of a sequence block, an error spread over its 16,384 samples
  localparam int BLOCK_SHIFT = ANGLE_WIDTH - $clog2(STS_PULSES_PER_BLOCK * STS_PULSE_SPACING);

  // Rate step of a data record, spread over its 1,024 samples
  localparam int DATA_SHIFT = ANGLE_WIDTH - $clog2(DATA_PERIOD_SAMPLES * HEADER_PERIODS_PER_BIT);

  // Delay slope of the timing angle, 129/16 samples per turn
  localparam int SLOPE_BITS = 7;
  localparam int SLOPE_SHIFT = 4;

  localparam logic signed [VALUE_WIDTH-1:0] VALUE_MAX = {1'b0, {(VALUE_WIDTH - 1) {1'b1}}};
  localparam logic signed [VALUE_WIDTH-1:0] VALUE_MIN = {1'b1, {(VALUE_WIDTH - 1) {1'b0}}};

  typedef logic signed [VALUE_WIDTH-1:0] value_t;
  typedef logic signed [WIDE_WIDTH-1:0] wide_t;

  function automatic value_t saturate(input wide_t value);
    if (value > wide_t'(VALUE_MAX)) return VALUE_MAX;
    if (value < wide_t'(VALUE_MIN)) return VALUE_MIN;
    return VALUE_WIDTH'(value);
  endfunction

  value_t angle;
  wide_t  scratch_q;
  value_t error_q;

  assign angle = value_t'(detect_filter_angle);

  // Feed the shared multipliers
  logic [RATE_WIDTH-1:0] carrier_integral_q;

  always_comb begin
    filter_detect_multiply_a0 = '0;
    filter_detect_multiply_b0 = OPERAND_B_WIDTH'(trk_filter_recip);
    filter_detect_multiply_a1 = '0;
    filter_detect_multiply_b1 = '0;
    if (trk_filter_step == CARRIER_MULTIPLY_STEP) begin
      filter_detect_multiply_a0 = OPERAND_A_WIDTH'(angle);
    end else if (trk_filter_step == TIMING_MULTIPLY_STEP) begin
      filter_detect_multiply_a0 = OPERAND_A_WIDTH'(error_q);
    end else if (trk_filter_step == AID_MULTIPLY_STEP) begin
      filter_detect_multiply_a0 =
          OPERAND_A_WIDTH'($signed(carrier_integral_q[RATE_WIDTH-1:HALF_WIDTH]));
      filter_detect_multiply_b0 = OPERAND_B_WIDTH'(cfg_filter_clock_ratio);
      filter_detect_multiply_a1 = OPERAND_A_WIDTH'(carrier_integral_q[HALF_WIDTH-1:0]);
      filter_detect_multiply_b1 = OPERAND_B_WIDTH'(cfg_filter_clock_ratio);
    end
  end

  // Rate step of either loop, scaled by one gain shift at a time
  wide_t step_q;
  logic [SHIFT_WIDTH-1:0] gain_shift;
  logic [RATE_WIDTH-1:0] scaled;
  logic [RATE_WIDTH-1:0] proportional;

  always_comb begin
    unique case (1'b1)
      trk_filter_step == CARRIER_INTEGRAL_STEP:
      gain_shift = trk_filter_sequence ? cfg_filter_seq_carrier_ki_shift :
          cfg_filter_carrier_ki_shift;
      trk_filter_step == CARRIER_RATE_STEP:
      gain_shift = trk_filter_sequence ? cfg_filter_seq_carrier_kp_shift :
          cfg_filter_carrier_kp_shift;
      trk_filter_step == CLOCK_INTEGRAL_STEP:
      gain_shift = trk_filter_sequence ? cfg_filter_seq_clock_ki_shift : cfg_filter_clock_ki_shift;
      default:
      gain_shift = trk_filter_sequence ? cfg_filter_seq_clock_kp_shift : cfg_filter_clock_kp_shift;
    endcase
  end

  assign scaled = RATE_WIDTH'(step_q >>> gain_shift);

  // The last block of the sequence loads the integrators alone, because its
  // proportional terms would stay in the rates until the first data update.
  assign proportional = trk_filter_last ? '0 : scaled;

  always_ff @(posedge clk) begin
    if (trk_filter_step == CARRIER_STEP_STEP) begin
      if (trk_filter_sequence) begin
        step_q <= wide_t'(angle) <<< BLOCK_SHIFT;
      end else if (trk_filter_data) begin
        step_q <= wide_t'(angle) <<< DATA_SHIFT;
      end else begin
        step_q <= WIDE_WIDTH'(detect_filter_product0 >>> RECIP_SHIFT);
      end
    end
    if (trk_filter_step == TIMING_STEP_STEP) begin
      if (trk_filter_sequence) begin
        step_q <= wide_t'(error_q) <<< BLOCK_SHIFT;
      end else if (trk_filter_data) begin
        step_q <= wide_t'(error_q) <<< DATA_SHIFT;
      end else begin
        step_q <= WIDE_WIDTH'(detect_filter_product0 >>> RECIP_SHIFT);
      end
    end
  end

  // Carrier loop and the clock rate it implies
  logic [RATE_WIDTH-1:0] carrier_rate_q, aid_q;

  always_ff @(posedge clk) begin
    if (trk_filter_step == CARRIER_INTEGRAL_STEP) begin
      carrier_integral_q <= trk_filter_carrier_integral + scaled;
    end
    if (trk_filter_step == CARRIER_RATE_STEP) begin
      carrier_rate_q <= carrier_integral_q + proportional;
    end
    if (trk_filter_step == AID_STEP) begin
      aid_q <= RATE_WIDTH'(detect_filter_product0) +
          RATE_WIDTH'(detect_filter_product1[RATE_WIDTH-1:HALF_WIDTH]);
    end
  end

  // Clock error, then the clock loop
  logic [RATE_WIDTH-1:0] clock_integral_q, clock_rate_q;

  always_ff @(posedge clk) begin
    if (trk_filter_step == DIFFERENCE_STEP) begin
      scratch_q <= trk_filter_template - wide_t'(trk_filter_reference) -
          (((wide_t'(angle) <<< SLOPE_BITS) + wide_t'(angle)) >>> SLOPE_SHIFT);
    end
    if (trk_filter_step == ERROR_STEP) begin
      error_q <= saturate(scratch_q);
    end
    if (trk_filter_step == CLOCK_INTEGRAL_STEP) begin
      clock_integral_q <= trk_filter_clock_integral + scaled;
    end
    if (trk_filter_step == CLOCK_PARTIAL_STEP) begin
      scratch_q <= clock_integral_q + proportional;
    end
    if (trk_filter_step == CLOCK_RATE_STEP) begin
      clock_rate_q <= aid_q + RATE_WIDTH'(scratch_q);
    end
  end

  assign filter_trk_carrier_integral = carrier_integral_q;
  assign filter_trk_clock_integral = clock_integral_q;
  assign filter_trk_aid = aid_q;
  assign filter_trk_carrier_rate = carrier_rate_q;
  assign filter_trk_clock_rate = clock_rate_q;

endmodule
