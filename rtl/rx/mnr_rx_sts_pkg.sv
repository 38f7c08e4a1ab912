// Sequence estimate local definitions

package mnr_rx_sts_pkg;

  import mnr_pkg::*;

  // Each unit uses only some of these definitions
  // verilator lint_off UNUSEDPARAM

  // Three lanes and the tap passed over by a skip, the skipped tap first in time
  localparam int STS_SLOTS = NUM_LANES + 1;
  localparam int STS_SKIP_SLOT = NUM_LANES;

  // Banks by tap mod 4, rows by tap div 4
  localparam int STS_BANK_WIDTH = $clog2(STS_BANKS);
  localparam int STS_ROW_WIDTH = $clog2(STS_BANK_DEPTH);
  localparam int STS_WORD_WIDTH = 2 * STS_EST_WIDTH;

  // Reference taps P_REF - 1 to P_REF + 1 for the tracking loops
  localparam int STS_REF_TAPS = 3;

  // Window positions reach 128 x 4,096 plus three frames ahead of the sequence
  localparam int STS_POSITION_WIDTH = 21;
  localparam int STS_PULSE_WIDTH = STS_POSITION_WIDTH - STS_TAP_WIDTH;
  localparam int STS_PULSE_COUNT_WIDTH = $clog2(STS_PULSES_MAX + 1);

  // Power of the sequence estimate, never limited with this shift
  localparam int STS_POWER_SHIFT = 4;
  localparam int STS_POWER_WIDTH = 32;

  // One position of a clock, as the accumulators see it
  typedef struct packed {
    logic present;
    logic first;
    logic labelled;
    logic negative;
    logic [STS_TAP_WIDTH-1:0] tap;
    logic [STS_REF_TAPS-1:0] ref_hit;
    logic block_end;
  } sts_slot_t;

  typedef sts_slot_t [STS_SLOTS-1:0] sts_slots_t;

  // Work on one tap
  typedef enum logic [1:0] {
    STS_OP_NONE  = 2'd0,
    STS_OP_ADD   = 2'd1,
    STS_OP_WRITE = 2'd2,
    STS_OP_ZERO  = 2'd3
  } sts_op_t;

  // verilator lint_on UNUSEDPARAM

endpackage
