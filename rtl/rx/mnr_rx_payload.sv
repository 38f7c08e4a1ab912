// Payload decoder and frame check

module mnr_rx_payload
  import mnr_pkg::*;
  import mnr_rx_header_pkg::*;
  import mnr_rx_viterbi_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only PAYLOAD_SHIFT is read
    // verilator lint_off UNUSEDSIGNAL
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    input logic                            ctl_pay_start,
    input logic [PAYLOAD_LENGTH_WIDTH-1:0] ctl_pay_length,
    input logic                            ctl_pay_abort,

    input logic                                hdr_pay_soft_valid_p0,
    input logic signed [       SOFT_WIDTH-1:0] hdr_pay_soft_p0,
    input logic        [WEIGHT_LOG2_WIDTH-1:0] hdr_pay_soft_scale,
    input logic                                hdr_pay_fault,

    output logic pay_ctl_busy,
    output logic pay_ctl_done,
    output logic pay_ctl_ok,

    output logic       pay_dma_byte_valid,
    output logic [7:0] pay_dma_byte
);

  localparam int ROUND_WIDTH = SOFT_WIDTH + 2;
  localparam int SHIFT_WIDTH = 5;
  localparam int SHIFT_SUM_WIDTH = SHIFT_WIDTH + 1;
  localparam int SHIFT_MAX = ROUND_WIDTH - 1;
  localparam int COUNT_WIDTH = $clog2(8 * PAYLOAD_BYTES_MAX + PAYLOAD_CRC_BITS + TAIL_BITS + 1);
  localparam int BYTE_BITS = 8;
  localparam int BYTE_INDEX_WIDTH = $clog2(BYTE_BITS);
  localparam int EXTRA_BITS = PAYLOAD_CRC_BITS + TAIL_BITS;

  typedef enum logic [1:0] {
    PAY_IDLE,
    PAY_RUN,
    PAY_FLUSH
  } pay_state_t;

  pay_state_t state_q;
  logic [COUNT_WIDTH-1:0] data_bits_q;
  logic [COUNT_WIDTH-1:0] check_end_q;
  logic [COUNT_WIDTH-1:0] steps_q;
  logic [COUNT_WIDTH-1:0] pairs_q;
  logic [COUNT_WIDTH-1:0] bits_q;
  logic byte_last;
  logic [COUNT_WIDTH-1:0] payload_bits;
  logic [SHIFT_SUM_WIDTH-1:0] shift_sum;
  logic [SHIFT_WIDTH-1:0] shift_q;

  logic valid_p1;
  logic signed [ROUND_WIDTH-1:0] rounded_p1;
  logic signed [ROUND_WIDTH-1:0] shifted;
  logic valid_p2;
  logic signed [VIT_SOFT_WIDTH-1:0] soft_p2;

  logic second_q;
  logic signed [VIT_SOFT_WIDTH-1:0] first_q;
  logic pair_valid_p3;
  logic pair_last_p3;
  vit_soft_pair_t pair_p3;
  logic vit_start_q;
  logic last_pair;
  logic frame_stop;

  logic vit_busy;
  logic vit_overrun;
  logic bit_valid;
  logic bit_value;
  logic bit_last;
  logic overrun_seen_q;
  logic soft_nonzero_q;

  logic [BYTE_BITS-2:0] byte_q;
  logic data_bit;
  logic check_bit;
  logic [PAYLOAD_CRC_BITS-1:0] crc;

  assign payload_bits = COUNT_WIDTH'(ctl_pay_length) << BYTE_INDEX_WIDTH;

  // Take a new frame on the header result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_bits_q <= '0;
      check_end_q <= '0;
      steps_q <= '0;
    end else if (ctl_pay_start) begin
      data_bits_q <= payload_bits;
      check_end_q <= payload_bits + COUNT_WIDTH'(PAYLOAD_CRC_BITS);
      steps_q <= payload_bits + COUNT_WIDTH'(EXTRA_BITS);
    end
  end

  // Add the weight scale to PAYLOAD_SHIFT
  // Shifts past the rounded width all give zero, so the sum is limited there.
  assign shift_sum = SHIFT_SUM_WIDTH'(cfg.payload_shift) + SHIFT_SUM_WIDTH'(hdr_pay_soft_scale);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= '0;
    end else if (ctl_pay_start) begin
      shift_q <= (shift_sum > SHIFT_SUM_WIDTH'(SHIFT_MAX)) ? SHIFT_WIDTH'(SHIFT_MAX) :
          SHIFT_WIDTH'(shift_sum);
    end
  end

  // Drop the frame in flight on an abort or a header fault
  // The decoder stops in the same clock, so a soft value left in the pipeline
  // would reach it idle and be reported as an overrun.
  assign frame_stop = ctl_pay_abort || hdr_pay_fault;

  // Round the soft value at the shift point
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
    end else if (frame_stop || ctl_pay_start) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
    end else begin
      valid_p1 <= hdr_pay_soft_valid_p0 && (state_q == PAY_RUN);
      valid_p2 <= valid_p1;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_pay_soft_valid_p0) begin
      rounded_p1 <= (shift_q == '0) ? ROUND_WIDTH'(hdr_pay_soft_p0) :
          ROUND_WIDTH'(hdr_pay_soft_p0) + (ROUND_WIDTH'(1) << (shift_q - 1'b1));
    end
  end

  // Shift and limit to the decoder's six bits
  assign shifted = rounded_p1 >>> shift_q;

  always_ff @(posedge clk) begin
    if (valid_p1) begin
      if (shifted > ROUND_WIDTH'(VIT_SOFT_LIMIT)) begin
        soft_p2 <= VIT_SOFT_WIDTH'(VIT_SOFT_LIMIT);
      end else if (shifted < -ROUND_WIDTH'(VIT_SOFT_LIMIT)) begin
        soft_p2 <= -VIT_SOFT_WIDTH'(VIT_SOFT_LIMIT);
      end else begin
        soft_p2 <= VIT_SOFT_WIDTH'(shifted);
      end
    end
  end

  // Pair the periods, the 171 output first
  assign last_pair = valid_p2 && second_q && (pairs_q == steps_q - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
      pairs_q <= '0;
      pair_valid_p3 <= 1'b0;
      pair_last_p3 <= 1'b0;
      vit_start_q <= 1'b0;
    end else if (frame_stop || ctl_pay_start) begin
      second_q <= 1'b0;
      pairs_q <= '0;
      pair_valid_p3 <= 1'b0;
      pair_last_p3 <= 1'b0;
      vit_start_q <= ctl_pay_start && !ctl_pay_abort;
    end else begin
      vit_start_q   <= 1'b0;
      pair_valid_p3 <= valid_p2 && second_q;
      pair_last_p3  <= last_pair;
      if (valid_p2) begin
        second_q <= !second_q;
        if (second_q) begin
          pairs_q <= pairs_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p2 && !second_q) begin
      first_q <= soft_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p2 && second_q) begin
      pair_p3.g0 <= first_q;
      pair_p3.g1 <= soft_p2;
    end
  end

  // Decode, ending the frame with the last pair
  mnr_rx_viterbi u_viterbi (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_vit_start        (vit_start_q),
      .ctl_vit_end          (pair_last_p3),
      .ctl_vit_abort        (frame_stop),
      .dem_vit_soft_valid_p0(pair_valid_p3),
      .dem_vit_soft_p0      (pair_p3),
      .vit_ctl_busy         (vit_busy),
      .vit_ctl_overrun      (vit_overrun),
      .vit_pack_bit_valid   (bit_valid),
      .vit_pack_bit         (bit_value),
      .vit_pack_bit_last    (bit_last)
  );

  // Count the decoded bits and sort them into data, check and tail
  assign data_bit  = bit_valid && (bits_q < data_bits_q);
  assign check_bit = bit_valid && (bits_q < check_end_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bits_q <= '0;
      overrun_seen_q <= 1'b0;
    end else if (ctl_pay_start) begin
      bits_q <= '0;
      overrun_seen_q <= 1'b0;
    end else begin
      if (bit_valid) begin
        bits_q <= bits_q + 1'b1;
      end
      if (vit_overrun) begin
        overrun_seen_q <= 1'b1;
      end
    end
  end

  // Note any decoder input that is not zero
  // Decisions from all-zero inputs carry no information, so such a frame is
  // never reported good, whatever the frame check says.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_nonzero_q <= 1'b0;
    end else if (ctl_pay_start) begin
      soft_nonzero_q <= 1'b0;
    end else if (valid_p2 && (soft_p2 != '0)) begin
      soft_nonzero_q <= 1'b1;
    end
  end

  // Pack bytes, bit 0 first
  assign byte_last = bits_q[BYTE_INDEX_WIDTH-1:0] == BYTE_INDEX_WIDTH'(BYTE_BITS - 1);

  always_ff @(posedge clk) begin
    if (data_bit) begin
      byte_q <= {bit_value, byte_q[BYTE_BITS-2:1]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pay_dma_byte_valid <= 1'b0;
    end else begin
      pay_dma_byte_valid <= data_bit && byte_last && (state_q != PAY_IDLE);
    end
  end

  always_ff @(posedge clk) begin
    if (data_bit && byte_last) begin
      pay_dma_byte <= {bit_value, byte_q};
    end
  end

  // Check the frame over the data bits and the received check bits
  // Shifting the received check through the register leaves zero exactly when
  // it matches the check of the data bits.
  mnr_crc16 u_crc (
      .clk     (clk),
      .rst_n   (rst_n),
      .load_p0 (ctl_pay_start),
      .init_p0 (PAYLOAD_CRC_INIT),
      .shift_p0(check_bit),
      .bit_p0  (bit_value),
      .crc_q   (crc)
  );

  // Frame state and result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PAY_IDLE;
      pay_ctl_done <= 1'b0;
      pay_ctl_ok <= 1'b0;
    end else begin
      pay_ctl_done <= 1'b0;
      if (ctl_pay_abort) begin
        state_q <= PAY_IDLE;
      end else if (ctl_pay_start) begin
        state_q <= PAY_RUN;
        pay_ctl_ok <= 1'b0;
      end else begin
        unique case (state_q)
          PAY_IDLE: state_q <= PAY_IDLE;
          PAY_RUN: begin
            if (hdr_pay_fault) begin
              state_q <= PAY_IDLE;
              pay_ctl_done <= 1'b1;
              pay_ctl_ok <= 1'b0;
            end else if (last_pair) begin
              state_q <= PAY_FLUSH;
            end
          end
          PAY_FLUSH: begin
            if (bit_valid && bit_last) begin
              state_q <= PAY_IDLE;
              pay_ctl_done <= 1'b1;
              pay_ctl_ok <= (crc == '0) && soft_nonzero_q && !overrun_seen_q && !vit_overrun &&
                  (bits_q == steps_q - 1'b1);
            end
          end
          default:  state_q <= PAY_IDLE;
        endcase
      end
    end
  end

  assign pay_ctl_busy = (state_q != PAY_IDLE) || vit_busy;

endmodule
