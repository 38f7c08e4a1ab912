// Accumulation engine local types

package mnr_rx_engine_pkg;

  import mnr_pkg::*;

  localparam int ENGINE_WORD_WIDTH = 64;
  localparam int ENGINE_BANKS = 8;
  localparam int ENGINE_ROWS = 128;
  localparam int BANK_WIDTH = $clog2(ENGINE_BANKS);
  localparam int ROW_WIDTH = $clog2(ENGINE_ROWS);
  localparam int PRODUCT_WIDTH = 2 * ACQ_Y_WIDTH;
  localparam int REF_TAPS = 3;
  localparam int ROUND_WIDTH = CORR_WIDTH + 1;
  localparam int OUTSIDE_WIDTH = ROUND_WIDTH - ACQ_Y_WIDTH;
  localparam int SCALE_WIDTH = $clog2(OUTSIDE_WIDTH + 1);

  // Work done for one tap in one clock
  typedef enum logic [2:0] {
    OP_NONE  = 3'd0,
    OP_ADD   = 3'd1,
    OP_FIRST = 3'd2,
    OP_WRITE = 3'd3,
    OP_ZERO  = 3'd4,
    OP_PEEK  = 3'd5
  } engine_op_t;

  // Acquisition word
  typedef struct packed {
    logic signed [ACQ_Y_WIDTH-1:0] prev_i;
    logic signed [ACQ_Y_WIDTH-1:0] prev_q;
    logic signed [ACQ_D_WIDTH-1:0] d_i;
    logic signed [ACQ_D_WIDTH-1:0] d_q;
  } acq_word_t;

  // Estimator word
  typedef struct packed {
    logic [ENGINE_WORD_WIDTH-2*EST_WIDTH-1:0] zero;
    mnr_iq27_t h;
  } est_word_t;

  // Round and shift y by ACQ_SHIFT
  function automatic logic signed [ROUND_WIDTH-1:0] round_shift(logic signed [CORR_WIDTH-1:0] y,
                                                                logic [2:0] shift);
    logic signed [ROUND_WIDTH-1:0] rounded;
    rounded = ROUND_WIDTH'(y);
    if (shift != '0) begin
      rounded = rounded + (ROUND_WIDTH'(1) << (shift - 1'b1));
    end
    return rounded >>> shift;
  endfunction

  // Mark the bits above the 9-bit range that differ from the sign
  function automatic logic [OUTSIDE_WIDTH-1:0] outside_bits(logic signed [ROUND_WIDTH-1:0] value);
    return value[ROUND_WIDTH-2:ACQ_Y_WIDTH-1] ^ {OUTSIDE_WIDTH{value[ROUND_WIDTH-1]}};
  endfunction

  function automatic logic needs_read(engine_op_t op);
    return (op == OP_ADD) || (op == OP_FIRST) || (op == OP_PEEK);
  endfunction

  function automatic logic needs_write(engine_op_t op);
    return (op == OP_ADD) || (op == OP_FIRST) || (op == OP_WRITE) || (op == OP_ZERO);
  endfunction

endpackage
