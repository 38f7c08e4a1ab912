// Accumulation engine of one antenna
//
// API
//   new(code_len)                   8L words, all zero
//   word[t]                         64-bit RAM word of tap t
//   start_frame()                   take the frame shift from the frame before
//   observe(y, shift)               valid sample of the frame, in any mode
//   acquire(t, y, shift, mode)      acquisition update of one lane, shifted by max(e_f, e_s)
//   estimate(t, y, write)           estimator update of one lane
//   clear(t)                        zero write of a skipped or invalid tap
//   d(t), previous(t), h(t)         fields of a word

typedef enum int {
  ACQ_WRITE_ZERO,
  ACQ_WRITE_FIRST,
  ACQ_ADD
} mnr_model_acq_mode_e;

class mnr_model_engine;

  localparam int Y_LIMIT = 255;
  localparam int Y_BITS = 8;
  localparam int SCALE_MAX = 7;
  localparam int D_LSB = 0;
  localparam int PREVIOUS_LSB = 2 * ACQ_D_WIDTH;
  localparam int H_LSB = 0;

  int taps;
  logic [63:0] word[];

  // Frame shift e and the OR of the current frame's components
  int frame_shift;
  longint frame_bits;
  bit frame_seen;

  function new(int code_len);
    taps = SAMPLES_PER_ELEMENT * code_len;
    word = new[taps];
    foreach (word[t]) word[t] = '0;
    frame_shift = 0;
    frame_bits  = 0;
    frame_seen  = 0;
  endfunction

  // Field views of a word
  function mnr_model_complex_t d(int t);
    d.i = mnr_model_math::wrap(longint'(word[t][2*ACQ_D_WIDTH-1:ACQ_D_WIDTH]), ACQ_D_WIDTH);
    d.q = mnr_model_math::wrap(longint'(word[t][ACQ_D_WIDTH-1:0]), ACQ_D_WIDTH);
  endfunction

  function mnr_model_complex_t previous(int t);
    previous.i = mnr_model_math::wrap(longint'(word[t][63:63-ACQ_Y_WIDTH+1]), ACQ_Y_WIDTH);
    previous.q = mnr_model_math::wrap(longint'(word[t][63-ACQ_Y_WIDTH:PREVIOUS_LSB]), ACQ_Y_WIDTH);
  endfunction

  function mnr_model_complex_t h(int t);
    h.i = mnr_model_math::wrap(longint'(word[t][2*EST_WIDTH-1:EST_WIDTH]), EST_WIDTH);
    h.q = mnr_model_math::wrap(longint'(word[t][EST_WIDTH-1:0]), EST_WIDTH);
  endfunction

  function void put_acquisition(int t, mnr_model_complex_t previous_value,
                                mnr_model_complex_t d_value);
    word[t] = {
      ACQ_Y_WIDTH'(previous_value.i),
      ACQ_Y_WIDTH'(previous_value.q),
      ACQ_D_WIDTH'(d_value.i),
      ACQ_D_WIDTH'(d_value.q)
    };
  endfunction

  function void put_estimate(int t, mnr_model_complex_t value);
    word[t] = {10'b0, EST_WIDTH'(value.i), EST_WIDTH'(value.q)};
  endfunction

  static function bit fits(longint value);
    return value >= -(Y_LIMIT + 1) && value <= Y_LIMIT;
  endfunction

  // Smallest shift that brings every component of the OR within 9 bits
  static function int shift_for(longint bits);
    int highest = -1;
    for (int b = 0; b < 63; b++) if (bits[b]) highest = b;
    return (highest > Y_BITS - 1) ? highest - (Y_BITS - 1) : 0;
  endfunction

  // The first frame after receive enable has no frame before, so it uses e = 0
  function void start_frame();
    frame_shift = frame_seen ? shift_for(frame_bits) : 0;
    frame_bits  = 0;
    frame_seen  = 1;
  endfunction

  function void observe(mnr_iq15_t y, int shift);
    longint u_i = mnr_model_math::round_shift(longint'(y.i), shift);
    longint u_q = mnr_model_math::round_shift(longint'(y.q), shift);
    frame_bits |= (u_i < 0) ? ~u_i : u_i;
    frame_bits |= (u_q < 0) ? ~u_q : u_q;
  endfunction

  function void acquire(int t, mnr_iq15_t y, int shift, mnr_model_acq_mode_e mode);
    mnr_model_complex_t v;
    mnr_model_complex_t old = previous(t);
    mnr_model_complex_t sum = d(t);
    mnr_model_complex_t product;

    // Round y, then shift by the frame shift or, for a sample that grew past it, by its own
    longint u_i = mnr_model_math::round_shift(longint'(y.i), shift);
    longint u_q = mnr_model_math::round_shift(longint'(y.q), shift);
    int scale = frame_shift;
    while (scale < SCALE_MAX && !(fits(u_i >>> scale) && fits(u_q >>> scale))) scale++;
    v.i = mnr_model_math::saturate(u_i >>> scale, Y_LIMIT);
    v.q = mnr_model_math::saturate(u_q >>> scale, Y_LIMIT);

    // Multiply by the conjugate of the previous symbol
    product.i = v.i * old.i + v.q * old.q;
    product.q = v.q * old.i - v.i * old.q;
    case (mode)
      ACQ_WRITE_ZERO:  sum = '0;
      ACQ_WRITE_FIRST: sum = product;
      default: begin
        sum.i += product.i;
        sum.q += product.q;
      end
    endcase
    put_acquisition(t, v, sum);
  endfunction

  function void estimate(int t, mnr_iq15_t y, bit write);
    mnr_model_complex_t value = write ? '0 : h(t);
    value.i += y.i;
    value.q += y.q;
    put_estimate(t, value);
  endfunction

  function void clear(int t);
    word[t] = '0;
  endfunction

endclass
