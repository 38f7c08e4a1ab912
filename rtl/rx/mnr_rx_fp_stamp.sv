// First-path angle and timestamp

module mnr_rx_fp_stamp
  import mnr_pkg::*;
#(
    parameter type estimate_t = mnr_iq27_t,
    parameter int NORM_WIDTH = 16,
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
    input estimate_t   [       NUM_ANTENNAS-1:0] fp_stamp_h,
    input logic        [         TIME_WIDTH-1:0] fp_stamp_rmarker,
    input logic signed [   CORRECTION_WIDTH-1:0] fp_stamp_correction,
    input logic        [                   15:0] fp_stamp_ant_delay,
    input logic        [        ANGLE_WIDTH-1:0] fp_stamp_angle_offset,

    output logic                   stamp_fp_done,
    output logic [ANGLE_WIDTH-1:0] stamp_fp_angle,
    output logic [ TIME_WIDTH-1:0] stamp_fp_timestamp
);

  localparam int OFFSET_WIDTH = TAP_WIDTH + UNIT_FRACTION_WIDTH + 2;
  localparam int POSITION_WIDTH = TAP_WIDTH + 2;

  logic angle_valid;
  logic [ANGLE_WIDTH-1:0] angle;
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

  // Take the angle of H_A conj(H_B)
  mnr_rx_fp_angle #(
      .estimate_t(estimate_t),
      .NORM_WIDTH(NORM_WIDTH)
  ) u_angle (
      .clk              (clk),
      .rst_n            (rst_n),
      .stamp_angle_flush(fp_stamp_flush),
      .stamp_angle_start(fp_stamp_start),
      .stamp_angle_h    (fp_stamp_h),
      .angle_stamp_valid(angle_valid),
      .angle_stamp_angle(angle)
  );

  // Remove the calibration offset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_ready_q <= 1'b0;
    end else if (fp_stamp_flush || fp_stamp_start || stamp_fp_done) begin
      angle_ready_q <= 1'b0;
    end else if (angle_valid) begin
      angle_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (angle_valid) begin
      stamp_fp_angle <= angle - fp_stamp_angle_offset;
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
