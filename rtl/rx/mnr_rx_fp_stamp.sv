// First-path angle and timestamp

module mnr_rx_fp_stamp
  import mnr_pkg::*;
#(
    localparam int ANGLE_WIDTH = 16,
    localparam int CORRECTION_WIDTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                                  fp_stamp_flush,
    input logic                                  fp_stamp_start,
    input logic        [          TAP_WIDTH-1:0] fp_stamp_tap,
    input logic        [          TAP_WIDTH-1:0] fp_stamp_p_ref,
    input logic        [          TAP_WIDTH-1:0] fp_stamp_frame_taps,
    input logic        [UNIT_FRACTION_WIDTH-1:0] fp_stamp_fraction,
    input mnr_iq27_t   [       NUM_ANTENNAS-1:0] fp_stamp_h,
    input logic        [         TIME_WIDTH-1:0] fp_stamp_rmarker,
    input logic signed [   CORRECTION_WIDTH-1:0] fp_stamp_correction,
    input logic        [                   15:0] fp_stamp_ant_delay,
    input logic        [        ANGLE_WIDTH-1:0] fp_stamp_angle_offset,

    output logic                   stamp_fp_done,
    output logic [ANGLE_WIDTH-1:0] stamp_fp_angle,
    output logic [ TIME_WIDTH-1:0] stamp_fp_timestamp
);

  localparam int NORM_WIDTH = 16;
  localparam int NORM_SHIFT_WIDTH = $clog2(EST_WIDTH);
  localparam int PRODUCT_WIDTH = 2 * NORM_WIDTH;
  localparam int CORDIC_WIDTH = PRODUCT_WIDTH + 1;
  localparam int OFFSET_WIDTH = TAP_WIDTH + UNIT_FRACTION_WIDTH + 2;
  localparam int POSITION_WIDTH = TAP_WIDTH + 2;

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
  logic signed [POSITION_WIDTH-1:0] distance;
  logic signed [POSITION_WIDTH-1:0] half_frame;
  logic signed [POSITION_WIDTH-1:0] position;
  logic position_valid_p1;
  logic signed [POSITION_WIDTH-1:0] position_p1;
  logic [UNIT_FRACTION_WIDTH-1:0] fraction_p1;
  logic [15:0] ant_delay_p1;
  logic offset_valid_p2;
  logic signed [OFFSET_WIDTH-1:0] offset_p2;
  logic stamp_ready_q;

  // Find the shift that brings each antenna into 16 bits
  // Each antenna is scaled on its own, which keeps the angle of the product.
  always_comb begin
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      spread[a] = (fp_stamp_h[a].i ^ {EST_WIDTH{fp_stamp_h[a].i[EST_WIDTH-1]}})
                | (fp_stamp_h[a].q ^ {EST_WIDTH{fp_stamp_h[a].q[EST_WIDTH-1]}});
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
    end else if (fp_stamp_flush) begin
      norm_valid_p1    <= 1'b0;
      norm_valid_p2    <= 1'b0;
      product_valid_p3 <= 1'b0;
      cordic_valid_p4  <= 1'b0;
    end else begin
      norm_valid_p1    <= fp_stamp_start;
      norm_valid_p2    <= norm_valid_p1;
      product_valid_p3 <= norm_valid_p2;
      cordic_valid_p4  <= product_valid_p3;
    end
  end

  always_ff @(posedge clk) begin
    if (fp_stamp_start) begin
      h_p1 <= fp_stamp_h;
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
      .acq_cordic_flush(fp_stamp_flush),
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
    end else if (fp_stamp_flush || fp_stamp_start || stamp_fp_done) begin
      angle_ready_q <= 1'b0;
    end else if (cordic_valid) begin
      angle_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cordic_valid) begin
      stamp_fp_angle <= cordic_angle - fp_stamp_angle_offset;
    end
  end

  // Place the first path within half a frame of P_REF
  // A path before tap 0 is labelled near 8L - 1, and one past 8L - 1 near tap
  // 0, so the tap is moved by one frame when it lies more than 4L from P_REF.
  assign distance   = POSITION_WIDTH'(fp_stamp_tap) - POSITION_WIDTH'(fp_stamp_p_ref);
  assign half_frame = POSITION_WIDTH'(fp_stamp_frame_taps >> 1);

  always_comb begin
    position = POSITION_WIDTH'(fp_stamp_tap);
    if (distance >= half_frame) begin
      position = POSITION_WIDTH'(fp_stamp_tap) - POSITION_WIDTH'(fp_stamp_frame_taps);
    end else if (-distance > half_frame) begin
      position = POSITION_WIDTH'(fp_stamp_tap) + POSITION_WIDTH'(fp_stamp_frame_taps);
    end
  end

  // Add up the timestamp in three steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_valid_p1 <= 1'b0;
      offset_valid_p2 <= 1'b0;
      stamp_ready_q <= 1'b0;
    end else if (fp_stamp_flush || stamp_fp_done) begin
      position_valid_p1 <= 1'b0;
      offset_valid_p2 <= 1'b0;
      stamp_ready_q <= 1'b0;
    end else begin
      position_valid_p1 <= fp_stamp_start;
      offset_valid_p2   <= position_valid_p1;
      if (offset_valid_p2) begin
        stamp_ready_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fp_stamp_start) begin
      position_p1  <= position;
      fraction_p1  <= fp_stamp_fraction;
      ant_delay_p1 <= fp_stamp_ant_delay;
    end
  end

  always_ff @(posedge clk) begin
    if (position_valid_p1) begin
      offset_p2 <= OFFSET_WIDTH'({position_p1, UNIT_FRACTION_WIDTH'(0)}) +
          OFFSET_WIDTH'($signed(fraction_p1)) - OFFSET_WIDTH'(ant_delay_p1);
    end
  end

  always_ff @(posedge clk) begin
    if (offset_valid_p2) begin
      stamp_fp_timestamp <= fp_stamp_rmarker + TIME_WIDTH'(offset_p2) + TIME_WIDTH'(fp_stamp_correction);
    end
  end

  assign stamp_fp_done = stamp_ready_q && angle_ready_q;

endmodule
