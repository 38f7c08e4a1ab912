// First-path fit window

module mnr_rx_fp_window
  import mnr_pkg::*;
  import mnr_rx_fp_fit_table_pkg::*;
#(
    parameter  type estimate_t       = mnr_iq27_t,
    localparam int  POINT_WIDTH      = $clog2(FIT_POINTS),
    localparam int  FIT_OFFSET_WIDTH = 4
) (
    input logic clk,

    input logic [TAP_WIDTH-1:0] fp_window_taps,
    input logic [TAP_WIDTH-1:0] fp_window_edge_tap,
    input logic                 fp_window_locate,

    input logic                         fp_window_valid_p5,
    input logic      [   TAP_WIDTH-1:0] fp_window_tap_p5,
    input estimate_t [NUM_ANTENNAS-1:0] fp_window_h_p5,
    input logic                         fp_window_write_p6,

    input logic                               fp_window_fit_done,
    input logic        [     POINT_WIDTH-1:0] fp_window_fit_point,
    input logic signed [FIT_OFFSET_WIDTH-1:0] fp_window_fit_offset,

    output estimate_t [FIT_WINDOW_TAPS-1:0][NUM_ANTENNAS-1:0] window_fit_taps,

    output logic      [          TAP_WIDTH-1:0] window_fp_tap,
    output logic      [UNIT_FRACTION_WIDTH-1:0] window_fp_fraction,
    output estimate_t [       NUM_ANTENNAS-1:0] window_fp_h
);

  localparam int PLACE_WIDTH = TAP_WIDTH + 2;
  localparam int SLOT_WIDTH = $clog2(FIT_WINDOW_TAPS);
  localparam int GRID_SHIFT = $clog2(FIT_FRACTIONS);
  localparam int GRID_STEP = (1 << UNIT_FRACTION_WIDTH) / FIT_FRACTIONS;
  localparam int FINE_WIDTH = POINT_WIDTH + GRID_SHIFT + 1;

  logic [TAP_WIDTH-1:0] capture_start_q;
  logic signed [PLACE_WIDTH-1:0] capture_distance_p5;
  logic in_capture_p6;
  logic [SLOT_WIDTH-1:0] slot_p6;
  estimate_t [NUM_ANTENNAS-1:0] h_p6;

  logic [FINE_WIDTH-1:0] fine_place;
  logic [SLOT_WIDTH-1:0] fp_slot;
  logic signed [PLACE_WIDTH-1:0] fp_place;

  // Place the window around the leading edge
  // The start is placed in the first clock of the capture pass, because the
  // last tap of the edge pass can still move the edge in the clock of pass_end.
  always_ff @(posedge clk) begin
    if (fp_window_locate) begin
      if (fp_window_edge_tap < TAP_WIDTH'(FIT_WINDOW_LEAD)) begin
        capture_start_q <= fp_window_edge_tap + fp_window_taps - TAP_WIDTH'(FIT_WINDOW_LEAD);
      end else begin
        capture_start_q <= fp_window_edge_tap - TAP_WIDTH'(FIT_WINDOW_LEAD);
      end
    end
  end

  always_comb begin
    capture_distance_p5 = PLACE_WIDTH'(fp_window_tap_p5) - PLACE_WIDTH'(capture_start_q);
    if (capture_distance_p5 < 0) begin
      capture_distance_p5 = capture_distance_p5 + PLACE_WIDTH'(fp_window_taps);
    end
  end

  always_ff @(posedge clk) begin
    if (fp_window_valid_p5) begin
      in_capture_p6 <= capture_distance_p5 < PLACE_WIDTH'(FIT_WINDOW_TAPS);
      slot_p6 <= capture_distance_p5[SLOT_WIDTH-1:0];
      h_p6 <= fp_window_h_p5;
    end
  end

  // Capture the 15 taps of the window
  always_ff @(posedge clk) begin
    if (fp_window_write_p6 && in_capture_p6) begin
      window_fit_taps[slot_p6] <= h_p6;
    end
  end

  // Turn the grid point and its offset into a tap and a fraction
  // The fit gives no offset on grid point 0, so the sum never goes negative.
  assign fine_place = FINE_WIDTH'(GRID_STEP * fp_window_fit_point) + FINE_WIDTH'(fp_window_fit_offset)
      + FINE_WIDTH'(1 << (UNIT_FRACTION_WIDTH - 1));
  assign fp_slot = SLOT_WIDTH'(FIT_WINDOW_LEAD - FIT_GRID_LEAD) + SLOT_WIDTH'(fine_place[FINE_WIDTH-1:UNIT_FRACTION_WIDTH]);

  always_comb begin
    fp_place = PLACE_WIDTH'(fp_window_edge_tap) - PLACE_WIDTH'(FIT_GRID_LEAD)
        + PLACE_WIDTH'(fine_place[FINE_WIDTH-1:UNIT_FRACTION_WIDTH]);
    if (fp_place < 0) begin
      fp_place = fp_place + PLACE_WIDTH'(fp_window_taps);
    end else if (fp_place >= PLACE_WIDTH'(fp_window_taps)) begin
      fp_place = fp_place - PLACE_WIDTH'(fp_window_taps);
    end
  end

  always_ff @(posedge clk) begin
    if (fp_window_fit_done) begin
      window_fp_tap <= fp_place[TAP_WIDTH-1:0];
      window_fp_fraction <= fine_place[UNIT_FRACTION_WIDTH-1:0] - UNIT_FRACTION_WIDTH'(1 << (UNIT_FRACTION_WIDTH - 1));
      window_fp_h <= window_fit_taps[fp_slot];
    end
  end

endmodule
