// Transmitter local types

package mnr_tx_pkg;

  import mnr_pkg::*;

  localparam int LANE_WIDTH = $clog2(NUM_LANES);
  localparam int SLOT_PHASE_WIDTH = $clog2(SAMPLES_PER_ELEMENT);
  localparam int HEADER_RESERVED_BITS = 2;
  localparam int HEADER_SENT_BITS = HEADER_FIELD_BITS - HEADER_RESERVED_BITS;

  // Pulse of one sample, zero when not active
  typedef struct packed {
    logic active;
    logic negative;
  } mnr_tx_pulse_t;

  // Pulse slot falling in this clock
  typedef struct packed {
    logic valid;
    logic first;
    logic [LANE_WIDTH-1:0] lane;
  } mnr_tx_slot_t;

  // Slot after the builder, ready for shaping
  typedef struct packed {
    logic valid;
    logic first;
    logic stop;
    logic underrun;
    logic [LANE_WIDTH-1:0] lane;
    mnr_tx_pulse_t pulse;
  } mnr_tx_impulse_t;

endpackage
