// Viterbi decoder definitions

package mnr_rx_viterbi_pkg;

  import mnr_pkg::*;

  // The bounds below are also read by the checkers
  // verilator lint_off UNUSEDPARAM

  // Trellis of the K = 7 code
  localparam int VIT_STATE_BITS = $bits(CONV_G0) - 1;
  localparam int VIT_STATES = 2 ** VIT_STATE_BITS;
  localparam int VIT_BUTTERFLIES = VIT_STATES / 2;
  localparam int VIT_BUTTERFLY_WIDTH = VIT_STATE_BITS - 1;

  // Soft values and branch costs
  localparam int VIT_SOFT_WIDTH = 6;
  localparam int VIT_SOFT_LIMIT = 31;
  localparam int VIT_COST_WIDTH = 6;
  localparam int VIT_BRANCH_WIDTH = VIT_COST_WIDTH + 1;
  localparam int VIT_COST_MAX = 2 * VIT_SOFT_LIMIT;
  localparam int VIT_BRANCH_MAX = 2 * VIT_COST_MAX;
  localparam int VIT_BRANCH_KINDS = 4;

  // Path metrics wrap modulo 2^12 and are compared by the sign of their
  // difference. Two candidates never differ by more than 1024 + 6 x 124, which
  // is below 2^11, because every state is reached from every other in six steps.
  localparam int VIT_METRIC_WIDTH = 12;
  localparam int VIT_START_PENALTY = 1024;
  localparam int VIT_METRIC_SPREAD_MAX = VIT_START_PENALTY + VIT_STATE_BITS * VIT_BRANCH_MAX;

  // Traceback and survivor memory
  localparam int VIT_DEPTH = 64;
  localparam int VIT_TRACE_READS = VIT_DEPTH - VIT_STATE_BITS + 1;
  localparam int VIT_FLUSH_READS_MAX = VIT_DEPTH - VIT_STATE_BITS;
  localparam int VIT_MEMORY_WORDS = 128;
  localparam int VIT_ADDR_WIDTH = $clog2(VIT_MEMORY_WORDS);
  localparam int VIT_COUNT_WIDTH = $clog2(VIT_DEPTH + 1);

  // verilator lint_on UNUSEDPARAM

  // Soft values of one trellis step, positive for a coded 0
  typedef struct packed {
    logic signed [VIT_SOFT_WIDTH-1:0] g0;
    logic signed [VIT_SOFT_WIDTH-1:0] g1;
  } vit_soft_pair_t;

  typedef logic [VIT_STATE_BITS-1:0] vit_state_t;
  typedef logic [VIT_METRIC_WIDTH-1:0] vit_metric_t;
  typedef logic [VIT_STATES-1:0] vit_decisions_t;

  // Modulo compare of two path metrics
  function automatic logic vit_metric_less(vit_metric_t left, vit_metric_t right);
    vit_metric_t difference;
    difference = left - right;
    return difference[VIT_METRIC_WIDTH-1];
  endfunction

endpackage
