// Notch filter definitions

package mnr_rx_notch_pkg;
  import mnr_pkg::*;

  // Sample and estimate formats
  localparam int NOTCH_DATA_WIDTH = SAMPLE_WIDTH;
  localparam int NOTCH_ESTIMATE_WIDTH = 20;
  localparam int NOTCH_ESTIMATE_LIFT = 4;
  localparam int NOTCH_REMOD_SHIFT = 8;
  localparam int NOTCH_REMOD_WIDTH = 11;
  localparam int NOTCH_MANTISSA_WIDTH = 9;
  localparam int NOTCH_STEER_SHIFT = 9;
  localparam int NOTCH_STEER_WIDTH = 10;
  localparam int NOTCH_SUM_DROP = 7;

  // Frequency word in 2^-32 turn per sample, reported as its upper 16 bits
  localparam int NOTCH_PHASE_WIDTH = 32;
  localparam int NOTCH_FREQUENCY_WIDTH = 16;

  // Search window in valid clocks, its least power per lane and the width of the levels
  localparam int NOTCH_WINDOW_LOG2 = 8;
  localparam int NOTCH_POWER_MIN = 1024;
  localparam int NOTCH_LEVEL_WIDTH = 8;

  // Records that a notch found under freeze steers before it asks for a restart
  localparam int NOTCH_SETTLE_RECORDS = 1024;

  // Clocks from the sample input to the sample output
  localparam int NOTCH_LATENCY = 7;

  typedef struct packed {
    logic signed [NOTCH_DATA_WIDTH-1:0] i;
    logic signed [NOTCH_DATA_WIDTH-1:0] q;
  } mnr_notch_iq_t;

  typedef enum logic {
    NOTCH_SEARCH = 1'b0,
    NOTCH_TRACK  = 1'b1
  } mnr_notch_state_t;

  typedef struct packed {
    logic enable;
    logic [3:0] mu_shift;
    logic [3:0] freq_shift;
    logic [NOTCH_LEVEL_WIDTH-1:0] find_level;
    logic [NOTCH_LEVEL_WIDTH-1:0] lose_level;
  } mnr_notch_cfg_t;

  // Low-pass shift range and the record offsets of the adaptation, read by checkers and tests
  // verilator lint_off UNUSEDPARAM
  localparam int NOTCH_MU_SHIFT_MIN = 2;
  localparam int NOTCH_MU_SHIFT_MAX = 12;
  localparam int NOTCH_STEP_RECORDS = 10;
  localparam int NOTCH_LOSE_RECORDS = 15;
  localparam int NOTCH_FIND_RECORDS = 35;
  // verilator lint_on UNUSEDPARAM

endpackage
