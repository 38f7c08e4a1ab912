// Notch filter definitions

package mnr_rx_notch_pkg;
  import mnr_pkg::*;
  import mnr_rx_notch_table_pkg::*;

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

  // Tracking window in valid records, its least power and the width of the levels
  localparam int NOTCH_WINDOW_LOG2 = 8;
  localparam int NOTCH_TRACK_POWER_MIN = 3072;
  localparam int NOTCH_LEVEL_WIDTH = 8;
  localparam int NOTCH_LOSE_SHIFT = 6;

  // Clocks that notch 0 tracks before notch 1 may be searched for
  localparam int NOTCH_HOLD_LOG2 = 8;

  // Search blocks, their spacing in records, the leak of the bin sums and the decision timing
  localparam int NOTCH_FFT_LOG2 = 6;
  localparam int NOTCH_FFT_POINTS = 2 ** NOTCH_FFT_LOG2;
  localparam int NOTCH_FFT_WIDTH = 12;
  localparam int NOTCH_FFT_LIFT = 3;
  localparam int NOTCH_FFT_LATENCY = 75;
  localparam int NOTCH_BLOCK_RECORDS = 22;
  localparam int NOTCH_BLOCK_SPACING = 67;
  localparam int NOTCH_LEAK_SHIFT = 3;
  localparam int NOTCH_DECIDE_BLOCK = 4;
  localparam int NOTCH_DECIDE_OFFSET = 26;
  localparam int NOTCH_SEARCH_POWER_MIN = 2048;
  localparam int NOTCH_BIN_POWER_WIDTH = 25;

  // Tuning groups, the drop of their sums and the scale of the angle
  localparam int NOTCH_TUNE_GROUP_LOG2 = 3;
  localparam int NOTCH_TUNE_GROUPS = 4;
  localparam int NOTCH_TUNE_DROP = 8;
  localparam int NOTCH_TUNE_WIDTH = 13;
  localparam int NOTCH_TUNE_SCALE = 10923;
  localparam int NOTCH_TUNE_SCALE_SHIFT = 2;

  // Records that a notch found under freeze steers before it asks for a restart
  localparam int NOTCH_SETTLE_RECORDS = 1024;

  // Clocks from the sample input to the sample output
  localparam int NOTCH_LATENCY = 7;

  typedef struct packed {
    logic signed [NOTCH_DATA_WIDTH-1:0] i;
    logic signed [NOTCH_DATA_WIDTH-1:0] q;
  } mnr_notch_iq_t;

  typedef struct packed {
    logic signed [NOTCH_TABLE_WIDTH-1:0] cos;
    logic signed [NOTCH_TABLE_WIDTH-1:0] sin;
  } mnr_notch_phasor_t;

  typedef enum logic [1:0] {
    NOTCH_SEARCH = 2'd0,
    NOTCH_TUNE   = 2'd1,
    NOTCH_TRACK  = 2'd2
  } mnr_notch_state_t;

  typedef struct packed {
    logic enable;
    logic [3:0] mu_shift;
    logic [3:0] freq_shift;
    logic [NOTCH_LEVEL_WIDTH-1:0] find_level;
    logic [NOTCH_LEVEL_WIDTH-1:0] lose_level;
  } mnr_notch_cfg_t;

  // Look up a phasor, folding the quarter turn
  function automatic mnr_notch_phasor_t notch_phasor(
      input logic [NOTCH_TABLE_INDEX_WIDTH-1:0] index);
    logic [NOTCH_TABLE_INDEX_WIDTH-3:0] entry;
    logic signed [NOTCH_TABLE_WIDTH-1:0] cos_value, sin_value;
    entry = index[NOTCH_TABLE_INDEX_WIDTH-3:0];
    cos_value = NOTCH_COS_TABLE[entry];
    sin_value = NOTCH_SIN_TABLE[entry];
    unique case (index[NOTCH_TABLE_INDEX_WIDTH-1-:2])
      2'd0: return '{cos: cos_value, sin: sin_value};
      2'd1: return '{cos: -sin_value, sin: cos_value};
      2'd2: return '{cos: -cos_value, sin: -sin_value};
      default: return '{cos: sin_value, sin: -cos_value};
    endcase
  endfunction

  // Low-pass shift range and the record offsets of the adaptation, read by checkers and tests
  // verilator lint_off UNUSEDPARAM
  localparam int NOTCH_MU_SHIFT_MIN = 2;
  localparam int NOTCH_MU_SHIFT_MAX = 12;
  localparam int NOTCH_STEP_RECORDS = 10;
  localparam int NOTCH_LOSE_RECORDS = 15;
  localparam int NOTCH_TUNE_RECORDS = 72;
  // verilator lint_on UNUSEDPARAM

endpackage
