// Notch search checker

module mnr_rx_notch_search_chk
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             pair_search_enable_p0,
    input logic                             pair_search_valid_p0,
    input logic [                      1:0] pair_search_target_p0,
    input logic                             busy_q,
    input logic [                      6:0] offset_q,
    input logic                             start,
    input logic                             abort,
    input logic                             feeding,
    input logic                             power_valid_q,
    input logic [NOTCH_BIN_POWER_WIDTH-1:0] old_sum,
    input logic [    2*NOTCH_FFT_WIDTH-1:0] power_q,
    input logic [       NOTCH_FFT_LOG2-1:0] power_position_q,
    input logic [NOTCH_BIN_POWER_WIDTH-1:0] power_sum_q,
    input logic [NOTCH_BIN_POWER_WIDTH-1:0] new_sum,
    input logic                             pair_valid_q,
    input logic                             pair_last_q,
    input logic [                      1:0] search_pair_find_q,
    input logic                             take,
    input logic                             take_odd,
    input logic [                      4:0] take_half,
    input logic [                      4:0] take_upper_half,
    input logic                             odd_bin,
    input logic [                      4:0] half
);

  localparam int SUM_WIDTH = NOTCH_BIN_POWER_WIDTH;

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // A find goes to one notch in a decision clock only
  find_single :
  assert property ($onehot0(search_pair_find_q))
  else $error("notch search found a tone for both notches");

  find_in_decision :
  assert property (search_pair_find_q != '0 |-> busy_q && offset_q == 7'(NOTCH_DECIDE_OFFSET))
  else $error("notch search reported a tone outside a decision clock");

  // Follow the runs by the rules of the search
  // A run ends at the first record with another target, at an invalid record inside a block or
  // at a find. The offset counts records from the first record of the run, one block spacing
  // around.
  localparam int RUN_RECORDS = NOTCH_BLOCK_SPACING * (NOTCH_DECIDE_BLOCK + 2) + NOTCH_DECIDE_OFFSET;
  localparam int TARGET_WIDTH = $clog2(RUN_RECORDS + 1);

  logic run_q;
  logic [1:0] run_target_q;
  logic [6:0] run_offset_q;
  logic run_ends;

  assign run_ends = run_q && (pair_search_target_p0 != run_target_q ||
      (run_offset_q < 7'(NOTCH_BLOCK_RECORDS) && !pair_search_valid_p0) ||
      search_pair_find_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q        <= 1'b0;
      run_target_q <= '0;
      run_offset_q <= '0;
    end else if (!pair_search_enable_p0) begin
      run_q        <= 1'b0;
      run_target_q <= '0;
      run_offset_q <= '0;
    end else if (start) begin
      run_q        <= 1'b1;
      run_target_q <= pair_search_target_p0;
      run_offset_q <= 7'd1;
    end else if (run_ends) begin
      run_q        <= 1'b0;
      run_target_q <= '0;
      run_offset_q <= '0;
    end else if (run_q) begin
      run_offset_q <= run_offset_q == 7'(NOTCH_BLOCK_SPACING - 1) ? '0 : run_offset_q + 1'b1;
    end
  end

  // A run never starts while another holds, and the engine is busy exactly while a run holds
  start_when_free :
  assert property (start |-> !run_q || run_ends)
  else $error("notch search started a run while another held");

  busy_in_run :
  assert property (busy_q == run_q)
  else $error("notch search busy %0b while a run holds %0b", busy_q, run_q);

  // Count the clocks for which the target has not changed
  logic [TARGET_WIDTH-1:0] target_clocks_q;
  logic [1:0] target_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_clocks_q <= '0;
      target_before_q <= '0;
    end else begin
      target_before_q <= pair_search_target_p0;
      if (!pair_search_enable_p0 || pair_search_target_p0 != target_before_q) begin
        target_clocks_q <= pair_search_enable_p0 ? TARGET_WIDTH'(1) : '0;
      end else if (target_clocks_q != TARGET_WIDTH'(RUN_RECORDS)) begin
        target_clocks_q <= target_clocks_q + 1'b1;
      end
    end
  end

  // A find goes to the target of every record of its run, which holds at least RUN_RECORDS
  // records, so one run serves one notch
  find_to_run_target :
  assert property (search_pair_find_q != '0 |-> search_pair_find_q == target_before_q &&
      target_clocks_q == TARGET_WIDTH'(RUN_RECORDS))
  else $error("notch search reported a tone to a notch that was not the target of the whole run");

  // The transform advances only while a block is fed, from offset 1 to the last sample
  feed_in_run :
  assert property (feeding |-> run_q && run_offset_q != '0 && run_offset_q <= 7'(NOTCH_FFT_POINTS))
  else $error("notch search transform advanced outside the feed of a block");

  // The sums of a block are complete before the level multiplication reads them
  sums_in_time :
  assert property (pair_valid_q && pair_last_q |-> busy_q && offset_q < 7'(NOTCH_DECIDE_OFFSET - 12))
  else $error("notch search sums of a block completed at offset %0d", offset_q);

  // The bin sums and the window power never wrap
  // The window power starts again at bin position 0, which adds its sum to zero.
  logic [SUM_WIDTH-1:0] kept_sum;
  logic [SUM_WIDTH:0] bin_total, window_total;

  assign kept_sum = old_sum - (old_sum >> NOTCH_LEAK_SHIFT);
  assign bin_total = (SUM_WIDTH + 1)'(kept_sum) + (SUM_WIDTH + 1)'(power_q);
  assign window_total = (power_position_q == '0 ? '0 : (SUM_WIDTH + 1)'(power_sum_q)) +
      (SUM_WIDTH + 1)'(new_sum);

  bin_sum_bound :
  assert property (power_valid_q |-> !bin_total[SUM_WIDTH] && !window_total[SUM_WIDTH])
  else $error("notch search bin sum or window power wrapped");

  // A bin sum RAM is never read at the address that it writes in the same clock
  logic even_write, odd_write;

  assign even_write = power_valid_q && !odd_bin;
  assign odd_write  = power_valid_q && odd_bin;

  even_read_apart :
  assert property (take && even_write |-> take_half != half)
  else $error("notch search read even bin sum %0d in the clock that writes it", half);

  upper_read_apart :
  assert property (take && take_odd && even_write |-> take_upper_half != half)
  else $error("notch search read even bin sum %0d in the clock that writes it", half);

  odd_read_apart :
  assert property (take && take_odd && odd_write |-> take_half != half)
  else $error("notch search read odd bin sum %0d in the clock that writes it", half);

  // Cover a find and a dropped run
  c_find :
  cover property (search_pair_find_q != '0);

  c_abort :
  cover property (abort);

endmodule

bind mnr_rx_notch_search mnr_rx_notch_search_chk u_notch_search_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pair_search_enable_p0(pair_search_enable_p0),
    .pair_search_valid_p0 (pair_search_valid_p0),
    .pair_search_target_p0(pair_search_target_p0),
    .busy_q               (busy_q),
    .offset_q             (offset_q),
    .start                (start),
    .abort                (abort),
    .feeding              (feeding),
    .power_valid_q        (power_valid_q),
    .old_sum              (old_sum),
    .power_q              (power_q),
    .power_position_q     (power_position_q),
    .power_sum_q          (power_sum_q),
    .new_sum              (new_sum),
    .pair_valid_q         (pair_valid_q),
    .pair_last_q          (pair_last_q),
    .search_pair_find_q   (search_pair_find_q),
    .take                 (take),
    .take_odd             (take_odd),
    .take_half            (take_half),
    .take_upper_half      (take_upper_half),
    .odd_bin              (odd_bin),
    .half                 (half)
);
