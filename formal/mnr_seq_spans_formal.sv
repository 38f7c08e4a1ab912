// Sequencer span proof

module mnr_seq_spans_formal
  import mnr_pkg::*;
#(
    localparam int DUMP_WORDS_WIDTH = 16
) (
    input logic     clk,
    input logic     rst_n,
    input mnr_cfg_t cfg
);

  localparam int STABLE_CLOCKS = 2;
  localparam longint SymbolUnits = 512;
  localparam logic [TIME_WIDTH-1:0] SPAN_LIMIT = TIME_WIDTH'(64'h40_0000_0000);

  logic [TIME_WIDTH-1:0] slack_span;
  logic [TIME_WIDTH-1:0] window_span;
  logic [TIME_WIDTH-1:0] preamble_span;
  logic [TIME_WIDTH-1:0] round_window_span;
  logic [TIME_WIDTH-1:0] round_preamble_span;
  logic [TIME_WIDTH-1:0] delim_span;
  logic [TIME_WIDTH-1:0] header_span;
  logic [TIME_WIDTH-1:0] payload_fixed;
  logic [TIME_WIDTH-1:0] tx_frame_span;
  logic [TIME_WIDTH-1:0] dump_span;
  logic [DUMP_WORDS_WIDTH-1:0] dump_words;
  logic [TIME_WIDTH-1:0] reply_offset;
  mnr_cfg_t cfg_q;
  logic [1:0] stable_q;
  longint length_units;
  longint slack_units;

  mnr_seq_spans u_spans (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .spans_seq_slack         (slack_span),
      .spans_seq_window        (window_span),
      .spans_seq_preamble      (preamble_span),
      .spans_seq_round_window  (round_window_span),
      .spans_seq_round_preamble(round_preamble_span),
      .spans_seq_delim         (delim_span),
      .spans_seq_header        (header_span),
      .spans_seq_payload_fixed (payload_fixed),
      .spans_seq_tx_frame      (tx_frame_span),
      .spans_seq_dump          (dump_span),
      .spans_seq_dump_words    (dump_words),
      .spans_seq_reply_offset  (reply_offset)
  );

  // Start in reset
  mnr_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Count the clocks the configuration has held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
      stable_q <= '0;
    end else begin
      cfg_q <= cfg;
      if (cfg != cfg_q) begin
        stable_q <= '0;
      end else if (stable_q != 2'(STABLE_CLOCKS)) begin
        stable_q <= stable_q + 1'b1;
      end
    end
  end

  // Bounds of the specification, in units
  assign length_units = SymbolUnits * longint'(cfg.code_len);
  assign slack_units  = 4 * (longint'(cfg.acq_block) + 2) * length_units;

  // Check every span once the configuration has held for two clocks
  always_comb begin
    if (rst_n && stable_q == 2'(STABLE_CLOCKS) && cfg == cfg_q) begin
      slack_matches : assert (longint'(slack_span) == slack_units);
      window_matches :
      assert (longint'(window_span) == length_units * longint'(cfg.rx_window) + UNITS_PER_CLOCK);
      round_window_matches :
      assert (longint'(round_window_span) ==
              length_units * longint'(cfg.round_rx_window) + UNITS_PER_CLOCK);
      delim_matches :
      assert (longint'(delim_span) == length_units * longint'(cfg.rx_delim_limit) + slack_units);
      header_matches :
      assert (longint'(header_span) ==
              64 * (32 * longint'(cfg.code_len) + 128 * longint'(cfg.sts_pulses) + 32768) +
              slack_units);
      payload_matches :
      assert (longint'(payload_fixed) ==
              16384 * 22 + slack_units + UNITS_PER_CLOCK * longint'(cfg.bus_timeout));
      tx_frame_matches :
      assert (longint'(tx_frame_span) ==
              64 * (8 * longint'(cfg.code_len) * (longint'(cfg.pre_symbols) + 12) +
                    128 * longint'(cfg.sts_pulses) + 32768 +
                    256 * (8 * longint'(cfg.tx_header[9:0]) + 22) + 7) + UNITS_PER_CLOCK * 64);
      dump_matches :
      assert (longint'(dump_span) ==
              UNITS_PER_CLOCK * (64 * longint'(cfg.code_len) + 1024 + longint'(cfg.bus_timeout)));
    end
  end

  // Check the relations the sequencer proof takes
  always_comb begin
    if (rst_n && stable_q == 2'(STABLE_CLOCKS)) begin
      preamble_sum : assert (preamble_span == window_span + slack_span);
      round_preamble_sum : assert (round_preamble_span == round_window_span + slack_span);
      window_minimum : assert (window_span >= TIME_WIDTH'(UNITS_PER_CLOCK));
      round_window_minimum : assert (round_window_span >= TIME_WIDTH'(UNITS_PER_CLOCK));
      spans_limited :
      assert (slack_span < SPAN_LIMIT && window_span < SPAN_LIMIT && preamble_span < SPAN_LIMIT &&
              round_window_span < SPAN_LIMIT && round_preamble_span < SPAN_LIMIT &&
              delim_span < SPAN_LIMIT && header_span < SPAN_LIMIT && payload_fixed < SPAN_LIMIT &&
              tx_frame_span < SPAN_LIMIT && dump_span < SPAN_LIMIT);
    end
  end

endmodule
