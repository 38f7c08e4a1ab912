// Tracking phase and timing detectors

module mnr_rx_track_detect
  import mnr_pkg::*;
#(
    localparam int STEP_WIDTH = 6,
    localparam int Y_WIDTH = STS_EST_WIDTH,
    localparam int H_WIDTH = EST_WIDTH,
    localparam int REF_TAPS = 3,
    localparam int OPERAND_A_WIDTH = 17,
    localparam int OPERAND_B_WIDTH = 18,
    localparam int PRODUCT_WIDTH = OPERAND_A_WIDTH + OPERAND_B_WIDTH,
    localparam int ANGLE_WIDTH = 16
) (
    input logic clk,

    input logic                                                           trk_detect_start,
    input logic        [  STEP_WIDTH-1:0]                                 trk_detect_step,
    input logic signed [NUM_ANTENNAS-1:0][REF_TAPS-1:0][1:0][Y_WIDTH-1:0] trk_detect_y,
    input logic signed [NUM_ANTENNAS-1:0][REF_TAPS-1:0][1:0][H_WIDTH-1:0] trk_detect_h,

    input logic signed [OPERAND_A_WIDTH-1:0] trk_detect_multiply_a0,
    input logic signed [OPERAND_B_WIDTH-1:0] trk_detect_multiply_b0,
    input logic signed [OPERAND_A_WIDTH-1:0] trk_detect_multiply_a1,
    input logic signed [OPERAND_B_WIDTH-1:0] trk_detect_multiply_b1,

    output logic signed [PRODUCT_WIDTH-1:0] detect_trk_product0,
    output logic signed [PRODUCT_WIDTH-1:0] detect_trk_product1,
    output logic        [  ANGLE_WIDTH-1:0] detect_trk_angle,
    output logic                            detect_trk_negative,
    output logic                            detect_trk_wide,
    output logic signed [  ANGLE_WIDTH-1:0] detect_trk_carrier_angle
);

  localparam int VALUE_WIDTH = 16;
  localparam int SUM_WIDTH = 36;
  localparam int SHIFT_WIDTH = $clog2(H_WIDTH);
  localparam int I = 1;
  localparam int Q = 0;

  // Steps of the update, counted from the record
  localparam int TERM_STEP = 2;
  localparam int TERM_COUNT = 20;
  localparam int TERM_INDEX_WIDTH = $clog2(TERM_COUNT);
  localparam int PAIR_STEP = TERM_STEP + 2;
  localparam int ADD_STEP = TERM_STEP + 3;
  localparam int CARRIER_LOAD_STEP = 17;
  localparam int TIMING_LOAD_STEP = CARRIER_LOAD_STEP + CORDIC_ITERATIONS + 1;
  localparam int ITERATIONS = CORDIC_ITERATIONS;
  localparam int ITERATION_WIDTH = $clog2(ITERATIONS);

  typedef logic signed [Y_WIDTH-1:0] y_t;
  typedef logic signed [H_WIDTH-1:0] h_t;
  typedef logic signed [VALUE_WIDTH-1:0] value_t;
  typedef logic signed [SUM_WIDTH-1:0] sum_t;
  typedef y_t [NUM_ANTENNAS-1:0][REF_TAPS-1:0][1:0] y_taps_t;
  typedef h_t [NUM_ANTENNAS-1:0][REF_TAPS-1:0][1:0] h_taps_t;

  typedef enum logic [1:0] {
    TARGET_CARRIER_I = 2'd0,
    TARGET_CARRIER_Q = 2'd1,
    TARGET_TIMING = 2'd2
  } target_t;

  typedef struct packed {
    logic antenna;
    logic [1:0] y_tap;
    logic [1:0] h_tap;
    logic quadrature;
    target_t target;
    logic subtract;
    logic first;
  } term_t;

  // Terms of the sums, both carrier sums before the timing sum
  // Each term is Re(y, h), or the cross product y_Q h_I - y_I h_Q for c_Q.
  localparam term_t TERMS[TERM_COUNT] = '{
      '{1'b0, 2'd0, 2'd0, 1'b0, TARGET_CARRIER_I, 1'b0, 1'b1},
      '{1'b0, 2'd1, 2'd1, 1'b0, TARGET_CARRIER_I, 1'b0, 1'b0},
      '{1'b0, 2'd2, 2'd2, 1'b0, TARGET_CARRIER_I, 1'b0, 1'b0},
      '{1'b0, 2'd0, 2'd0, 1'b1, TARGET_CARRIER_Q, 1'b0, 1'b1},
      '{1'b0, 2'd1, 2'd1, 1'b1, TARGET_CARRIER_Q, 1'b0, 1'b0},
      '{1'b0, 2'd2, 2'd2, 1'b1, TARGET_CARRIER_Q, 1'b0, 1'b0},
      '{1'b1, 2'd0, 2'd0, 1'b0, TARGET_CARRIER_I, 1'b0, 1'b0},
      '{1'b1, 2'd1, 2'd1, 1'b0, TARGET_CARRIER_I, 1'b0, 1'b0},
      '{1'b1, 2'd2, 2'd2, 1'b0, TARGET_CARRIER_I, 1'b0, 1'b0},
      '{1'b1, 2'd0, 2'd0, 1'b1, TARGET_CARRIER_Q, 1'b0, 1'b0},
      '{1'b1, 2'd1, 2'd1, 1'b1, TARGET_CARRIER_Q, 1'b0, 1'b0},
      '{1'b1, 2'd2, 2'd2, 1'b1, TARGET_CARRIER_Q, 1'b0, 1'b0},
      '{1'b0, 2'd1, 2'd0, 1'b0, TARGET_TIMING, 1'b0, 1'b1},
      '{1'b0, 2'd1, 2'd2, 1'b0, TARGET_TIMING, 1'b1, 1'b0},
      '{1'b0, 2'd2, 2'd1, 1'b0, TARGET_TIMING, 1'b0, 1'b0},
      '{1'b0, 2'd0, 2'd1, 1'b0, TARGET_TIMING, 1'b1, 1'b0},
      '{1'b1, 2'd1, 2'd0, 1'b0, TARGET_TIMING, 1'b0, 1'b0},
      '{1'b1, 2'd1, 2'd2, 1'b0, TARGET_TIMING, 1'b1, 1'b0},
      '{1'b1, 2'd2, 2'd1, 1'b0, TARGET_TIMING, 1'b0, 1'b0},
      '{1'b1, 2'd0, 2'd1, 1'b0, TARGET_TIMING, 1'b1, 1'b0}
  };

  // Capture the record
  // H is read in place from the estimate register, which holds still until the
  // last term because estimator records come at least 82 clocks apart.
  y_taps_t record_y_q;
  h_taps_t record_h_q;

  assign record_h_q = trk_detect_h;

  always_ff @(posedge clk) begin
    if (trk_detect_start) begin
      record_y_q <= trk_detect_y;
    end
  end

  // Find the shift that brings a set of values into 16 bits
  function automatic logic [SHIFT_WIDTH-1:0] fit_shift(input logic [H_WIDTH-1:0] combined);
    logic [SHIFT_WIDTH-1:0] shift;
    shift = '0;
    for (int bit_index = VALUE_WIDTH - 1; bit_index < H_WIDTH; bit_index++) begin
      if (combined[bit_index]) begin
        shift = SHIFT_WIDTH'(bit_index - VALUE_WIDTH + 2);
      end
    end
    return shift;
  endfunction

  logic [H_WIDTH-1:0] y_combined, h_combined;
  logic [SHIFT_WIDTH-1:0] y_shift_q, h_shift_q;

  always_comb begin
    y_combined = '0;
    h_combined = '0;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      for (int tap = 0; tap < REF_TAPS; tap++) begin
        for (int part = 0; part < 2; part++) begin
          y_t y_value;
          h_t h_value;
          y_value = record_y_q[antenna][tap][part];
          h_value = record_h_q[antenna][tap][part];
          y_value = y_value < 0 ? ~y_value : y_value;
          y_combined = y_combined | H_WIDTH'(y_value);
          h_combined = h_combined | (h_value < 0 ? ~h_value : h_value);
        end
      end
    end
  end

  // Both sets hold still from the clock after the record, so the shifts are
  // taken every clock.
  always_ff @(posedge clk) begin
    y_shift_q <= fit_shift(y_combined);
    h_shift_q <= fit_shift(h_combined);
  end

  // Scale the operands of one term
  function automatic term_t term_at(input logic [STEP_WIDTH-1:0] step,
                                    input logic [STEP_WIDTH-1:0] first_step);
    logic [STEP_WIDTH-1:0] index;
    index = step - first_step;
    return index < STEP_WIDTH'(TERM_COUNT) ? TERMS[TERM_INDEX_WIDTH'(index)] : '0;
  endfunction

  logic term_valid, add_valid;
  // Each stage reads only its own fields of the term.
  // verilator lint_off UNUSEDSIGNAL
  term_t term, pair_term, add_term;
  // verilator lint_on UNUSEDSIGNAL

  assign term_valid = trk_detect_step >= STEP_WIDTH'(TERM_STEP) &&
      trk_detect_step < STEP_WIDTH'(TERM_STEP + TERM_COUNT);
  assign add_valid = trk_detect_step >= STEP_WIDTH'(ADD_STEP) &&
      trk_detect_step < STEP_WIDTH'(ADD_STEP + TERM_COUNT);
  assign term = term_at(trk_detect_step, STEP_WIDTH'(TERM_STEP));
  assign pair_term = term_at(trk_detect_step, STEP_WIDTH'(PAIR_STEP));
  assign add_term = term_at(trk_detect_step, STEP_WIDTH'(ADD_STEP));

  value_t term_y_i, term_y_q, term_h_i, term_h_q;

  assign term_y_i = VALUE_WIDTH'(record_y_q[term.antenna][term.y_tap][I] >>> y_shift_q);
  assign term_y_q = VALUE_WIDTH'(record_y_q[term.antenna][term.y_tap][Q] >>> y_shift_q);
  assign term_h_i = VALUE_WIDTH'(record_h_q[term.antenna][term.h_tap][I] >>> h_shift_q);
  assign term_h_q = VALUE_WIDTH'(record_h_q[term.antenna][term.h_tap][Q] >>> h_shift_q);

  // Load the multipliers, from a term or from the loop filter
  logic signed [OPERAND_A_WIDTH-1:0] multiply_a0_q, multiply_a1_q;
  logic signed [OPERAND_B_WIDTH-1:0] multiply_b0_q, multiply_b1_q;

  always_ff @(posedge clk) begin
    if (term_valid) begin
      multiply_a0_q <= OPERAND_A_WIDTH'(term.quadrature ? term_y_q : term_y_i);
      multiply_b0_q <= OPERAND_B_WIDTH'(term_h_i);
      multiply_a1_q <= OPERAND_A_WIDTH'(term.quadrature ? term_y_i : term_y_q);
      multiply_b1_q <= OPERAND_B_WIDTH'(term_h_q);
    end else begin
      multiply_a0_q <= trk_detect_multiply_a0;
      multiply_b0_q <= trk_detect_multiply_b0;
      multiply_a1_q <= trk_detect_multiply_a1;
      multiply_b1_q <= trk_detect_multiply_b1;
    end
  end

  // Multiply
  always_ff @(posedge clk) begin
    detect_trk_product0 <= multiply_a0_q * multiply_b0_q;
    detect_trk_product1 <= multiply_a1_q * multiply_b1_q;
  end

  // Add the pair
  sum_t pair_q;

  always_ff @(posedge clk) begin
    pair_q <= pair_term.quadrature ?
        SUM_WIDTH'(detect_trk_product0) - SUM_WIDTH'(detect_trk_product1) :
        SUM_WIDTH'(detect_trk_product0) + SUM_WIDTH'(detect_trk_product1);
  end

  // Accumulate c_I, c_Q and E through one adder
  sum_t carrier_i_q, carrier_q_q, timing_q;
  sum_t add_base, add_sum;

  always_comb begin
    unique case (add_term.target)
      TARGET_CARRIER_I: add_base = carrier_i_q;
      TARGET_CARRIER_Q: add_base = carrier_q_q;
      default: add_base = timing_q;
    endcase
    if (add_term.first) begin
      add_base = '0;
    end
    add_sum = add_term.subtract ? add_base - pair_q : add_base + pair_q;
  end

  always_ff @(posedge clk) begin
    if (add_valid) begin
      unique case (add_term.target)
        TARGET_CARRIER_I: carrier_i_q <= add_sum;
        TARGET_CARRIER_Q: carrier_q_q <= add_sum;
        default: timing_q <= add_sum;
      endcase
    end
  end

  // Flip the vector by the sign of the decision
  // The magnitude of c_I stays below 2^34, so the negations cannot overflow and
  // the flipped vector never needs the CORDIC's fold of the left half-plane.
  logic load_carrier, load_timing;
  sum_t load_other, magnitude_i, flipped_q;

  assign load_carrier = trk_detect_step == STEP_WIDTH'(CARRIER_LOAD_STEP);
  assign load_timing  = trk_detect_step == STEP_WIDTH'(TIMING_LOAD_STEP);
  assign load_other   = load_carrier ? carrier_q_q : timing_q;
  assign magnitude_i  = carrier_i_q < 0 ? -carrier_i_q : carrier_i_q;
  assign flipped_q    = carrier_i_q < 0 ? -load_other : load_other;

  always_ff @(posedge clk) begin
    if (load_carrier) begin
      detect_trk_negative <= carrier_i_q < 0;
    end
  end

  // Schedule the iterations, one a clock
  // Between the two vectors the iterations run on, and nothing reads them.
  logic last_iteration;
  logic [ITERATION_WIDTH-1:0] iteration;

  assign iteration = ITERATION_WIDTH'(trk_detect_step - STEP_WIDTH'(
      trk_detect_step > STEP_WIDTH'(TIMING_LOAD_STEP) ? TIMING_LOAD_STEP + 1 : CARRIER_LOAD_STEP + 1));
  assign last_iteration = trk_detect_step == STEP_WIDTH'(CARRIER_LOAD_STEP + ITERATIONS) ||
      trk_detect_step == STEP_WIDTH'(TIMING_LOAD_STEP + ITERATIONS);

  // Take the angle, rounded with the last iteration
  mnr_cordic_stage #(
      .IN_WIDTH(SUM_WIDTH)
  ) u_cordic (
      .clk                    (clk),
      .client_cordic_load     (load_carrier || load_timing),
      .client_cordic_i        (magnitude_i),
      .client_cordic_q        (flipped_q),
      .client_cordic_rotate   (1'b1),
      .client_cordic_iteration(iteration),
      .client_cordic_round    (last_iteration),
      .cordic_client_angle    (detect_trk_angle)
  );

  // Flag a carrier error beyond 3/16 turn and keep theta_c, in the clock after it
  localparam int WIDE_STEP = CARRIER_LOAD_STEP + ITERATIONS + 1;
  localparam logic signed [ANGLE_WIDTH-1:0] WIDE_LIMIT = ANGLE_WIDTH'(3 * 2 ** (ANGLE_WIDTH - 4));

  logic signed [ANGLE_WIDTH-1:0] carrier_angle;

  assign carrier_angle = detect_trk_angle;

  always_ff @(posedge clk) begin
    if (trk_detect_step == STEP_WIDTH'(WIDE_STEP)) begin
      detect_trk_wide <= carrier_angle > WIDE_LIMIT || carrier_angle < -WIDE_LIMIT;
      detect_trk_carrier_angle <= carrier_angle;
    end
  end

endmodule
