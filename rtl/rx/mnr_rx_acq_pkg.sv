// Acquisition detector types

package mnr_rx_acq_pkg;

  import mnr_pkg::*;

  localparam int ACQ_SUM_WIDTH = ACQ_D_WIDTH + $clog2(NUM_ANTENNAS);
  localparam int ACQ_MAG_WIDTH = ACQ_SUM_WIDTH + 1;
  localparam int ACQ_TOTAL_WIDTH = ACQ_MAG_WIDTH + TAP_WIDTH;

  // Pulse grid of an acquired frame, one code element wide
  localparam int ACQ_GRID_WIDTH = $clog2(SAMPLES_PER_ELEMENT);

  typedef logic signed [ACQ_SUM_WIDTH-1:0] acq_sum_component_t;
  typedef logic [ACQ_MAG_WIDTH-1:0] acq_magnitude_t;

  // D of both antennas summed at one tap
  typedef struct packed {
    acq_sum_component_t i;
    acq_sum_component_t q;
  } acq_sum_iq_t;

endpackage
