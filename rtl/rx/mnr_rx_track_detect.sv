// Tracking phase and timing detectors

module mnr_rx_track_detect
  import mnr_pkg::*;
#(
    localparam int VALUE_WIDTH = 16,
    localparam int RAW_WIDTH = EST_WIDTH,
    localparam int REF_TAPS = 3,
    localparam int ANGLE_WIDTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic trk_detect_abort,
    input logic trk_detect_start,
    input logic signed [NUM_ANTENNAS-1:0][REF_TAPS-1:0][1:0][RAW_WIDTH-1:0] trk_detect_y,
    input logic signed [NUM_ANTENNAS-1:0][REF_TAPS-1:0][1:0][RAW_WIDTH-1:0] trk_detect_h,

    output logic                   detect_trk_carrier_valid,
    output logic                   detect_trk_timing_valid,
    output logic [ANGLE_WIDTH-1:0] detect_trk_angle,
    output logic                   detect_trk_negative
);

  localparam int PRODUCT_WIDTH = 2 * VALUE_WIDTH;
  localparam int PAIR_WIDTH = PRODUCT_WIDTH + 1;
  localparam int SUM_WIDTH = 36;
  localparam int CENTER = 1;
  localparam int I = 1;
  localparam int Q = 0;

  typedef logic signed [VALUE_WIDTH-1:0] value_t;
  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic signed [PAIR_WIDTH-1:0] pair_t;
  typedef logic signed [SUM_WIDTH-1:0] sum_t;

  typedef struct packed {
    product_t real_i;
    product_t real_q;
    product_t cross_q;
    product_t cross_i;
    product_t late_i;
    product_t late_q;
    product_t early_i;
    product_t early_q;
  } products_t;

  localparam int SHIFT_WIDTH = $clog2(RAW_WIDTH);

  typedef logic signed [RAW_WIDTH-1:0] raw_t;
  typedef raw_t [NUM_ANTENNAS-1:0][REF_TAPS-1:0][1:0] raw_taps_t;

  // Capture the record
  raw_taps_t raw_y_q, raw_h_q;
  logic shift_pending_q, scale_pending_q;

  always_ff @(posedge clk) begin
    if (trk_detect_start) begin
      raw_y_q <= trk_detect_y;
      raw_h_q <= trk_detect_h;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_pending_q <= 1'b0;
      scale_pending_q <= 1'b0;
    end else if (trk_detect_abort) begin
      shift_pending_q <= 1'b0;
      scale_pending_q <= 1'b0;
    end else begin
      shift_pending_q <= trk_detect_start;
      scale_pending_q <= shift_pending_q;
    end
  end

  // Find the shift that brings a set of values into 16 bits
  function automatic logic [SHIFT_WIDTH-1:0] fit_shift(input raw_taps_t values);
    logic [  RAW_WIDTH-1:0] combined;
    logic [SHIFT_WIDTH-1:0] shift;
    combined = '0;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      for (int tap = 0; tap < REF_TAPS; tap++) begin
        for (int part = 0; part < 2; part++) begin
          combined = combined | (values[antenna][tap][part] < 0 ? ~values[antenna][tap][part] :
              values[antenna][tap][part]);
        end
      end
    end
    shift = '0;
    for (int bit_index = VALUE_WIDTH - 1; bit_index < RAW_WIDTH; bit_index++) begin
      if (combined[bit_index]) begin
        shift = SHIFT_WIDTH'(bit_index - VALUE_WIDTH + 2);
      end
    end
    return shift;
  endfunction

  logic [SHIFT_WIDTH-1:0] y_shift_q, h_shift_q;

  always_ff @(posedge clk) begin
    if (shift_pending_q) begin
      y_shift_q <= fit_shift(raw_y_q);
      h_shift_q <= fit_shift(raw_h_q);
    end
  end

  // Scale both sets
  value_t y_q[NUM_ANTENNAS][REF_TAPS][2];
  value_t h_q[NUM_ANTENNAS][REF_TAPS][2];

  always_ff @(posedge clk) begin
    if (scale_pending_q) begin
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        for (int tap = 0; tap < REF_TAPS; tap++) begin
          for (int part = 0; part < 2; part++) begin
            y_q[antenna][tap][part] <= VALUE_WIDTH'(raw_y_q[antenna][tap][part] >>> y_shift_q);
            h_q[antenna][tap][part] <= VALUE_WIDTH'(raw_h_q[antenna][tap][part] >>> h_shift_q);
          end
        end
      end
    end
  end

  // Step through the terms, one antenna and tap a clock
  localparam int ANTENNA_WIDTH = NUM_ANTENNAS > 1 ? $clog2(NUM_ANTENNAS) : 1;
  localparam int TAP_INDEX_WIDTH = $clog2(REF_TAPS);

  logic running_q;
  logic [ANTENNA_WIDTH-1:0] antenna_q;
  logic [TAP_INDEX_WIDTH-1:0] tap_q;
  logic last_term;
  logic multiply_valid_p1, pair_valid_p2, accumulated_q, sums_valid_p4, timing_issue_p5;

  assign last_term = antenna_q == ANTENNA_WIDTH'(NUM_ANTENNAS - 1) &&
      tap_q == TAP_INDEX_WIDTH'(REF_TAPS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      antenna_q <= '0;
      tap_q <= '0;
      multiply_valid_p1 <= 1'b0;
      pair_valid_p2 <= 1'b0;
      accumulated_q <= 1'b0;
      sums_valid_p4 <= 1'b0;
      timing_issue_p5 <= 1'b0;
    end else if (trk_detect_abort) begin
      running_q <= 1'b0;
      antenna_q <= '0;
      tap_q <= '0;
      multiply_valid_p1 <= 1'b0;
      pair_valid_p2 <= 1'b0;
      accumulated_q <= 1'b0;
      sums_valid_p4 <= 1'b0;
      timing_issue_p5 <= 1'b0;
    end else begin
      if (scale_pending_q) begin
        running_q <= 1'b1;
        antenna_q <= '0;
        tap_q <= '0;
      end else if (running_q) begin
        running_q <= !last_term;
        if (tap_q == TAP_INDEX_WIDTH'(REF_TAPS - 1)) begin
          tap_q <= '0;
          antenna_q <= antenna_q + 1'b1;
        end else begin
          tap_q <= tap_q + 1'b1;
        end
      end
      multiply_valid_p1 <= running_q;
      pair_valid_p2 <= multiply_valid_p1;
      accumulated_q <= pair_valid_p2;
      sums_valid_p4 <= accumulated_q && !pair_valid_p2;
      timing_issue_p5 <= sums_valid_p4;
    end
  end

  // Multiply the samples of one term
  value_t term_y_i, term_y_q, term_h_i, term_h_q;
  value_t center_y_i, center_y_q, center_h_i, center_h_q;

  assign term_y_i   = y_q[antenna_q][tap_q][I];
  assign term_y_q   = y_q[antenna_q][tap_q][Q];
  assign term_h_i   = h_q[antenna_q][tap_q][I];
  assign term_h_q   = h_q[antenna_q][tap_q][Q];
  assign center_y_i = y_q[antenna_q][CENTER][I];
  assign center_y_q = y_q[antenna_q][CENTER][Q];
  assign center_h_i = h_q[antenna_q][CENTER][I];
  assign center_h_q = h_q[antenna_q][CENTER][Q];

  products_t products_p1;
  logic late_side_p1, early_side_p1;

  always_ff @(posedge clk) begin
    if (running_q) begin
      products_p1.real_i <= term_y_i * term_h_i;
      products_p1.real_q <= term_y_q * term_h_q;
      products_p1.cross_q <= term_y_q * term_h_i;
      products_p1.cross_i <= term_y_i * term_h_q;
      products_p1.late_i <= term_y_i * center_h_i;
      products_p1.late_q <= term_y_q * center_h_q;
      products_p1.early_i <= center_y_i * term_h_i;
      products_p1.early_q <= center_y_q * term_h_q;
      late_side_p1 <= tap_q == TAP_INDEX_WIDTH'(REF_TAPS - 1);
      early_side_p1 <= tap_q == '0;
    end
  end

  // Add the pairs
  pair_t carrier_i_p2, carrier_q_p2, late_p2, early_p2;
  logic late_side_p2, early_side_p2;

  always_ff @(posedge clk) begin
    if (multiply_valid_p1) begin
      carrier_i_p2 <= PAIR_WIDTH'(products_p1.real_i) + PAIR_WIDTH'(products_p1.real_q);
      carrier_q_p2 <= PAIR_WIDTH'(products_p1.cross_q) - PAIR_WIDTH'(products_p1.cross_i);
      late_p2 <= PAIR_WIDTH'(products_p1.late_i) + PAIR_WIDTH'(products_p1.late_q);
      early_p2 <= PAIR_WIDTH'(products_p1.early_i) + PAIR_WIDTH'(products_p1.early_q);
      late_side_p2 <= late_side_p1;
      early_side_p2 <= early_side_p1;
    end
  end

  // Accumulate the sums
  sum_t carrier_i_q, carrier_q_q, timing_q;

  always_ff @(posedge clk) begin
    if (pair_valid_p2) begin
      carrier_i_q <= (accumulated_q ? carrier_i_q : '0) + SUM_WIDTH'(carrier_i_p2);
      carrier_q_q <= (accumulated_q ? carrier_q_q : '0) + SUM_WIDTH'(carrier_q_p2);
      if (late_side_p2) begin
        timing_q <= (accumulated_q ? timing_q : '0) + SUM_WIDTH'(late_p2) - SUM_WIDTH'(early_p2);
      end else if (early_side_p2) begin
        timing_q <= (accumulated_q ? timing_q : '0) + SUM_WIDTH'(early_p2) - SUM_WIDTH'(late_p2);
      end else if (!accumulated_q) begin
        timing_q <= '0;
      end
    end
  end

  // Flip both vectors by the sign of the decision
  sum_t magnitude_p4, carrier_q_p4, timing_p4;
  logic cordic_valid;
  sum_t cordic_i, cordic_q;

  always_ff @(posedge clk) begin
    if (accumulated_q && !pair_valid_p2) begin
      magnitude_p4 <= carrier_i_q < 0 ? -carrier_i_q : carrier_i_q;
      carrier_q_p4 <= carrier_i_q < 0 ? -carrier_q_q : carrier_q_q;
      timing_p4 <= carrier_i_q < 0 ? -timing_q : timing_q;
      detect_trk_negative <= carrier_i_q < 0;
    end
  end

  assign cordic_valid = sums_valid_p4 || timing_issue_p5;
  assign cordic_i = magnitude_p4;
  assign cordic_q = timing_issue_p5 ? timing_p4 : carrier_q_p4;

  // Angles, carrier first
  logic angle_valid;
  logic angle_timing;

  mnr_rx_cordic #(
      .IN_WIDTH (SUM_WIDTH),
      .TAG_WIDTH(1)
  ) u_cordic (
      .clk             (clk),
      .rst_n           (rst_n),
      .acq_cordic_flush(trk_detect_abort),
      .acq_cordic_valid(cordic_valid),
      .acq_cordic_i    (cordic_i),
      .acq_cordic_q    (cordic_q),
      .acq_cordic_tag  (timing_issue_p5),
      .cordic_acq_valid(angle_valid),
      .cordic_acq_angle(detect_trk_angle),
      .cordic_acq_tag  (angle_timing)
  );

  assign detect_trk_carrier_valid = angle_valid && !angle_timing;
  assign detect_trk_timing_valid  = angle_valid && angle_timing;

endmodule
