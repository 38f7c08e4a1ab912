// Notch search engine

module mnr_rx_notch_search
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NOTCH_LEVEL_WIDTH-1:0] pair_search_find_level,

    input logic                          pair_search_enable_p0,
    input logic                          pair_search_valid_p0,
    input logic          [          1:0] pair_search_target_p0,
    input mnr_notch_iq_t [NUM_LANES-1:0] pair_search_sample_p0,

    output logic [               1:0] search_pair_find_q,
    output logic [NOTCH_FFT_LOG2-1:0] search_pair_bin_q
);

  localparam int POINTS = NOTCH_FFT_POINTS;
  localparam int BIN_WIDTH = NOTCH_FFT_LOG2;
  localparam int DECIDE_COUNT = NOTCH_WINDOW_LAST + NOTCH_DECIDE_RECORDS;
  localparam int COUNT_WIDTH = $clog2(DECIDE_COUNT + 1);
  localparam int OFFSET_WIDTH = $clog2(NOTCH_BLOCK_SPACING);
  localparam int FEED_LAST = (NOTCH_BLOCKS - 1) * NOTCH_BLOCK_SPACING + POINTS;
  localparam int FLUSH_FIRST = FEED_LAST + 1;
  localparam int FLUSH_LAST = FLUSH_FIRST + NOTCH_FFT_LATENCY - 2;
  localparam int SCAN_FIRST = FLUSH_LAST + 3;
  localparam int SCAN_LAST = SCAN_FIRST + POINTS;
  localparam int OUTPUT_COUNT_WIDTH = $clog2(NOTCH_BLOCKS * POINTS) + 2;
  localparam int OUTPUTS = NOTCH_BLOCKS * POINTS;
  localparam int SQUARE_WIDTH = 2 * NOTCH_FFT_WIDTH - 1;
  localparam int POWER_WIDTH = SQUARE_WIDTH + 1;
  localparam int SUM_WIDTH = NOTCH_BIN_POWER_WIDTH;
  localparam int PAIR_WIDTH = SUM_WIDTH + 1;
  localparam int LEVEL_SHIFT = NOTCH_LEVEL_WIDTH;
  localparam int COMPARE_WIDTH = PAIR_WIDTH + LEVEL_SHIFT;
  localparam int STEP_WIDTH = $clog2(POINTS + 1);
  localparam int LEVEL_INDEX_WIDTH = $clog2(NOTCH_LEVEL_WIDTH);

  localparam logic signed [OUTPUT_COUNT_WIDTH-1:0] OUTPUT_START = -OUTPUT_COUNT_WIDTH'(
      NOTCH_FFT_LATENCY);

  function automatic logic [BIN_WIDTH-1:0] reversed(input logic [BIN_WIDTH-1:0] position);
    for (int bit_index = 0; bit_index < BIN_WIDTH; bit_index++) begin
      reversed[bit_index] = position[BIN_WIDTH-1-bit_index];
    end
  endfunction

  // Window state
  logic busy_q;
  logic [1:0] target_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic [OFFSET_WIDTH-1:0] offset_q;
  logic in_capture, in_block, abort, start;

  assign in_capture = busy_q && count_q <= COUNT_WIDTH'(NOTCH_WINDOW_LAST);
  assign in_block = in_capture && offset_q < OFFSET_WIDTH'(NOTCH_BLOCK_RECORDS);
  assign abort = in_capture && (pair_search_target_p0 != target_q ||
      (in_block && !pair_search_valid_p0));
  assign start = pair_search_enable_p0 && (!busy_q || abort) && pair_search_valid_p0 &&
      pair_search_target_p0 != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      target_q <= '0;
      count_q  <= '0;
      offset_q <= '0;
    end else if (!pair_search_enable_p0) begin
      busy_q   <= 1'b0;
      target_q <= '0;
      count_q  <= '0;
      offset_q <= '0;
    end else if (start) begin
      busy_q   <= 1'b1;
      target_q <= pair_search_target_p0;
      count_q  <= COUNT_WIDTH'(1);
      offset_q <= OFFSET_WIDTH'(1);
    end else if (abort || count_q == COUNT_WIDTH'(DECIDE_COUNT)) begin
      busy_q   <= 1'b0;
      target_q <= '0;
      count_q  <= '0;
      offset_q <= '0;
    end else if (busy_q) begin
      count_q <= count_q + 1'b1;
      if (offset_q == OFFSET_WIDTH'(NOTCH_BLOCK_SPACING - 1)) begin
        offset_q <= '0;
      end else begin
        offset_q <= offset_q + 1'b1;
      end
    end
  end

  // Capture the block, three words per record
  mnr_notch_iq_t block_q[POINTS];
  logic capture;
  logic [OFFSET_WIDTH-1:0] capture_offset;

  assign capture = start || (in_block && !abort);
  assign capture_offset = start ? '0 : offset_q;

  always_ff @(posedge clk) begin
    for (int word = 0; word < POINTS; word++) begin
      if (capture && capture_offset == OFFSET_WIDTH'(word / NUM_LANES)) begin
        block_q[word] <= pair_search_sample_p0[word%NUM_LANES];
      end
    end
  end

  // Feed one word per clock, then flush the transform with zeros
  logic feeding, flushing, advance;
  mnr_notch_iq_t feed_sample;
  logic [BIN_WIDTH-1:0] feed_word;

  assign feeding = busy_q && !abort && count_q <= COUNT_WIDTH'(FEED_LAST) &&
      offset_q != '0 && offset_q <= OFFSET_WIDTH'(POINTS);
  assign flushing = busy_q && count_q >= COUNT_WIDTH'(FLUSH_FIRST) &&
      count_q <= COUNT_WIDTH'(FLUSH_LAST);
  assign advance = pair_search_enable_p0 && !start && (feeding || flushing);
  assign feed_word = BIN_WIDTH'(offset_q - 1'b1);
  assign feed_sample = feeding ? block_q[feed_word] : '0;

  logic signed [NOTCH_FFT_WIDTH-1:0] bin_i, bin_q;

  mnr_rx_notch_fft u_fft (
      .clk               (clk),
      .rst_n             (rst_n),
      .search_fft_restart(start),
      .search_fft_advance(advance),
      .search_fft_sample (feed_sample),
      .fft_search_i_q    (bin_i),
      .fft_search_q_q    (bin_q)
  );

  // Number the transform outputs
  // The output register holds output n after the advance numbered n + NOTCH_FFT_LATENCY - 1, and
  // only the clock after an advance may take it.
  logic signed [OUTPUT_COUNT_WIDTH-1:0] output_count_q;
  logic advanced_q;
  logic take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_count_q <= OUTPUT_START;
      advanced_q <= 1'b0;
    end else if (start) begin
      output_count_q <= OUTPUT_START;
      advanced_q <= 1'b0;
    end else begin
      if (advance) begin
        output_count_q <= output_count_q + 1'b1;
      end
      advanced_q <= advance;
    end
  end

  assign take = pair_search_enable_p0 && busy_q && !start && advanced_q &&
      output_count_q >= 0 && output_count_q < OUTPUT_COUNT_WIDTH'(OUTPUTS);

  // Square the bin
  logic power_valid_q;
  logic [POWER_WIDTH-1:0] power_q;
  logic [BIN_WIDTH-1:0] power_bin_q;
  logic power_first_q;
  logic signed [SQUARE_WIDTH-1:0] square_i, square_q;

  assign square_i = SQUARE_WIDTH'(bin_i) * SQUARE_WIDTH'(bin_i);
  assign square_q = SQUARE_WIDTH'(bin_q) * SQUARE_WIDTH'(bin_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_valid_q <= 1'b0;
    end else begin
      power_valid_q <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      power_q <= POWER_WIDTH'(square_i) + POWER_WIDTH'(square_q);
      power_bin_q <= reversed(output_count_q[BIN_WIDTH-1:0]);
      power_first_q <= output_count_q[OUTPUT_COUNT_WIDTH-1:BIN_WIDTH] == '0;
    end
  end

  // Sum the bins over the blocks and the power of the window
  logic [SUM_WIDTH-1:0] bin_sum_q[POINTS];
  logic [SUM_WIDTH-1:0] window_power_q;
  logic [SUM_WIDTH-1:0] read_value;
  logic [BIN_WIDTH-1:0] read_bin;
  logic scanning;
  logic [STEP_WIDTH-1:0] scan_step;

  assign scanning = busy_q && count_q >= COUNT_WIDTH'(SCAN_FIRST) &&
      count_q <= COUNT_WIDTH'(SCAN_LAST);
  assign scan_step = STEP_WIDTH'(count_q - COUNT_WIDTH'(SCAN_FIRST));
  assign read_bin = scanning ? scan_step[BIN_WIDTH-1:0] : power_bin_q;
  assign read_value = bin_sum_q[read_bin];

  always_ff @(posedge clk) begin
    if (power_valid_q) begin
      bin_sum_q[power_bin_q] <= (power_first_q ? '0 : read_value) + SUM_WIDTH'(power_q);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      window_power_q <= '0;
    end else if (power_valid_q) begin
      window_power_q <= window_power_q + SUM_WIDTH'(power_q);
    end
  end

  // Scan the bin pairs in bin order, wrapping to bin 0 at the end
  logic scan_valid_q;
  logic [STEP_WIDTH-1:0] scan_step_q;
  logic [SUM_WIDTH-1:0] scan_value_q, scan_previous_q;
  logic [PAIR_WIDTH-1:0] pair_sum, best_pair_q;
  logic [BIN_WIDTH-1:0] best_bin_q;
  logic pair_better;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_q <= 1'b0;
    end else begin
      scan_valid_q <= pair_search_enable_p0 && scanning;
    end
  end

  always_ff @(posedge clk) begin
    if (scanning) begin
      scan_value_q <= read_value;
      scan_step_q  <= scan_step;
    end
  end

  assign pair_sum = PAIR_WIDTH'(scan_previous_q) + PAIR_WIDTH'(scan_value_q);
  assign pair_better = scan_step_q == STEP_WIDTH'(1) || pair_sum > best_pair_q;

  always_ff @(posedge clk) begin
    if (scan_valid_q) begin
      scan_previous_q <= scan_value_q;
      if (scan_step_q != '0 && pair_better) begin
        best_pair_q <= pair_sum;
        best_bin_q  <= scan_previous_q >= scan_value_q ? BIN_WIDTH'(scan_step_q - 1'b1) :
            scan_step_q[BIN_WIDTH-1:0];
      end
    end
  end

  // Multiply the window power by the level, one level bit per clock from the top
  logic [COMPARE_WIDTH-1:0] threshold_q;
  logic [LEVEL_INDEX_WIDTH-1:0] level_step;
  logic [LEVEL_INDEX_WIDTH-1:0] level_index;
  logic leveling;

  assign leveling = busy_q && count_q >= COUNT_WIDTH'(SCAN_FIRST) &&
      count_q < COUNT_WIDTH'(SCAN_FIRST + NOTCH_LEVEL_WIDTH);
  assign level_step = LEVEL_INDEX_WIDTH'(count_q - COUNT_WIDTH'(SCAN_FIRST));
  assign level_index = LEVEL_INDEX_WIDTH'(NOTCH_LEVEL_WIDTH - 1) - level_step;

  always_ff @(posedge clk) begin
    if (start) begin
      threshold_q <= '0;
    end else if (leveling) begin
      threshold_q <= (threshold_q << 1) + (pair_search_find_level[level_index] ?
          COMPARE_WIDTH'(window_power_q) : '0);
    end
  end

  // Decide and report to the target in the decision clock
  logic tone_q;

  always_ff @(posedge clk) begin
    if (count_q == COUNT_WIDTH'(SCAN_LAST + 2)) begin
      tone_q <= window_power_q >= SUM_WIDTH'(NOTCH_SEARCH_POWER_MIN) &&
          {best_pair_q, LEVEL_SHIFT'(0)} >= threshold_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_pair_find_q <= '0;
      search_pair_bin_q  <= '0;
    end else begin
      search_pair_find_q <= pair_search_enable_p0 && busy_q && !abort && tone_q &&
          count_q == COUNT_WIDTH'(DECIDE_COUNT - 1) ? target_q : '0;
      if (busy_q && count_q == COUNT_WIDTH'(DECIDE_COUNT - 1)) begin
        search_pair_bin_q <= best_bin_q;
      end
    end
  end

endmodule
