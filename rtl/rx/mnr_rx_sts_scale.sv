// Sequence power comparison

module mnr_rx_sts_scale
  import mnr_pkg::*;
  import mnr_rx_sts_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The unit reads only its own fields of the configuration
    // verilator lint_off UNUSEDSIGNAL
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic [2*CODE_LEN_MAX-1:0] regs_scale_code,

    input logic                          chk_scale_start,
    input logic                          chk_scale_abort,
    input logic [SYMBOL_COUNT_WIDTH-1:0] ctl_scale_frames,

    input logic                       fp_scale_known,
    input logic [STS_POWER_WIDTH-1:0] fp_scale_power,

    input logic                       chk_scale_power_valid,
    input logic [STS_POWER_WIDTH-1:0] chk_scale_power,

    output logic scale_chk_done,
    output logic scale_chk_weak
);

  localparam int INDEX_WIDTH = CODE_LEN_WIDTH;
  localparam int WEIGHT_WIDTH = CODE_LEN_WIDTH;
  localparam int COPIES_WIDTH = 20;
  localparam int MULTIPLE_WIDTH = 6;
  localparam int SQUARE_WIDTH = 2 * MULTIPLE_WIDTH;
  localparam int FRACTION_WIDTH = 19;
  localparam int A_WIDTH = 40;
  localparam int B_WIDTH = STS_POWER_WIDTH;
  localparam int PRODUCT_WIDTH = A_WIDTH + B_WIDTH;
  localparam int COMPARE_WIDTH = PRODUCT_WIDTH + 2;

  typedef enum logic [3:0] {
    SCALE_IDLE,
    SCALE_COUNT,
    SCALE_WAIT_FP,
    SCALE_COPIES,
    SCALE_SQUARE,
    SCALE_REFERENCE,
    SCALE_WAIT_POWER,
    SCALE_SEQUENCE,
    SCALE_SHIFT,
    SCALE_COMPARE
  } scale_state_t;

  scale_state_t state_q;
  logic [CODE_LEN_WIDTH-1:0] length_q;
  logic [INDEX_WIDTH-1:0] index_q;
  logic [WEIGHT_WIDTH-1:0] weight_q;
  logic [SYMBOL_COUNT_WIDTH-1:0] signal_frames_q;
  logic [MULTIPLE_WIDTH-1:0] multiple_q;
  logic [SQUARE_WIDTH-1:0] multiple_square_q;
  logic [FRACTION_WIDTH-1:0] fraction_square_q;
  logic [COPIES_WIDTH-1:0] copies_q;
  logic [A_WIDTH-1:0] copies_square_q;
  logic [PRODUCT_WIDTH-1:0] reference_q;
  logic [COMPARE_WIDTH-1:0] shifted_q;
  logic [STS_POWER_WIDTH-1:0] power_q;
  logic power_seen_q;
  logic [4:0] fp_shift_q;
  logic [4:0] shift_steps_q;

  logic mul_start;
  logic [A_WIDTH-1:0] mul_a;
  logic [B_WIDTH-1:0] mul_b;
  logic mul_done;
  logic [PRODUCT_WIDTH-1:0] mul_product;

  // Keep the sequence power when it comes early
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_seen_q <= 1'b0;
      power_q <= '0;
    end else if (chk_scale_abort || chk_scale_start) begin
      power_seen_q <= 1'b0;
    end else if (chk_scale_power_valid) begin
      power_seen_q <= 1'b1;
      power_q <= chk_scale_power;
    end
  end

  // Step through the products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SCALE_IDLE;
      scale_chk_done <= 1'b0;
      scale_chk_weak <= 1'b0;
    end else if (chk_scale_abort) begin
      state_q <= SCALE_IDLE;
      scale_chk_done <= 1'b0;
    end else begin
      scale_chk_done <= 1'b0;
      unique case (state_q)
        SCALE_IDLE: begin
          if (chk_scale_start) begin
            state_q <= SCALE_COUNT;
          end
        end
        SCALE_COUNT: begin
          if (index_q == length_q) begin
            state_q <= SCALE_WAIT_FP;
          end
        end
        SCALE_WAIT_FP: begin
          if (fp_scale_known) begin
            state_q <= SCALE_COPIES;
          end
        end
        SCALE_COPIES: begin
          state_q <= SCALE_SQUARE;
        end
        SCALE_SQUARE: begin
          if (mul_done) begin
            state_q <= SCALE_REFERENCE;
          end
        end
        SCALE_REFERENCE: begin
          if (mul_done) begin
            state_q <= SCALE_WAIT_POWER;
          end
        end
        SCALE_WAIT_POWER: begin
          if (power_seen_q) begin
            state_q <= SCALE_SEQUENCE;
          end
        end
        SCALE_SEQUENCE: begin
          if (mul_done) begin
            state_q <= SCALE_SHIFT;
          end
        end
        SCALE_SHIFT: begin
          if (shift_steps_q == '0) begin
            state_q <= SCALE_COMPARE;
          end
        end
        SCALE_COMPARE: begin
          state_q <= SCALE_IDLE;
          scale_chk_done <= 1'b1;
          scale_chk_weak <= shifted_q < COMPARE_WIDTH'(reference_q);
        end
        default: state_q <= SCALE_IDLE;
      endcase
    end
  end

  // Count the non-zero code elements, one a clock
  always_ff @(posedge clk) begin
    if (chk_scale_start) begin
      length_q <= (cfg.code_len < CODE_LEN_WIDTH'(CODE_LEN_MIN)) ?
          CODE_LEN_WIDTH'(CODE_LEN_MIN) : cfg.code_len;
      index_q <= '0;
      weight_q <= '0;
      signal_frames_q <= (ctl_scale_frames > SYMBOL_COUNT_WIDTH'(DELIM_SYMBOLS)) ?
          ctl_scale_frames - SYMBOL_COUNT_WIDTH'(DELIM_SYMBOLS) : '0;
      multiple_q <= MULTIPLE_WIDTH'(cfg.sts_pulses >> STS_TAP_WIDTH);
      fp_shift_q <= cfg.fp_shift;
    end else if (state_q == SCALE_COUNT && index_q != length_q) begin
      index_q  <= index_q + 1'b1;
      weight_q <= weight_q + WEIGHT_WIDTH'(regs_scale_code[2*index_q]);
    end
  end

  // Form POWER_FRACTION m^2 while the code is counted
  always_ff @(posedge clk) begin
    if (state_q == SCALE_COUNT) begin
      multiple_square_q <= multiple_q * multiple_q;
      fraction_square_q <= FRACTION_WIDTH'(cfg.tamper_power_fraction * multiple_square_q);
    end
  end

  // Form G = (F - 8) K once K is known
  always_ff @(posedge clk) begin
    if (state_q == SCALE_WAIT_FP) begin
      copies_q <= COPIES_WIDTH'(signal_frames_q * weight_q);
    end
  end

  // Share one multiplier: G^2, then POWER_FRACTION m^2 p_p, then q_p G^2
  always_comb begin
    mul_start = 1'b0;
    mul_a = '0;
    mul_b = '0;
    unique case (state_q)
      SCALE_COPIES: begin
        mul_start = 1'b1;
      end
      SCALE_SQUARE: begin
        mul_start = mul_done;
      end
      SCALE_WAIT_POWER: begin
        mul_start = power_seen_q;
      end
      default: ;
    endcase
    unique case (state_q)
      SCALE_SQUARE: begin
        mul_a = A_WIDTH'(fraction_square_q);
        mul_b = fp_scale_power;
      end
      SCALE_WAIT_POWER: begin
        mul_a = copies_square_q;
        mul_b = power_q;
      end
      default: begin
        mul_a = A_WIDTH'(copies_q);
        mul_b = B_WIDTH'(copies_q);
      end
    endcase
  end

  mnr_rx_sts_multiply #(
      .A_WIDTH(A_WIDTH),
      .B_WIDTH(B_WIDTH)
  ) u_multiply (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (mul_start),
      .mul_abort  (chk_scale_abort),
      .mul_a      (mul_a),
      .mul_b      (mul_b),
      .mul_done   (mul_done),
      .mul_product(mul_product)
  );

  always_ff @(posedge clk) begin
    if (mul_done) begin
      unique case (state_q)
        SCALE_SQUARE: copies_square_q <= mul_product[A_WIDTH-1:0];
        SCALE_REFERENCE: reference_q <= mul_product;
        default: ;
      endcase
    end
  end

  // Undo the shifts of q and p
  // WEAK is 4 q_p G^2 < R 4^FP_SHIFT with R = POWER_FRACTION m^2 p_p, which
  // for FP_SHIFT >= 1 is (q_p G^2 >> (2 FP_SHIFT - 2)) < R, exactly. The
  // shift runs two bits a clock while the second search pass is still busy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_steps_q <= '0;
    end else if (state_q == SCALE_SEQUENCE && mul_done) begin
      shift_steps_q <= (fp_shift_q == '0) ? '0 : fp_shift_q - 1'b1;
    end else if (state_q == SCALE_SHIFT && shift_steps_q != '0) begin
      shift_steps_q <= shift_steps_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SCALE_SEQUENCE && mul_done) begin
      shifted_q <= (fp_shift_q == '0) ? {mul_product, 2'b00} : COMPARE_WIDTH'(mul_product);
    end else if (state_q == SCALE_SHIFT && shift_steps_q != '0) begin
      shifted_q <= shifted_q >> 2;
    end
  end

endmodule
