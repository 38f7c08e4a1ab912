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
  mnr_notch_phasor_t twiddle_q;
  logic [NOTCH_TABLE_INDEX_WIDTH-1:0] twiddle_index;

  assign twiddle_index = second_half ? '0 :
      NOTCH_TABLE_INDEX_WIDTH'(NOTCH_TABLE_INDEX_WIDTH'(count_q) << INDEX_SHIFT);

  always_ff @(posedge clk) begin
    if (fft_stage_advance) begin
      value_q   <= butterfly;
      twiddle_q <= notch_phasor(twiddle_index);
    end
  end

  // Rotate, round and drop the guard bit
  // The components stay within +/-1,500, so the rounded result fits the word.
  logic signed [PRODUCT_WIDTH-1:0] rotated_i, rotated_q;
  // verilator lint_off UNUSEDSIGNAL
  logic signed [PRODUCT_WIDTH-1:0] rounded_i, rounded_q;
  // verilator lint_on UNUSEDSIGNAL

  assign rotated_i = PRODUCT_WIDTH'(value_q.i) * PRODUCT_WIDTH'(twiddle_q.cos) +
      PRODUCT_WIDTH'(value_q.q) * PRODUCT_WIDTH'(twiddle_q.sin);
  assign rotated_q = PRODUCT_WIDTH'(value_q.q) * PRODUCT_WIDTH'(twiddle_q.cos) -
      PRODUCT_WIDTH'(value_q.i) * PRODUCT_WIDTH'(twiddle_q.sin);
  assign rounded_i = (rotated_i + ROUND) >>> ROUND_SHIFT;
  assign rounded_q = (rotated_q + ROUND) >>> ROUND_SHIFT;

  always_ff @(posedge clk) begin
    if (fft_stage_advance) begin
      stage_fft_i_q <= rounded_i[WIDTH-1:0];
      stage_fft_q_q <= rounded_q[WIDTH-1:0];
    end
  end

endmodule
