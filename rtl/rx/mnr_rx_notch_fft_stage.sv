// Notch search FFT stage

module mnr_rx_notch_fft_stage
  import mnr_rx_notch_pkg::*;
  import mnr_rx_notch_table_pkg::*;
#(
    parameter  int STAGE = 0,
    parameter  int START = 0,
    localparam int WIDTH = NOTCH_FFT_WIDTH
) (
    input logic clk,
    input logic rst_n,

    input logic                    fft_stage_restart,
    input logic                    fft_stage_advance,
    input logic signed [WIDTH-1:0] fft_stage_i,
    input logic signed [WIDTH-1:0] fft_stage_q,

    output logic signed [WIDTH-1:0] stage_fft_i_q,
    output logic signed [WIDTH-1:0] stage_fft_q_q
);

  localparam int HALF = (2 ** NOTCH_FFT_LOG2) >> (STAGE + 1);
  localparam int COUNT_WIDTH = NOTCH_FFT_LOG2 - STAGE;
  localparam int HALF_BIT = NOTCH_FFT_LOG2 - STAGE - 1;
  localparam int WIDE = WIDTH + 1;
  localparam int PRODUCT_WIDTH = WIDE + NOTCH_TABLE_WIDTH;
  localparam int ROUND_SHIFT = NOTCH_TABLE_WIDTH - 1;
  localparam int INDEX_SHIFT = STAGE + 3;
  localparam int RAM_HALF_MIN = 16;
  localparam int EIGHTH_STAGE = 3;

  localparam logic signed [PRODUCT_WIDTH-1:0] ROUND = PRODUCT_WIDTH'(1) <<< (ROUND_SHIFT - 1);

  typedef struct packed {
    logic signed [WIDE-1:0] i;
    logic signed [WIDE-1:0] q;
  } wide_iq_t;

  // Position inside the span of two halves
  logic [COUNT_WIDTH-1:0] count_q;
  logic second_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (fft_stage_restart) begin
      count_q <= COUNT_WIDTH'(START);
    end else if (fft_stage_advance) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign second_half = count_q[HALF_BIT];

  // Delay line of one half span
  // The first half stores the inputs, and the second half stores the differences, which leave
  // during the first half of the next span.
  wide_iq_t delayed, entry, butterfly;
  wide_iq_t incoming;

  assign incoming = '{i: WIDE'(fft_stage_i), q: WIDE'(fft_stage_q)};

  always_comb begin
    if (second_half) begin
      butterfly = '{i: delayed.i + incoming.i, q: delayed.q + incoming.q};
      entry = '{i: delayed.i - incoming.i, q: delayed.q - incoming.q};
    end else begin
      butterfly = delayed;
      entry = incoming;
    end
  end

  // Keep the long delay lines in a RAM, read one slot ahead of the write
  if (HALF >= RAM_HALF_MIN) begin : g_ram
    localparam int RAM_DEPTH = 32;
    localparam int RAM_WIDTH = 46;
    localparam int SLOT_WIDTH = $clog2(HALF);

    logic [SLOT_WIDTH-1:0] slot_q, next_slot;
    // The macro word is wider than a complex word, so its upper bits are never read.
    // verilator lint_off UNUSEDSIGNAL
    logic [RAM_WIDTH-1:0] read_word;
    // verilator lint_on UNUSEDSIGNAL

    assign next_slot = slot_q + 1'b1;
    assign delayed   = wide_iq_t'(read_word[$bits(wide_iq_t)-1:0]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_q <= '0;
      end else if (fft_stage_advance) begin
        slot_q <= next_slot;
      end
    end

    mnr_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(RAM_WIDTH)
    ) u_delay (
        .clk         (clk),
        .read_enable (fft_stage_advance),
        .read_addr   ($clog2(RAM_DEPTH)'(next_slot)),
        .read_data   (read_word),
        .write_enable(fft_stage_advance),
        .write_addr  ($clog2(RAM_DEPTH)'(slot_q)),
        .write_data  (RAM_WIDTH'(entry))
    );
  end else begin : g_flops
    wide_iq_t delay_q[HALF];

    assign delayed = delay_q[HALF-1];

    always_ff @(posedge clk) begin
      if (fft_stage_advance) begin
        delay_q[0] <= entry;
        for (int slot = 1; slot < HALF; slot++) begin
          delay_q[slot] <= delay_q[slot-1];
        end
      end
    end
  end

  // Register the butterfly output with its twiddle
  // Sums take the phasor of index 0, which halves them with the same rounding as the differences.
  wide_iq_t value_q;
  // The late stages read only the eighth-turn bits of the index.
  // verilator lint_off UNUSEDSIGNAL
  logic [NOTCH_TABLE_INDEX_WIDTH-1:0] twiddle_index;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [PRODUCT_WIDTH-1:0] rotated_i, rotated_q;

  assign twiddle_index = second_half ? '0 :
      NOTCH_TABLE_INDEX_WIDTH'(NOTCH_TABLE_INDEX_WIDTH'(count_q) << INDEX_SHIFT);

  always_ff @(posedge clk) begin
    if (fft_stage_advance) begin
      value_q <= butterfly;
    end
  end

  // Rotate by a table phasor in the early stages
  if (STAGE < EIGHTH_STAGE) begin : g_table
    mnr_notch_phasor_t twiddle_q;

    always_ff @(posedge clk) begin
      if (fft_stage_advance) begin
        twiddle_q <= notch_phasor(twiddle_index);
      end
    end

    assign rotated_i = PRODUCT_WIDTH'(value_q.i) * PRODUCT_WIDTH'(twiddle_q.cos) +
        PRODUCT_WIDTH'(value_q.q) * PRODUCT_WIDTH'(twiddle_q.sin);
    assign rotated_q = PRODUCT_WIDTH'(value_q.q) * PRODUCT_WIDTH'(twiddle_q.cos) -
        PRODUCT_WIDTH'(value_q.i) * PRODUCT_WIDTH'(twiddle_q.sin);
  end else begin : g_eighth
    // Rotate by eighth turns with constant products in the late stages
    // The table holds 64 and 45 (64 cos 45 degrees rounded) there, so the products below equal
    // the table products bit for bit.
    localparam int EIGHTH_SCALE = 45;
    localparam int TURN_SHIFT = NOTCH_TABLE_INDEX_WIDTH - 3;
    localparam int UNIT_SHIFT = NOTCH_TABLE_WIDTH - 2;

    logic [1:0] eighth_q;
    logic signed [PRODUCT_WIDTH-1:0] in_phase, quadrature, phase_sum, phase_difference;
    logic signed [PRODUCT_WIDTH-1:0] scaled_sum, scaled_difference;

    always_ff @(posedge clk) begin
      if (fft_stage_advance) begin
        eighth_q <= twiddle_index[TURN_SHIFT+:2];
      end
    end

    assign in_phase = PRODUCT_WIDTH'(value_q.i);
    assign quadrature = PRODUCT_WIDTH'(value_q.q);
    assign phase_sum = in_phase + quadrature;
    assign phase_difference = quadrature - in_phase;
    assign scaled_sum = phase_sum * PRODUCT_WIDTH'(EIGHTH_SCALE);
    assign scaled_difference = phase_difference * PRODUCT_WIDTH'(EIGHTH_SCALE);

    always_comb begin
      unique case (eighth_q)
        2'd0: begin
          rotated_i = in_phase <<< UNIT_SHIFT;
          rotated_q = quadrature <<< UNIT_SHIFT;
        end
        2'd1: begin
          rotated_i = scaled_sum;
          rotated_q = scaled_difference;
        end
        2'd2: begin
          rotated_i = quadrature <<< UNIT_SHIFT;
          rotated_q = -(in_phase <<< UNIT_SHIFT);
        end
        default: begin
          rotated_i = scaled_difference;
          rotated_q = -scaled_sum;
        end
      endcase
    end
  end

  // Round and drop the guard bit
  // The components stay within +/-1,500, so the rounded result fits the word.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [PRODUCT_WIDTH-1:0] rounded_i, rounded_q;
  // verilator lint_on UNUSEDSIGNAL

  assign rounded_i = (rotated_i + ROUND) >>> ROUND_SHIFT;
  assign rounded_q = (rotated_q + ROUND) >>> ROUND_SHIFT;

  always_ff @(posedge clk) begin
    if (fft_stage_advance) begin
      stage_fft_i_q <= rounded_i[WIDTH-1:0];
      stage_fft_q_q <= rounded_q[WIDTH-1:0];
    end
  end

endmodule
