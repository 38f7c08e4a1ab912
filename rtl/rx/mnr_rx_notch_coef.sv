// Notch coefficient generator

module mnr_rx_notch_coef
  import mnr_rx_notch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NOTCH_ANGLE_WIDTH-1:0] adapt_coef_angle_q,
    input logic [                  3:0] adapt_coef_pole_shift_q,

    output mnr_notch_coef_t coef_adapt_zero_p10,
    output mnr_notch_coef_t coef_notch_zero_p11,
    output mnr_notch_coef_t coef_notch_pole_p13,
    output mnr_notch_coef_t coef_notch_pole2_p13,
    output mnr_notch_coef_t coef_notch_pole3_p16,
    output mnr_notch_coef_t coef_notch_pole6_p17
);

  localparam int ITERATIONS = 16;
  localparam int STAGES = ITERATIONS / 2;
  localparam int TURN_WIDTH = NOTCH_ANGLE_WIDTH + 1;
  localparam int WORK_WIDTH = 21;
  localparam int WORK_FRACTION = 18;
  localparam int ROUND_BITS = WORK_FRACTION - NOTCH_COEF_FRACTION;
  localparam int PRODUCT_WIDTH = 2 * NOTCH_COEF_WIDTH;
  localparam int PRODUCT_SUM_WIDTH = PRODUCT_WIDTH + 1;
  localparam int SHIFTED_WIDTH = NOTCH_COEF_WIDTH + 1;

  // The start vector is 2^18 / 1.6467602581, so the gain of the 16 iterations is cancelled
  localparam logic signed [WORK_WIDTH-1:0] START_X = WORK_WIDTH'(159188);

  localparam logic signed [WORK_WIDTH-1:0] OUTPUT_ROUND = WORK_WIDTH'(1) <<< (ROUND_BITS - 1);
  localparam logic signed [PRODUCT_SUM_WIDTH-1:0] PRODUCT_ROUND =
      PRODUCT_SUM_WIDTH'(1) <<< (NOTCH_COEF_FRACTION - 1);

  // atan(2^-i) in 2^-20 turn, rounded
  localparam logic [ITERATIONS-1:0][TURN_WIDTH-1:0] ATAN_TABLE = {
    21'd5,
    21'd10,
    21'd20,
    21'd41,
    21'd81,
    21'd163,
    21'd326,
    21'd652,
    21'd1304,
    21'd2607,
    21'd5213,
    21'd10417,
    21'd20753,
    21'd40884,
    21'd77376,
    21'd131072
  };

  typedef struct packed {
    logic negate;
    logic [3:0] pole_shift;
    logic signed [WORK_WIDTH-1:0] x;
    logic signed [WORK_WIDTH-1:0] y;
    logic signed [TURN_WIDTH-1:0] z;
  } rotation_t;

  typedef struct packed {
    logic signed [PRODUCT_WIDTH-1:0] ii;
    logic signed [PRODUCT_WIDTH-1:0] qq;
    logic signed [PRODUCT_WIDTH-1:0] iq;
    logic signed [PRODUCT_WIDTH-1:0] qi;
  } products_t;

  // One CORDIC iteration towards z = 0
  function automatic rotation_t rotate(input rotation_t state, input int step);
    rotation_t next;
    next = state;
    if (!state.z[TURN_WIDTH-1]) begin
      next.x = state.x - (state.y >>> step);
      next.y = state.y + (state.x >>> step);
      next.z = state.z - $signed(ATAN_TABLE[step]);
    end else begin
      next.x = state.x + (state.y >>> step);
      next.y = state.y - (state.x >>> step);
      next.z = state.z + $signed(ATAN_TABLE[step]);
    end
    return next;
  endfunction

  function automatic products_t multiply(input mnr_notch_coef_t a, input mnr_notch_coef_t b);
    products_t result;
    result.ii = a.i * b.i;
    result.qq = a.q * b.q;
    result.iq = a.i * b.q;
    result.qi = a.q * b.i;
    return result;
  endfunction

  // Sum the partial products and round half up, the result always fits
  function automatic mnr_notch_coef_t combine(input products_t products);
    logic signed [PRODUCT_SUM_WIDTH-1:0] real_sum, imag_sum;
    mnr_notch_coef_t result;
    real_sum = PRODUCT_SUM_WIDTH'(products.ii) - PRODUCT_SUM_WIDTH'(products.qq) + PRODUCT_ROUND;
    imag_sum = PRODUCT_SUM_WIDTH'(products.iq) + PRODUCT_SUM_WIDTH'(products.qi) + PRODUCT_ROUND;
    result.i = NOTCH_COEF_WIDTH'(real_sum >>> NOTCH_COEF_FRACTION);
    result.q = NOTCH_COEF_WIDTH'(imag_sum >>> NOTCH_COEF_FRACTION);
    return result;
  endfunction

  // Fold the phase into the right half-plane
  logic [NOTCH_ANGLE_WIDTH-1:0] angle;
  logic folded;
  rotation_t [STAGES:0] rotation_p;

  assign angle  = adapt_coef_angle_q;
  assign folded = angle[NOTCH_ANGLE_WIDTH-1] ^ angle[NOTCH_ANGLE_WIDTH-2];

  // Reset the pole shift to a legal value, so the cleared coefficients stay zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotation_p[0] <= '0;
      rotation_p[0].pole_shift <= 4'(NOTCH_POLE_SHIFT_MAX);
    end else begin
      rotation_p[0].negate <= folded;
      rotation_p[0].pole_shift <= adapt_coef_pole_shift_q;
      rotation_p[0].x <= START_X;
      rotation_p[0].y <= '0;
      rotation_p[0].z <= TURN_WIDTH'($signed(
          {angle[NOTCH_ANGLE_WIDTH-1] ^ folded, angle[NOTCH_ANGLE_WIDTH-2:0]}
      ));
    end
  end

  // Rotate, two iterations a stage
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rotation_p[stage+1] <= '0;
        rotation_p[stage+1].pole_shift <= 4'(NOTCH_POLE_SHIFT_MAX);
      end else begin
        rotation_p[stage+1] <= rotate(rotate(rotation_p[stage], 2 * stage), 2 * stage + 1);
      end
    end
  end

  // Round to the coefficient format and undo the fold
  logic signed [WORK_WIDTH-1:0] rounded_x, rounded_y;
  logic [3:0] pole_shift_p10;
  mnr_notch_coef_t zero_p10;

  assign rounded_x = (rotation_p[STAGES].x + OUTPUT_ROUND) >>> ROUND_BITS;
  assign rounded_y = (rotation_p[STAGES].y + OUTPUT_ROUND) >>> ROUND_BITS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_p10 <= '0;
      pole_shift_p10 <= 4'(NOTCH_POLE_SHIFT_MAX);
    end else begin
      zero_p10.i <= NOTCH_COEF_WIDTH'(rotation_p[STAGES].negate ? -rounded_x : rounded_x);
      zero_p10.q <= NOTCH_COEF_WIDTH'(rotation_p[STAGES].negate ? -rounded_y : rounded_y);
      pole_shift_p10 <= rotation_p[STAGES].pole_shift;
    end
  end

  // Pull the pole inside the unit circle by 2^-k
  function automatic logic signed [NOTCH_COEF_WIDTH-1:0] shrink(
      input logic signed [NOTCH_COEF_WIDTH-1:0] value, input logic [3:0] shift);
    logic signed [SHIFTED_WIDTH-1:0] half, rounded;
    half = SHIFTED_WIDTH'(1) <<< (shift - 1'b1);
    rounded = (SHIFTED_WIDTH'(value) + half) >>> shift;
    return NOTCH_COEF_WIDTH'(SHIFTED_WIDTH'(value) - rounded);
  endfunction

  mnr_notch_coef_t zero_p11, pole_p11, pole_p12, pole_p13;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_p11 <= '0;
      pole_p11 <= '0;
      pole_p12 <= '0;
      pole_p13 <= '0;
    end else begin
      zero_p11   <= zero_p10;
      pole_p11.i <= shrink(zero_p10.i, pole_shift_p10);
      pole_p11.q <= shrink(zero_p10.q, pole_shift_p10);
      pole_p12   <= pole_p11;
      pole_p13   <= pole_p12;
    end
  end

  // Powers two, three and six
  products_t square_p12, cube_p14, sixth_p16;
  mnr_notch_coef_t pole2_p13, pole3_p15, pole3_p16, pole6_p17;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_p12 <= '0;
      pole2_p13  <= '0;
      cube_p14   <= '0;
      pole3_p15  <= '0;
      pole3_p16  <= '0;
      sixth_p16  <= '0;
      pole6_p17  <= '0;
    end else begin
      square_p12 <= multiply(pole_p11, pole_p11);
      pole2_p13  <= combine(square_p12);
      cube_p14   <= multiply(pole2_p13, pole_p13);
      pole3_p15  <= combine(cube_p14);
      pole3_p16  <= pole3_p15;
      sixth_p16  <= multiply(pole3_p15, pole3_p15);
      pole6_p17  <= combine(sixth_p16);
    end
  end

  assign coef_adapt_zero_p10  = zero_p10;
  assign coef_notch_zero_p11  = zero_p11;
  assign coef_notch_pole_p13  = pole_p13;
  assign coef_notch_pole2_p13 = pole2_p13;
  assign coef_notch_pole3_p16 = pole3_p16;
  assign coef_notch_pole6_p17 = pole6_p17;

endmodule
