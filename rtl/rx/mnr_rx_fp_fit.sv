// First-path fraction, angle and timestamp

module mnr_rx_fp_fit
  import mnr_pkg::*;
#(
    parameter  int POWER_WIDTH = 32,
    localparam int ANGLE_WIDTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                         fp_fit_flush,
    input logic                         fp_fit_start,
    input logic      [   TAP_WIDTH-1:0] fp_fit_tap,
    input logic      [ POWER_WIDTH-1:0] fp_fit_power_prev,
    input logic      [ POWER_WIDTH-1:0] fp_fit_power,
    input logic      [ POWER_WIDTH-1:0] fp_fit_power_next,
    input mnr_iq27_t [NUM_ANTENNAS-1:0] fp_fit_h,
    input logic      [  TIME_WIDTH-1:0] fp_fit_rmarker,
    input logic      [            15:0] fp_fit_ant_delay,
    input logic      [ ANGLE_WIDTH-1:0] fp_fit_angle_offset,

    output logic                           fit_fp_done,
    output logic [UNIT_FRACTION_WIDTH-1:0] fit_fp_fraction,
    output logic [        ANGLE_WIDTH-1:0] fit_fp_angle,
    output logic [         TIME_WIDTH-1:0] fit_fp_timestamp
);

  localparam int NUMERATOR_WIDTH = POWER_WIDTH + 2;
  localparam int DENOMINATOR_WIDTH = POWER_WIDTH + 4;
  localparam int REMAINDER_WIDTH = DENOMINATOR_WIDTH + 1;
  localparam int STEP_WIDTH = $clog2(UNIT_FRACTION_WIDTH + 1);
  localparam int NORM_WIDTH = 16;
  localparam int NORM_SHIFT_WIDTH = $clog2(EST_WIDTH);
  localparam int PRODUCT_WIDTH = 2 * NORM_WIDTH;
  localparam int CORDIC_WIDTH = PRODUCT_WIDTH + 1;
  localparam int OFFSET_WIDTH = TAP_WIDTH + UNIT_FRACTION_WIDTH + 2;
  localparam logic [UNIT_FRACTION_WIDTH-1:0] QUOTIENT_MAX = '1;
  localparam logic [UNIT_FRACTION_WIDTH-1:0] LATE_LIMIT = QUOTIENT_MAX >> 1;
  localparam logic [UNIT_FRACTION_WIDTH-1:0] EARLY_LIMIT = LATE_LIMIT + 1'b1;

  typedef enum logic [3:0] {
    FIT_IDLE,
    FIT_SETUP,
    FIT_CLASSIFY,
    FIT_DIVIDE,
    FIT_LIMIT,
    FIT_OFFSET,
    FIT_STAMP,
    FIT_WAIT
  } fit_state_t;

  fit_state_t fit_state_q;
  logic [TAP_WIDTH-1:0] tap_q;
  logic signed [NUMERATOR_WIDTH-1:0] numerator_q;
  logic early_q;
  logic signed [DENOMINATOR_WIDTH-1:0] denominator_q;
  logic signed [REMAINDER_WIDTH-1:0] remainder_q;
  logic signed [REMAINDER_WIDTH-1:0] doubled;
  logic [UNIT_FRACTION_WIDTH-1:0] quotient_q;
  logic [UNIT_FRACTION_WIDTH-1:0] fraction_q;
  logic [STEP_WIDTH-1:0] step_q;
  logic signed [OFFSET_WIDTH-1:0] offset_q;
  logic stamp_ready_q;

  logic [NUM_ANTENNAS-1:0][EST_WIDTH-1:0] spread;
  logic [NUM_ANTENNAS-1:0][NORM_SHIFT_WIDTH-1:0] norm_shift;
  logic norm_valid_p1;
  mnr_iq27_t [NUM_ANTENNAS-1:0] h_p1;
  logic [NUM_ANTENNAS-1:0][NORM_SHIFT_WIDTH-1:0] norm_shift_p1;
  logic norm_valid_p2;
  logic signed [NORM_WIDTH-1:0] norm_i_p2[NUM_ANTENNAS];
  logic signed [NORM_WIDTH-1:0] norm_q_p2[NUM_ANTENNAS];
  logic product_valid_p3;
  logic signed [PRODUCT_WIDTH-1:0] product_p3[4];
  logic cordic_valid_p4;
  logic signed [CORDIC_WIDTH-1:0] cordic_i_p4;
  logic signed [CORDIC_WIDTH-1:0] cordic_q_p4;
  logic cordic_valid;
  // Only one request is in flight, so the tag carries nothing
  // verilator lint_off UNUSEDSIGNAL
  logic cordic_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic [ANGLE_WIDTH-1:0] cordic_angle;
  logic angle_ready_q;

  // Find the shift that brings each antenna into 16 bits
  // Each antenna is scaled on its own, which keeps the angle of the product.
  always_comb begin
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      spread[a] = (fp_fit_h[a].i ^ {EST_WIDTH{fp_fit_h[a].i[EST_WIDTH-1]}})
                | (fp_fit_h[a].q ^ {EST_WIDTH{fp_fit_h[a].q[EST_WIDTH-1]}});
      norm_shift[a] = '0;
      for (int b = NORM_WIDTH - 1; b < EST_WIDTH; b++) begin
        if (spread[a][b]) begin
          norm_shift[a] = NORM_SHIFT_WIDTH'(b - NORM_WIDTH + 2);
        end
      end
    end
  end

  // Angle pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_p1    <= 1'b0;
      norm_valid_p2    <= 1'b0;
      product_valid_p3 <= 1'b0;
      cordic_valid_p4  <= 1'b0;
    end else if (fp_fit_flush) begin
      norm_valid_p1    <= 1'b0;
      norm_valid_p2    <= 1'b0;
      product_valid_p3 <= 1'b0;
      cordic_valid_p4  <= 1'b0;
    end else begin
      norm_valid_p1    <= fp_fit_start;
      norm_valid_p2    <= norm_valid_p1;
      product_valid_p3 <= norm_valid_p2;
      cordic_valid_p4  <= product_valid_p3;
    end
  end

  always_ff @(posedge clk) begin
    if (fp_fit_start) begin
      h_p1 <= fp_fit_h;
      norm_shift_p1 <= norm_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (norm_valid_p1) begin
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        norm_i_p2[a] <= NORM_WIDTH'(h_p1[a].i >>> norm_shift_p1[a]);
        norm_q_p2[a] <= NORM_WIDTH'(h_p1[a].q >>> norm_shift_p1[a]);
      end
    end
  end

  // Multiply antenna 0 by the conjugate of antenna 1
  always_ff @(posedge clk) begin
    if (norm_valid_p2) begin
      product_p3[0] <= norm_i_p2[0] * norm_i_p2[1];
      product_p3[1] <= norm_q_p2[0] * norm_q_p2[1];
      product_p3[2] <= norm_q_p2[0] * norm_i_p2[1];
      product_p3[3] <= norm_i_p2[0] * norm_q_p2[1];
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid_p3) begin
      cordic_i_p4 <= CORDIC_WIDTH'(product_p3[0]) + CORDIC_WIDTH'(product_p3[1]);
      cordic_q_p4 <= CORDIC_WIDTH'(product_p3[2]) - CORDIC_WIDTH'(product_p3[3]);
    end
  end

  mnr_rx_cordic #(
      .IN_WIDTH (CORDIC_WIDTH),
      .TAG_WIDTH(1)
  ) u_cordic (
      .clk             (clk),
      .rst_n           (rst_n),
      .acq_cordic_flush(fp_fit_flush),
      .acq_cordic_valid(cordic_valid_p4),
      .acq_cordic_i    (cordic_i_p4),
      .acq_cordic_q    (cordic_q_p4),
      .acq_cordic_tag  (1'b0),
      .cordic_acq_valid(cordic_valid),
      .cordic_acq_angle(cordic_angle),
      .cordic_acq_tag  (cordic_tag)
  );

  // Remove the calibration offset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_ready_q <= 1'b0;
    end else if (fp_fit_flush || fp_fit_start || fit_fp_done) begin
      angle_ready_q <= 1'b0;
    end else if (cordic_valid) begin
      angle_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cordic_valid) begin
      fit_fp_angle <= cordic_angle - fp_fit_angle_offset;
    end
  end

  // Fraction and timestamp sequence
  assign doubled = remainder_q <<< 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_state_q <= FIT_IDLE;
      step_q <= '0;
      stamp_ready_q <= 1'b0;
    end else if (fp_fit_flush) begin
      fit_state_q <= FIT_IDLE;
      step_q <= '0;
      stamp_ready_q <= 1'b0;
    end else begin
      case (fit_state_q)
        FIT_IDLE: begin
          if (fp_fit_start) begin
            fit_state_q <= FIT_SETUP;
          end
        end
        FIT_SETUP: fit_state_q <= FIT_CLASSIFY;
        FIT_CLASSIFY: begin
          step_q <= STEP_WIDTH'(UNIT_FRACTION_WIDTH);
          if (numerator_q != '0 && denominator_q > 0
              && REMAINDER_WIDTH'(numerator_q) < REMAINDER_WIDTH'(denominator_q)) begin
            fit_state_q <= FIT_DIVIDE;
          end else begin
            fit_state_q <= FIT_LIMIT;
          end
        end
        FIT_DIVIDE: begin
          step_q <= step_q - 1'b1;
          if (step_q == STEP_WIDTH'(1)) begin
            fit_state_q <= FIT_LIMIT;
          end
        end
        FIT_LIMIT: fit_state_q <= FIT_OFFSET;
        FIT_OFFSET: fit_state_q <= FIT_STAMP;
        FIT_STAMP: begin
          stamp_ready_q <= 1'b1;
          fit_state_q   <= FIT_WAIT;
        end
        FIT_WAIT: begin
          if (fit_fp_done) begin
            stamp_ready_q <= 1'b0;
            fit_state_q   <= FIT_IDLE;
          end
        end
        default: fit_state_q <= FIT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (fit_state_q)
      FIT_IDLE: begin
        if (fp_fit_start) begin
          tap_q <= fp_fit_tap;
          numerator_q <= NUMERATOR_WIDTH'(fp_fit_power_next) - NUMERATOR_WIDTH'(fp_fit_power_prev);
          denominator_q <= DENOMINATOR_WIDTH'(fp_fit_power) + DENOMINATOR_WIDTH'(fp_fit_power)
              - DENOMINATOR_WIDTH'(fp_fit_power_prev) - DENOMINATOR_WIDTH'(fp_fit_power_next);
        end
      end
      FIT_SETUP: begin
        denominator_q <= denominator_q <<< 1;
        early_q <= numerator_q < 0;
        if (numerator_q < 0) begin
          numerator_q <= -numerator_q;
        end
      end
      FIT_CLASSIFY: begin
        remainder_q <= REMAINDER_WIDTH'(numerator_q);
        quotient_q  <= '0;
        if (numerator_q != '0 && (denominator_q <= 0
            || REMAINDER_WIDTH'(numerator_q) >= REMAINDER_WIDTH'(denominator_q))) begin
          quotient_q <= QUOTIENT_MAX;
        end
      end
      FIT_DIVIDE: begin
        if (doubled >= REMAINDER_WIDTH'(denominator_q)) begin
          remainder_q <= doubled - REMAINDER_WIDTH'(denominator_q);
          quotient_q  <= {quotient_q[UNIT_FRACTION_WIDTH-2:0], 1'b1};
        end else begin
          remainder_q <= doubled;
          quotient_q  <= {quotient_q[UNIT_FRACTION_WIDTH-2:0], 1'b0};
        end
      end
      FIT_LIMIT: begin
        if (early_q) begin
          fraction_q <= -((quotient_q > EARLY_LIMIT) ? EARLY_LIMIT : quotient_q);
        end else begin
          fraction_q <= (quotient_q > LATE_LIMIT) ? LATE_LIMIT : quotient_q;
        end
      end
      FIT_OFFSET: begin
        offset_q <= OFFSET_WIDTH'({tap_q, UNIT_FRACTION_WIDTH'(0)}) +
            OFFSET_WIDTH'($signed(fraction_q)) - OFFSET_WIDTH'(fp_fit_ant_delay);
      end
      FIT_STAMP: begin
        fit_fp_timestamp <= fp_fit_rmarker + TIME_WIDTH'(offset_q);
        fit_fp_fraction  <= fraction_q;
      end
      default: ;
    endcase
  end

  assign fit_fp_done = stamp_ready_q && angle_ready_q;

endmodule
