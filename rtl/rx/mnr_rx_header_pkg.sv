// RAKE and header local definitions

package mnr_rx_header_pkg;

  import mnr_pkg::*;

  // Each unit uses only some of these definitions
  // verilator lint_off UNUSEDPARAM

  // RAKE weights sit on taps P_REF - RAKE_LEAD to P_REF - RAKE_LEAD + RAKE_TAPS - 1
  localparam int RAKE_TAPS = 8;
  localparam int RAKE_LEAD = 2;
  localparam int RAKE_INDEX_WIDTH = $clog2(RAKE_TAPS);
  localparam int WEIGHT_LIMIT = 127;
  localparam int WEIGHT_LOG2_WIDTH = $clog2(SAMPLE_WIDTH);

  // Header position bits, all powers of two
  localparam int PULSE_BITS = $clog2(SAMPLES_PER_ELEMENT);
  localparam int PERIOD_PULSE_BITS = $clog2(DATA_PULSES);
  localparam int BIT_SAMPLE_BITS = $clog2(DATA_PERIOD_SAMPLES * HEADER_PERIODS_PER_BIT);
  localparam int HEADER_SAMPLES = HEADER_BITS * DATA_PERIOD_SAMPLES * HEADER_PERIODS_PER_BIT;
  localparam int PERIOD_SAMPLE_BITS = $clog2(DATA_PERIOD_SAMPLES);

  // Payload periods follow the header bits in one bit count
  localparam int PAYLOAD_CRC_BITS = 16;
  localparam int PAYLOAD_PERIODS_MAX = 2 * (8 * PAYLOAD_BYTES_MAX + PAYLOAD_CRC_BITS + TAIL_BITS);
  localparam int DEMOD_BITS_MAX = HEADER_BITS + PAYLOAD_PERIODS_MAX;
  localparam int DEMOD_SAMPLES = HEADER_SAMPLES + PAYLOAD_PERIODS_MAX * DATA_PERIOD_SAMPLES;
  localparam int BIT_INDEX_WIDTH = $clog2(DEMOD_BITS_MAX + 1);

  // Per-bit tap sums hold 128 samples of up to 128 in magnitude
  localparam int TAP_SUM_WIDTH = 16;
  localparam int SOFT_WIDTH = 30;

  // Tracking records span 1,024 samples, one header bit or eight payload periods
  localparam int DATA_GROUP_PERIODS = HEADER_PERIODS_PER_BIT;
  localparam int TRACK_PHASE_WIDTH = 16;

  // Spread samples need one bit more than the samples
  localparam int CONTRIBUTION_WIDTH = SAMPLE_WIDTH + 1;

  typedef mnr_iq8_t [RAKE_TAPS-1:0] rake_weights_t;

  typedef struct packed {
    logic signed [CONTRIBUTION_WIDTH-1:0] i;
    logic signed [CONTRIBUTION_WIDTH-1:0] q;
  } contribution_t;

  // One lane after its position is decoded
  typedef struct packed {
    logic counted;
    logic in_header;
    logic [BIT_INDEX_WIDTH-1:0] bit_index;
    logic [RAKE_INDEX_WIDTH-1:0] weight_index;
    contribution_t [NUM_ANTENNAS-1:0] value;
  } decoded_t;

  typedef struct packed {
    logic signed [TAP_SUM_WIDTH-1:0] i;
    logic signed [TAP_SUM_WIDTH-1:0] q;
  } tap_sum_t;

  typedef tap_sum_t [NUM_ANTENNAS-1:0][RAKE_TAPS-1:0] bit_sums_t;

  // verilator lint_on UNUSEDPARAM

endpackage
