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
    input logic [                      9:0] count_q,
    input logic                             start,
    input logic                             abort,
    input logic                             advance,
    input logic                             power_valid_q,
    input logic                             power_first_q,
    input logic [NOTCH_BIN_POWER_WIDTH-1:0] read_value,
    input logic [    2*NOTCH_FFT_WIDTH-1:0] power_q,
    input logic [NOTCH_BIN_POWER_WIDTH-1:0] window_power_q,
    input logic [                      1:0] search_pair_find_q
);

  localparam int DECIDE_COUNT = NOTCH_WINDOW_LAST + NOTCH_DECIDE_RECORDS;
  localparam int SUM_WIDTH = NOTCH_BIN_POWER_WIDTH;

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // One target at a time, and a find goes to one notch in the decision clock only
  target_single :
  assert property (pair_search_enable_p0 |-> $onehot0(pair_search_target_p0))
  else $error("notch search serves both notches at once");

  find_single :
  assert property ($onehot0(search_pair_find_q))
  else $error("notch search found a tone for both notches");

  find_in_decision :
  assert property (search_pair_find_q != '0 |-> busy_q && count_q == 10'(DECIDE_COUNT))
  else $error("notch search reported a tone outside its decision clock");

  // Windows never overlap, and the transform runs only inside a window
  start_when_free :
  assert property (start |-> !busy_q || abort)
  else $error("notch search started a window while another ran");

  advance_in_window :
  assert property (advance |-> busy_q)
  else $error("notch search transform advanced outside a window");

  abort_in_capture :
  assert property (abort |-> count_q <= 10'(NOTCH_WINDOW_LAST))
  else $error("notch search dropped a window after its last record");

  // The bin sums and the window power never wrap
  logic [SUM_WIDTH:0] bin_total, window_total;

  assign bin_total = (power_first_q ? '0 : (SUM_WIDTH + 1)'(read_value)) + (SUM_WIDTH + 1)'(power_q);
  assign window_total = (SUM_WIDTH + 1)'(window_power_q) + (SUM_WIDTH + 1)'(power_q);

  bin_sum_bound :
  assert property (power_valid_q |-> !bin_total[SUM_WIDTH] && !window_total[SUM_WIDTH])
  else $error("notch search bin sum or window power wrapped");

  // Cover a decision with and without a tone, and a dropped window
  c_find :
  cover property (search_pair_find_q != '0);

  c_no_tone :
  cover property (busy_q && count_q == 10'(DECIDE_COUNT) && search_pair_find_q == '0);

  c_abort :
  cover property (abort);

endmodule

bind mnr_rx_notch_search mnr_rx_notch_search_chk u_notch_search_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pair_search_enable_p0(pair_search_enable_p0),
    .pair_search_target_p0(pair_search_target_p0),
    .busy_q               (busy_q),
    .count_q              (count_q),
    .start                (start),
    .abort                (abort),
    .advance              (advance),
    .power_valid_q        (power_valid_q),
    .power_first_q        (power_first_q),
    .read_value           (read_value),
    .power_q              (power_q),
    .window_power_q       (window_power_q),
    .search_pair_find_q   (search_pair_find_q)
);
