// Notch search checker

module mnr_rx_notch_search_chk
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             pair_search_enable_p0,
    input logic [                      1:0] pair_search_target_p0,
    input logic                             busy_q,
    input logic [                      6:0] offset_q,
    input logic                             start,
    input logic                             abort,
    input logic                             feeding,
    input logic                             power_valid_q,
    input logic [NOTCH_BIN_POWER_WIDTH-1:0] old_sum,
    input logic [    2*NOTCH_FFT_WIDTH-1:0] power_q,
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

  // One target at a time, and a find goes to one notch in a decision clock only
  target_single :
  assert property (pair_search_enable_p0 |-> $onehot0(pair_search_target_p0))
  else $error("notch search serves both notches at once");

  find_single :
  assert property ($onehot0(search_pair_find_q))
  else $error("notch search found a tone for both notches");

  find_in_decision :
  assert property (search_pair_find_q != '0 |-> busy_q && offset_q == 7'(NOTCH_DECIDE_OFFSET))
  else $error("notch search reported a tone outside a decision clock");

  // Runs never overlap, and the transform runs only inside a run
  start_when_free :
  assert property (start |-> !busy_q || abort)
  else $error("notch search started a run while another ran");

  feed_in_run :
  assert property (feeding |-> busy_q && !start)
  else $error("notch search transform advanced outside a run");

  // The sums of a block are complete before the level multiplication reads them
  sums_in_time :
  assert property (pair_valid_q && pair_last_q |-> busy_q && offset_q < 7'(NOTCH_DECIDE_OFFSET - 12))
  else $error("notch search sums of a block completed at offset %0d", offset_q);

  // The bin sums and the window power never wrap
  logic [SUM_WIDTH:0] bin_total, window_total;

  assign bin_total = (SUM_WIDTH + 1)'(old_sum - (old_sum >> NOTCH_LEAK_SHIFT)) +
      (SUM_WIDTH + 1)'(power_q);
  assign window_total = (SUM_WIDTH + 1)'(power_sum_q) + (SUM_WIDTH + 1)'(new_sum);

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
    .pair_search_target_p0(pair_search_target_p0),
    .busy_q               (busy_q),
    .offset_q             (offset_q),
    .start                (start),
    .abort                (abort),
    .feeding              (feeding),
    .power_valid_q        (power_valid_q),
    .old_sum              (old_sum),
    .power_q              (power_q),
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
