// Accumulation engine tap update

module mnr_rx_engine_update
  import mnr_pkg::*;
  import mnr_rx_engine_pkg::*;
(
    input logic clk,
    input logic [2:0] cfg_update_shift,
    input logic [SCALE_WIDTH-1:0] ctl_update_scale_p2,
    input engine_op_t ctl_update_op_p2,
    input mnr_engine_mode_t ctl_update_mode_p2,
    input mnr_iq15_t corr_update_y_p2,
    input logic [ENGINE_WORD_WIDTH-1:0] ram_update_word_p2,
    output logic [ENGINE_WORD_WIDTH-1:0] update_ram_word_p5
);

  localparam int SUM_WIDTH = PRODUCT_WIDTH + 1;
  localparam logic signed [ROUND_WIDTH-1:0] V_MAX = ROUND_WIDTH'(255);

  engine_op_t op_p3;
  engine_op_t op_p4;
  mnr_engine_mode_t mode_p3;
  mnr_engine_mode_t mode_p4;
  mnr_iq15_t y_p3;
  logic signed [ACQ_Y_WIDTH-1:0] v_i_p3;
  logic signed [ACQ_Y_WIDTH-1:0] v_q_p3;
  logic signed [ACQ_Y_WIDTH-1:0] v_i_p4;
  logic signed [ACQ_Y_WIDTH-1:0] v_q_p4;
  logic [ENGINE_WORD_WIDTH-1:0] word_p3;
  acq_word_t acq_p3;
  mnr_iq27_t h_p3;
  acq_word_t acq_p4;
  logic signed [PRODUCT_WIDTH-1:0] vi_pi_p4;
  logic signed [PRODUCT_WIDTH-1:0] vq_pq_p4;
  logic signed [PRODUCT_WIDTH-1:0] vq_pi_p4;
  logic signed [PRODUCT_WIDTH-1:0] vi_pq_p4;
  logic signed [EST_WIDTH-1:0] h_i_p4;
  logic signed [EST_WIDTH-1:0] h_q_p4;
  logic signed [ACQ_D_WIDTH-1:0] product_i;
  logic signed [ACQ_D_WIDTH-1:0] product_q;
  acq_word_t acq_next;
  est_word_t est_next;

  // Shift further and saturate to 9 bits
  function automatic logic signed [ACQ_Y_WIDTH-1:0] limit(logic signed [ROUND_WIDTH-1:0] value,
                                                          logic [SCALE_WIDTH-1:0] amount);
    logic signed [ROUND_WIDTH-1:0] shifted;
    shifted = value >>> amount;
    if (shifted > V_MAX) begin
      return ACQ_Y_WIDTH'(V_MAX);
    end else if (shifted < -V_MAX) begin
      return ACQ_Y_WIDTH'(-V_MAX);
    end
    return shifted[ACQ_Y_WIDTH-1:0];
  endfunction

  // Scale v by the frame shift, or by its own shift when that is larger
  // A sample that outgrew the frame before keeps its angle this way instead
  // of being clipped.
  logic signed [ROUND_WIDTH-1:0] u_i;
  logic signed [ROUND_WIDTH-1:0] u_q;
  logic [OUTSIDE_WIDTH-1:0] outside;
  logic [SCALE_WIDTH-1:0] own_scale;
  logic [SCALE_WIDTH-1:0] scale;

  assign u_i = round_shift(corr_update_y_p2.i, cfg_update_shift);
  assign u_q = round_shift(corr_update_y_p2.q, cfg_update_shift);
  assign outside = outside_bits(u_i) | outside_bits(u_q);

  always_comb begin
    own_scale = '0;
    for (int index = 0; index < OUTSIDE_WIDTH; index++) begin
      if (outside[index]) begin
        own_scale = SCALE_WIDTH'(index + 1);
      end
    end
  end

  assign scale = (own_scale > ctl_update_scale_p2) ? own_scale : ctl_update_scale_p2;

  // Register the read word and v
  always_ff @(posedge clk) begin
    op_p3   <= ctl_update_op_p2;
    mode_p3 <= ctl_update_mode_p2;
    y_p3    <= corr_update_y_p2;
    word_p3 <= ram_update_word_p2;
    v_i_p3  <= limit(u_i, scale);
    v_q_p3  <= limit(u_q, scale);
  end

  assign acq_p3 = acq_word_t'(word_p3);
  assign h_p3   = mnr_iq27_t'(word_p3[2*EST_WIDTH-1:0]);

  // Multiply v by the previous y, and add y to H
  always_ff @(posedge clk) begin
    op_p4    <= op_p3;
    mode_p4  <= mode_p3;
    v_i_p4   <= v_i_p3;
    v_q_p4   <= v_q_p3;
    acq_p4   <= acq_p3;
    vi_pi_p4 <= v_i_p3 * acq_p3.prev_i;
    vq_pq_p4 <= v_q_p3 * acq_p3.prev_q;
    vq_pi_p4 <= v_q_p3 * acq_p3.prev_i;
    vi_pq_p4 <= v_i_p3 * acq_p3.prev_q;
    if (op_p3 == OP_WRITE) begin
      h_i_p4 <= EST_WIDTH'(y_p3.i);
      h_q_p4 <= EST_WIDTH'(y_p3.q);
    end else begin
      h_i_p4 <= h_p3.i + EST_WIDTH'(y_p3.i);
      h_q_p4 <= h_p3.q + EST_WIDTH'(y_p3.q);
    end
  end

  // Form the new word
  // D wraps at 23 bits. A block of at most 32 frames cannot reach the limit.
  assign product_i = ACQ_D_WIDTH'(SUM_WIDTH'(vi_pi_p4) + SUM_WIDTH'(vq_pq_p4));
  assign product_q = ACQ_D_WIDTH'(SUM_WIDTH'(vq_pi_p4) - SUM_WIDTH'(vi_pq_p4));

  always_comb begin
    acq_next.prev_i = v_i_p4;
    acq_next.prev_q = v_q_p4;
    unique case (op_p4)
      OP_ADD: begin
        acq_next.d_i = acq_p4.d_i + product_i;
        acq_next.d_q = acq_p4.d_q + product_q;
      end
      OP_FIRST: begin
        acq_next.d_i = product_i;
        acq_next.d_q = product_q;
      end
      default: begin
        acq_next.d_i = '0;
        acq_next.d_q = '0;
      end
    endcase
    est_next.zero = '0;
    est_next.h.i  = h_i_p4;
    est_next.h.q  = h_q_p4;
  end

  always_ff @(posedge clk) begin
    if (op_p4 == OP_PEEK) begin
      update_ram_word_p5 <= ENGINE_WORD_WIDTH'(acq_p4);
    end else if (op_p4 == OP_ZERO || op_p4 == OP_NONE) begin
      update_ram_word_p5 <= '0;
    end else if (mode_p4 == ENGINE_ACQUIRE) begin
      update_ram_word_p5 <= ENGINE_WORD_WIDTH'(acq_next);
    end else begin
      update_ram_word_p5 <= ENGINE_WORD_WIDTH'(est_next);
    end
  end

endmodule
