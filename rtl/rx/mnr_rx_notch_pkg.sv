// Notch filter definitions

package mnr_rx_notch_pkg;
  import mnr_pkg::*;

  // Sample and coefficient formats
  localparam int NOTCH_DATA_WIDTH = ADC_WIDTH + 1;
  localparam int NOTCH_COEF_WIDTH = 16;
  localparam int NOTCH_COEF_FRACTION = 14;
  localparam int NOTCH_STATE_WIDTH = 16;
  localparam int NOTCH_STATE_FRACTION = 5;
  localparam int NOTCH_SUM_WIDTH = 18;

  // Frequency word in 2^-32 turn per sample, reported as its upper 16 bits
  localparam int NOTCH_PHASE_WIDTH = 32;
  localparam int NOTCH_FREQUENCY_WIDTH = 16;
  localparam int NOTCH_ANGLE_WIDTH = 20;

  // Clocks from the sample input to the sample output
  localparam int NOTCH_LATENCY = 10;

  typedef struct packed {
    logic signed [NOTCH_DATA_WIDTH-1:0] i;
    logic signed [NOTCH_DATA_WIDTH-1:0] q;
  } mnr_notch_iq_t;

  typedef struct packed {
    logic signed [NOTCH_COEF_WIDTH-1:0] i;
    logic signed [NOTCH_COEF_WIDTH-1:0] q;
  } mnr_notch_coef_t;

  typedef struct packed {
    logic signed [NOTCH_STATE_WIDTH-1:0] i;
    logic signed [NOTCH_STATE_WIDTH-1:0] q;
  } mnr_notch_state_iq_t;

  typedef struct packed {
    logic signed [NOTCH_SUM_WIDTH-1:0] i;
    logic signed [NOTCH_SUM_WIDTH-1:0] q;
  } mnr_notch_sum_iq_t;

  typedef enum logic {
    NOTCH_SEARCH = 1'b0,
    NOTCH_TRACK  = 1'b1
  } mnr_notch_state_t;

  typedef struct packed {
    logic bypass;
    logic adapt;
    logic [3:0] pole_shift;
    logic [3:0] search_pole_shift;
    logic [3:0] track_gain;
    logic [3:0] search_gain;
    logic [3:0] search_log2;
    logic [3:0] power_shift;
    logic [2:0] detect_shift;
    logic [NOTCH_FREQUENCY_WIDTH-1:0] start_frequency;
  } mnr_notch_cfg_t;

  // Valid ranges of the configuration fields, read by the checker only
  // verilator lint_off UNUSEDPARAM
  localparam int NOTCH_POLE_SHIFT_MIN = 3;
  localparam int NOTCH_POLE_SHIFT_MAX = 8;
  localparam int NOTCH_SEARCH_POLE_SHIFT_MIN = 2;
  localparam int NOTCH_SEARCH_LOG2_MIN = 2;
  localparam int NOTCH_SEARCH_LOG2_MAX = 10;
  localparam int NOTCH_POWER_SHIFT_MAX = 12;

  // verilator lint_on UNUSEDPARAM

endpackage
