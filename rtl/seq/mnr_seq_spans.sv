// Sequencer spans from the configuration

module mnr_seq_spans
  import mnr_pkg::*;
#(
    localparam int DUMP_WORDS_WIDTH = 16
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the length, window and timing fields are read here.
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    output logic [      TIME_WIDTH-1:0] spans_seq_slack,
    output logic [      TIME_WIDTH-1:0] spans_seq_window,
    output logic [      TIME_WIDTH-1:0] spans_seq_preamble,
    output logic [      TIME_WIDTH-1:0] spans_seq_round_window,
    output logic [      TIME_WIDTH-1:0] spans_seq_round_preamble,
    output logic [      TIME_WIDTH-1:0] spans_seq_delim,
    output logic [      TIME_WIDTH-1:0] spans_seq_header,
    output logic [      TIME_WIDTH-1:0] spans_seq_payload_fixed,
    output logic [      TIME_WIDTH-1:0] spans_seq_tx_frame,
    output logic [      TIME_WIDTH-1:0] spans_seq_dump,
    output logic [DUMP_WORDS_WIDTH-1:0] spans_seq_dump_words,
    output logic [      TIME_WIDTH-1:0] spans_seq_reply_offset
);

  localparam int SYMBOL_SHIFT = 9;
  localparam int SLACK_SHIFT = 11;
  localparam int SAMPLE_SHIFT = 6;
  localparam int PAYLOAD_PERIOD_SHIFT = 14;
  localparam int HEADER_SAMPLES = HEADER_BITS * HEADER_PERIODS_PER_BIT * DATA_PERIOD_SAMPLES;
  localparam int PAYLOAD_CRC_BITS = 16;
  localparam int PAYLOAD_EXTRA_BITS = PAYLOAD_CRC_BITS + TAIL_BITS;
  localparam int TAIL_PERIODS = 2 * PAYLOAD_EXTRA_BITS;
  localparam int FRAME_PAD_SYMBOLS = DELIM_SYMBOLS + GUARD_SYMBOLS;
  localparam int TX_FIXED_SAMPLES = HEADER_SAMPLES + TAIL_PERIODS * DATA_PERIOD_SAMPLES + PULSE_TAPS;
  localparam int TX_SLACK_CLOCKS = 64;
  localparam int DUMP_CLOCKS_PER_WORD = 4;
  localparam int DUMP_SEQUENCE_WORDS = NUM_ANTENNAS * STS_PULSES_PER_BLOCK;
  localparam int SYMBOL_COUNT_PAD_WIDTH = SYMBOL_COUNT_WIDTH + 1;
  localparam int REPLY_PRODUCT_WIDTH = SYMBOL_COUNT_PAD_WIDTH + CODE_LEN_WIDTH;

  localparam logic [TIME_WIDTH-1:0] CLOCK_UNITS = TIME_WIDTH'(UNITS_PER_CLOCK);
  localparam logic [TIME_WIDTH-1:0] TX_SLACK_UNITS = TIME_WIDTH'(UNITS_PER_CLOCK * TX_SLACK_CLOCKS);
  localparam logic [TIME_WIDTH-1:0] GROUP_DELAY_UNITS = TIME_WIDTH'(PULSE_GROUP_DELAY_UNITS);

  // First stage, products and sums of the configuration
  logic [2*CODE_LEN_WIDTH-1:0] slack_product_p1;
  logic [16+CODE_LEN_WIDTH-1:0] window_product_p1;
  logic [16+CODE_LEN_WIDTH-1:0] round_window_product_p1;
  logic [SYMBOL_COUNT_WIDTH+CODE_LEN_WIDTH-1:0] delim_product_p1;
  logic [REPLY_PRODUCT_WIDTH-1:0] reply_product_p1;
  logic [SYMBOL_COUNT_PAD_WIDTH-1:0] reply_symbols;
  logic [TIME_WIDTH-1:0] header_samples_p1;
  logic [TIME_WIDTH-1:0] bus_units_p1;
  logic [TIME_WIDTH-1:0] tx_preamble_product_p1;
  logic [TIME_WIDTH-1:0] tx_rest_samples_p1;
  logic [TIME_WIDTH-1:0] dump_clocks_p1;
  logic [DUMP_WORDS_WIDTH-1:0] dump_words_p1;
  logic [15:0] tx_ant_delay_p1;

  // Symbol periods from a launch to the RMARKER of its frame
  assign reply_symbols = SYMBOL_COUNT_PAD_WIDTH'(cfg.pre_symbols) + SYMBOL_COUNT_PAD_WIDTH'(DELIM_SYMBOLS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slack_product_p1        <= '0;
      window_product_p1       <= '0;
      round_window_product_p1 <= '0;
      delim_product_p1        <= '0;
      reply_product_p1        <= '0;
      header_samples_p1       <= '0;
      bus_units_p1            <= '0;
      tx_preamble_product_p1  <= '0;
      tx_rest_samples_p1      <= '0;
      dump_clocks_p1          <= '0;
      dump_words_p1           <= '0;
      tx_ant_delay_p1         <= '0;
    end else begin
      slack_product_p1 <= ((2 * CODE_LEN_WIDTH)'(cfg.acq_block) + (2 * CODE_LEN_WIDTH)'(2)) *
          (2 * CODE_LEN_WIDTH)'(cfg.code_len);
      window_product_p1 <= cfg.rx_window * cfg.code_len;
      round_window_product_p1 <= cfg.round_rx_window * cfg.code_len;
      delim_product_p1 <= cfg.rx_delim_limit * cfg.code_len;
      reply_product_p1 <= REPLY_PRODUCT_WIDTH'(reply_symbols) * REPLY_PRODUCT_WIDTH'(cfg.code_len);
      header_samples_p1 <= (TIME_WIDTH'(cfg.code_len) << 5) + (TIME_WIDTH'(cfg.sts_pulses) << 7) +
          TIME_WIDTH'(HEADER_SAMPLES);
      bus_units_p1 <= (TIME_WIDTH'(cfg.bus_timeout) << 7) + (TIME_WIDTH'(cfg.bus_timeout) << 6);
      tx_preamble_product_p1 <= TIME_WIDTH'(cfg.code_len) *
          (TIME_WIDTH'(cfg.pre_symbols) + TIME_WIDTH'(FRAME_PAD_SYMBOLS));
      tx_rest_samples_p1 <= (TIME_WIDTH'(cfg.sts_pulses) << 7) +
          (TIME_WIDTH'(cfg.tx_header[PAYLOAD_LENGTH_WIDTH-1:0]) << 11) + TIME_WIDTH'(TX_FIXED_SAMPLES);
      dump_clocks_p1 <= (TIME_WIDTH'(cfg.code_len) << 6) +
          TIME_WIDTH'(DUMP_CLOCKS_PER_WORD * DUMP_SEQUENCE_WORDS) + TIME_WIDTH'(cfg.bus_timeout);
      dump_words_p1 <= (DUMP_WORDS_WIDTH'(cfg.code_len) << 4) + DUMP_WORDS_WIDTH'(DUMP_SEQUENCE_WORDS);
      tx_ant_delay_p1 <= cfg.tx_ant_delay;
    end
  end

  // Second stage, spans in units
  logic [TIME_WIDTH-1:0] slack_span_q;
  logic [TIME_WIDTH-1:0] window_span_q;
  logic [TIME_WIDTH-1:0] preamble_span_q;
  logic [TIME_WIDTH-1:0] round_window_span_q;
  logic [TIME_WIDTH-1:0] round_preamble_span_q;
  logic [TIME_WIDTH-1:0] delim_span_q;
  logic [TIME_WIDTH-1:0] header_span_q;
  logic [TIME_WIDTH-1:0] payload_fixed_q;
  logic [TIME_WIDTH-1:0] tx_frame_span_q;
  logic [TIME_WIDTH-1:0] dump_span_q;
  logic [TIME_WIDTH-1:0] reply_offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slack_span_q          <= '0;
      window_span_q         <= '0;
      preamble_span_q       <= '0;
      round_window_span_q   <= '0;
      round_preamble_span_q <= '0;
      delim_span_q          <= '0;
      header_span_q         <= '0;
      payload_fixed_q       <= '0;
      tx_frame_span_q       <= '0;
      dump_span_q           <= '0;
      reply_offset_q        <= '0;
    end else begin
      slack_span_q <= TIME_WIDTH'(slack_product_p1) << SLACK_SHIFT;
      window_span_q <= (TIME_WIDTH'(window_product_p1) << SYMBOL_SHIFT) + CLOCK_UNITS;
      preamble_span_q <= (TIME_WIDTH'(window_product_p1) << SYMBOL_SHIFT) +
          (TIME_WIDTH'(slack_product_p1) << SLACK_SHIFT) + CLOCK_UNITS;
      round_window_span_q <= (TIME_WIDTH'(round_window_product_p1) << SYMBOL_SHIFT) + CLOCK_UNITS;
      round_preamble_span_q <= (TIME_WIDTH'(round_window_product_p1) << SYMBOL_SHIFT) +
          (TIME_WIDTH'(slack_product_p1) << SLACK_SHIFT) + CLOCK_UNITS;
      delim_span_q <= (TIME_WIDTH'(delim_product_p1) << SYMBOL_SHIFT) +
          (TIME_WIDTH'(slack_product_p1) << SLACK_SHIFT);
      header_span_q <= (header_samples_p1 << SAMPLE_SHIFT) +
          (TIME_WIDTH'(slack_product_p1) << SLACK_SHIFT);
      payload_fixed_q <= (TIME_WIDTH'(PAYLOAD_EXTRA_BITS) << PAYLOAD_PERIOD_SHIFT) +
          (TIME_WIDTH'(slack_product_p1) << SLACK_SHIFT) + bus_units_p1;
      tx_frame_span_q <= (tx_preamble_product_p1 << SYMBOL_SHIFT) +
          (tx_rest_samples_p1 << SAMPLE_SHIFT) + TX_SLACK_UNITS;
      dump_span_q <= (dump_clocks_p1 << 7) + (dump_clocks_p1 << 6);
      reply_offset_q <= (TIME_WIDTH'(reply_product_p1) << SYMBOL_SHIFT) + GROUP_DELAY_UNITS +
          TIME_WIDTH'(tx_ant_delay_p1);
    end
  end

  assign spans_seq_slack = slack_span_q;
  assign spans_seq_window = window_span_q;
  assign spans_seq_preamble = preamble_span_q;
  assign spans_seq_round_window = round_window_span_q;
  assign spans_seq_round_preamble = round_preamble_span_q;
  assign spans_seq_delim = delim_span_q;
  assign spans_seq_header = header_span_q;
  assign spans_seq_payload_fixed = payload_fixed_q;
  assign spans_seq_tx_frame = tx_frame_span_q;
  assign spans_seq_dump = dump_span_q;
  assign spans_seq_dump_words = dump_words_p1;
  assign spans_seq_reply_offset = reply_offset_q;

endmodule
