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
  localparam int HALF_POINTS = POINTS / 2;
  localparam int BIN_WIDTH = NOTCH_FFT_LOG2;
  localparam int OFFSET_WIDTH = $clog2(NOTCH_BLOCK_SPACING);
  localparam int BLOCK_COUNT_WIDTH = $clog2(NOTCH_DECIDE_BLOCK + 3);
  localparam int LATENCY_WIDTH = $clog2(NOTCH_FFT_LATENCY + 1);
  localparam int SQUARE_WIDTH = 2 * NOTCH_FFT_WIDTH - 1;
  localparam int POWER_WIDTH = SQUARE_WIDTH + 1;
  localparam int SUM_WIDTH = NOTCH_BIN_POWER_WIDTH;
  localparam int PAIR_WIDTH = SUM_WIDTH + 1;
  localparam int LEVEL_SHIFT = NOTCH_LEVEL_WIDTH;
  localparam int COMPARE_WIDTH = PAIR_WIDTH + LEVEL_SHIFT;
  localparam int LEVEL_INDEX_WIDTH = $clog2(NOTCH_LEVEL_WIDTH);

  // Offsets inside a block of the end of the previous block's sums and of the decision
  localparam int LEVEL_FIRST = NOTCH_DECIDE_OFFSET - 12;
  localparam int LEVEL_LAST = LEVEL_FIRST + NOTCH_LEVEL_WIDTH - 1;
  localparam int COMPARE_OFFSET = LEVEL_LAST + 1;

  function automatic logic [BIN_WIDTH-1:0] reversed(input logic [BIN_WIDTH-1:0] position);
    for (int bit_index = 0; bit_index < BIN_WIDTH; bit_index++) begin
      reversed[bit_index] = position[BIN_WIDTH-1-bit_index];
    end
  endfunction

  // Run state
  // A run takes a block every NOTCH_BLOCK_SPACING records for as long as its target holds.
  logic busy_q;
  logic [1:0] target_q;
  logic [OFFSET_WIDTH-1:0] offset_q;
  logic [BLOCK_COUNT_WIDTH-1:0] block_q;
  logic in_block, abort, start, decide;

  assign in_block = busy_q && offset_q < OFFSET_WIDTH'(NOTCH_BLOCK_RECORDS);
  assign abort = busy_q && (pair_search_target_p0 != target_q ||
      (in_block && !pair_search_valid_p0));
  assign decide = search_pair_find_q != '0;
  assign start = pair_search_enable_p0 && (!busy_q || abort) && !decide &&
      pair_search_valid_p0 && pair_search_target_p0 != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      target_q <= '0;
      offset_q <= '0;
      block_q  <= '0;
    end else if (!pair_search_enable_p0) begin
      busy_q   <= 1'b0;
      target_q <= '0;
      offset_q <= '0;
      block_q  <= '0;
    end else if (start) begin
      busy_q   <= 1'b1;
      target_q <= pair_search_target_p0;
      offset_q <= OFFSET_WIDTH'(1);
      block_q  <= '0;
    end else if (abort || decide) begin
      busy_q   <= 1'b0;
      target_q <= '0;
      offset_q <= '0;
      block_q  <= '0;
    end else if (busy_q) begin
      if (offset_q == OFFSET_WIDTH'(NOTCH_BLOCK_SPACING - 1)) begin
        offset_q <= '0;
        if (block_q != '1) begin
          block_q <= block_q + 1'b1;
        end
      end else begin
        offset_q <= offset_q + 1'b1;
      end
    end
  end

  // Capture the block, one record per clock
  // Lanes 0 and 1 share one RAM word and lane 2 takes another, because a record is wider than
  // a word of the register-file macro.
  localparam int RAM_DEPTH = 32;
  localparam int RAM_WIDTH = 46;
  localparam int RAM_ADDR_WIDTH = $clog2(RAM_DEPTH);
  localparam int WORD_WIDTH = $bits(mnr_notch_iq_t);

  logic capture, reading;
  logic [OFFSET_WIDTH-1:0] capture_offset;
  logic [RAM_ADDR_WIDTH-1:0] read_record_q;
  logic [1:0] read_lane_q;
  logic [1:0] feed_lane_q;
  logic read_first;
  logic [RAM_ADDR_WIDTH-1:0] read_address;
  logic [RAM_WIDTH-1:0] pair_word, last_word;
  // The macro word is wider than the data, so its upper bits are never read.
  // verilator lint_off UNUSEDSIGNAL
  logic [RAM_WIDTH-1:0] pair_read, last_read;
  // verilator lint_on UNUSEDSIGNAL
  mnr_notch_iq_t first_word_q;

  assign capture = start || (in_block && !abort);
  assign capture_offset = start ? '0 : offset_q;
  assign reading = start || (busy_q && !abort && offset_q < OFFSET_WIDTH'(POINTS));
  assign pair_word = RAM_WIDTH'({pair_search_sample_p0[1], pair_search_sample_p0[0]});
  assign last_word = RAM_WIDTH'(pair_search_sample_p0[2]);

  mnr_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_block_pair (
      .clk         (clk),
      .read_enable (reading),
      .read_addr   (read_address),
      .read_data   (pair_read),
      .write_enable(capture),
      .write_addr  (RAM_ADDR_WIDTH'(capture_offset)),
      .write_data  (pair_word)
  );

  mnr_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_block_last (
      .clk         (clk),
      .read_enable (reading),
      .read_addr   (read_address),
      .read_data   (last_read),
      .write_enable(capture),
      .write_addr  (RAM_ADDR_WIDTH'(capture_offset)),
      .write_data  (last_word)
  );

  // Step through the words of the block, one per clock from the first record
  assign read_first   = start || offset_q == '0;
  assign read_address = read_first ? '0 : read_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_record_q <= '0;
      read_lane_q   <= '0;
      feed_lane_q   <= '0;
    end else if (reading) begin
      feed_lane_q <= read_first ? '0 : read_lane_q;
      if (read_first) begin
        read_record_q <= '0;
        read_lane_q   <= 2'd1;
      end else if (read_lane_q == 2'd2) begin
        read_record_q <= read_record_q + 1'b1;
        read_lane_q   <= '0;
      end else begin
        read_lane_q <= read_lane_q + 1'b1;
      end
    end
  end

  // Hold lane 0 of the first record, because its read meets its own write
  always_ff @(posedge clk) begin
    if (capture && capture_offset == '0) begin
      first_word_q <= pair_search_sample_p0[0];
    end
  end

  // Feed one word per clock from the clock after the first record of each block
  logic feeding;
  mnr_notch_iq_t feed_sample;
  logic [BIN_WIDTH-1:0] feed_word;

  assign feeding = pair_search_enable_p0 && busy_q && !abort && offset_q != '0 &&
      offset_q <= OFFSET_WIDTH'(POINTS);
  assign feed_word = BIN_WIDTH'(offset_q - 1'b1);

  always_comb begin
    unique case (feed_lane_q)
      2'd0: feed_sample = pair_read[WORD_WIDTH-1:0];
      2'd1: feed_sample = pair_read[2*WORD_WIDTH-1:WORD_WIDTH];
      default: feed_sample = last_read[WORD_WIDTH-1:0];
    endcase
    if (feed_word == '0) begin
      feed_sample = first_word_q;
    end
  end

  logic signed [NOTCH_FFT_WIDTH-1:0] bin_i, bin_q;

  mnr_rx_notch_fft u_fft (
      .clk               (clk),
      .rst_n             (rst_n),
      .search_fft_restart(start),
      .search_fft_advance(feeding),
      .search_fft_sample (feed_sample),
      .fft_search_i_q    (bin_i),
      .fft_search_q_q    (bin_q)
  );

  // Number the transform outputs
  // The output register holds output n after advance n + NOTCH_FFT_LATENCY - 1 of the run, and
  // only the clock after an advance may take it.
  logic [LATENCY_WIDTH-1:0] latency_q;
  logic [BIN_WIDTH-1:0] position_q;
  logic first_block_q;
  logic advanced_q;
  logic primed, take;

  assign primed = latency_q == LATENCY_WIDTH'(NOTCH_FFT_LATENCY);
  assign take   = pair_search_enable_p0 && busy_q && !start && advanced_q && primed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latency_q <= '0;
      position_q <= '0;
      first_block_q <= 1'b1;
      advanced_q <= 1'b0;
    end else if (start) begin
      latency_q <= '0;
      position_q <= '0;
      first_block_q <= 1'b1;
      advanced_q <= 1'b0;
    end else begin
      advanced_q <= feeding;
      if (feeding && !primed) begin
        latency_q <= latency_q + 1'b1;
      end
      if (take) begin
        position_q <= position_q + 1'b1;
        if (position_q == '1) begin
          first_block_q <= 1'b0;
        end
      end
    end
  end

  // Square the bin
  logic power_valid_q;
  logic [POWER_WIDTH-1:0] power_q;
  logic [BIN_WIDTH-1:0] power_position_q;
  logic power_first_q;
  logic signed [SQUARE_WIDTH-1:0] square_i, square_q;

  assign square_i = SQUARE_WIDTH'(bin_i) * SQUARE_WIDTH'(bin_i);
  assign square_q = SQUARE_WIDTH'(bin_q) * SQUARE_WIDTH'(bin_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_valid_q <= 1'b0;
    end else begin
      power_valid_q <= take && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      power_q <= POWER_WIDTH'(square_i) + POWER_WIDTH'(square_q);
      power_position_q <= position_q;
      power_first_q <= first_block_q;
    end
  end

  // Keep the leaky bin sums in three RAMs of 32 sums
  // The bins leave in bit-reversed order, so the even bins of a block are final before its odd
  // ones, and each odd bin closes the pairs on both of its sides. The even sums are written to
  // two RAMs, so that an odd bin can read both of its neighbours in one clock.
  logic [SUM_WIDTH-1:0] old_sum, new_sum, lower_sum, upper_sum;
  logic [RAM_WIDTH-1:0] sum_word;
  // verilator lint_off UNUSEDSIGNAL
  logic [RAM_WIDTH-1:0] even_read, odd_read, upper_read;
  // verilator lint_on UNUSEDSIGNAL
  logic [BIN_WIDTH-1:0] bin, take_bin;
  logic [RAM_ADDR_WIDTH-1:0] take_half, take_upper_half, half;
  logic take_odd, odd_bin;

  assign take_bin = reversed(position_q);
  assign take_odd = take_bin[0];
  assign take_half = take_bin[BIN_WIDTH-1:1];
  assign take_upper_half = take_half + 1'b1;

  assign bin = reversed(power_position_q);
  assign odd_bin = bin[0];
  assign half = bin[BIN_WIDTH-1:1];
  assign old_sum = power_first_q ? '0 : SUM_WIDTH'(odd_bin ? odd_read : even_read);
  assign new_sum = old_sum - (old_sum >> NOTCH_LEAK_SHIFT) + SUM_WIDTH'(power_q);
  assign lower_sum = SUM_WIDTH'(even_read);
  assign upper_sum = SUM_WIDTH'(upper_read);
  assign sum_word = RAM_WIDTH'(new_sum);

  mnr_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_even_sums (
      .clk         (clk),
      .read_enable (take),
      .read_addr   (take_half),
      .read_data   (even_read),
      .write_enable(power_valid_q && !odd_bin),
      .write_addr  (half),
      .write_data  (sum_word)
  );

  mnr_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_upper_sums (
      .clk         (clk),
      .read_enable (take && take_odd),
      .read_addr   (take_upper_half),
      .read_data   (upper_read),
      .write_enable(power_valid_q && !odd_bin),
      .write_addr  (half),
      .write_data  (sum_word)
  );

  mnr_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_odd_sums (
      .clk         (clk),
      .read_enable (take && take_odd),
      .read_addr   (take_half),
      .read_data   (odd_read),
      .write_enable(power_valid_q && odd_bin),
      .write_addr  (half),
      .write_data  (sum_word)
  );

  // Sum the window power of the block and latch it after its last bin
  logic [SUM_WIDTH-1:0] power_sum_q, window_power_q;
  logic last_bin;

  assign last_bin = power_position_q == '1;

  always_ff @(posedge clk) begin
    if (power_valid_q) begin
      power_sum_q <= (power_position_q == '0 ? '0 : power_sum_q) + new_sum;
      if (last_bin) begin
        window_power_q <= power_sum_q + new_sum;
      end
    end
  end

  // Form the two pairs of an odd bin
  logic pair_valid_q, pair_first_q, pair_last_q;
  logic [SUM_WIDTH-1:0] pair_lower_q, pair_middle_q, pair_upper_q;
  logic [BIN_WIDTH-1:0] pair_bin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= power_valid_q && odd_bin && busy_q && !abort && !decide;
    end
  end

  always_ff @(posedge clk) begin
    if (power_valid_q && odd_bin) begin
      pair_lower_q  <= lower_sum;
      pair_middle_q <= new_sum;
      pair_upper_q  <= upper_sum;
      pair_bin_q    <= bin;
      pair_first_q  <= power_position_q == BIN_WIDTH'(HALF_POINTS);
      pair_last_q   <= last_bin;
    end
  end

  // Keep the largest pair, the smaller index on a tie
  logic [PAIR_WIDTH-1:0] lower_pair, upper_pair, candidate_pair, best_pair_q, block_pair_q;
  logic [BIN_WIDTH-1:0] lower_index, lower_choice, upper_choice;
  logic [BIN_WIDTH-1:0] candidate_index, candidate_choice, best_index_q, best_bin_q, block_bin_q;
  logic lower_wins, candidate_wins;

  assign lower_pair = PAIR_WIDTH'(pair_lower_q) + PAIR_WIDTH'(pair_middle_q);
  assign upper_pair = PAIR_WIDTH'(pair_middle_q) + PAIR_WIDTH'(pair_upper_q);
  assign lower_index = pair_bin_q - 1'b1;
  assign lower_choice = pair_lower_q >= pair_middle_q ? lower_index : pair_bin_q;
  assign upper_choice = pair_middle_q >= pair_upper_q ? pair_bin_q : pair_bin_q + 1'b1;
  assign lower_wins = lower_pair > upper_pair || (lower_pair == upper_pair && lower_index < pair_bin_q);
  assign candidate_pair = lower_wins ? lower_pair : upper_pair;
  assign candidate_index = lower_wins ? lower_index : pair_bin_q;
  assign candidate_choice = lower_wins ? lower_choice : upper_choice;
  assign candidate_wins = pair_first_q || candidate_pair > best_pair_q ||
      (candidate_pair == best_pair_q && candidate_index < best_index_q);

  always_ff @(posedge clk) begin
    if (pair_valid_q && candidate_wins) begin
      best_pair_q  <= candidate_pair;
      best_index_q <= candidate_index;
      best_bin_q   <= candidate_choice;
    end
    if (pair_valid_q && pair_last_q) begin
      block_pair_q <= candidate_wins ? candidate_pair : best_pair_q;
      block_bin_q  <= candidate_wins ? candidate_choice : best_bin_q;
    end
  end

  // Multiply the window power by the level, one level bit per clock from the top
  logic [COMPARE_WIDTH-1:0] threshold_q;
  logic [LEVEL_INDEX_WIDTH-1:0] level_index;
  logic leveling;

  assign leveling = busy_q && offset_q >= OFFSET_WIDTH'(LEVEL_FIRST) &&
      offset_q <= OFFSET_WIDTH'(LEVEL_LAST);
  assign level_index = LEVEL_INDEX_WIDTH'(LEVEL_LAST) - LEVEL_INDEX_WIDTH'(offset_q);

  always_ff @(posedge clk) begin
    if (leveling) begin
      threshold_q <= (offset_q == OFFSET_WIDTH'(LEVEL_FIRST) ? '0 : threshold_q << 1) +
          (pair_search_find_level[level_index] ? COMPARE_WIDTH'(window_power_q) : '0);
    end
  end

  // Decide on the block two blocks back and report to the target in the decision clock
  logic tone_q;

  always_ff @(posedge clk) begin
    if (offset_q == OFFSET_WIDTH'(COMPARE_OFFSET)) begin
      tone_q <= window_power_q >= SUM_WIDTH'(NOTCH_SEARCH_POWER_MIN) &&
          {block_pair_q, LEVEL_SHIFT'(0)} >= threshold_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_pair_find_q <= '0;
      search_pair_bin_q  <= '0;
    end else begin
      search_pair_find_q <= pair_search_enable_p0 && busy_q && !abort && tone_q &&
          block_q >= BLOCK_COUNT_WIDTH'(NOTCH_DECIDE_BLOCK + 2) &&
          offset_q == OFFSET_WIDTH'(NOTCH_DECIDE_OFFSET - 1) ? target_q : '0;
      if (busy_q && offset_q == OFFSET_WIDTH'(NOTCH_DECIDE_OFFSET - 1)) begin
        search_pair_bin_q <= block_bin_q;
      end
    end
  end

endmodule
