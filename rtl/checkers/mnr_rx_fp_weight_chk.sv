// RAKE weight scaler assertions

module mnr_rx_fp_weight_chk
  import mnr_pkg::*;
  import mnr_rx_header_pkg::*;
#(
    parameter int SHIFT_WIDTH = 6,
    parameter int WEIGHT_BITS = 7,
    parameter int BITS_WIDTH  = EST_WIDTH
) (
    input logic clk,
    input logic rst_n,
    input logic fp_weight_abort,
    input logic fp_weight_scale,
    input logic [4:0] cfg_weight_rake_shift,
    input logic [BITS_WIDTH-1:0] bits_q,
    input logic [SHIFT_WIDTH-1:0] shift_q,
    input logic scale_q,
    input logic weight_hdr_load
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  logic [BITS_WIDTH-1:0] largest;

  assign largest = bits_q >> shift_q;

  // Weights
  a_largest_fits :
  assert property (scale_q |-> (largest >> WEIGHT_BITS) == '0);

  a_full_width :
  assert property (scale_q && (cfg_weight_rake_shift == '0) && ((bits_q >> (WEIGHT_BITS - 1)) != '0)
                   |-> largest[WEIGHT_BITS-1]);

  // Load
  a_load_after_scale :
  assert property (weight_hdr_load |-> $past(fp_weight_scale, RAKE_TAPS + 1));

  a_no_load_after_abort :
  assert property (fp_weight_abort |=> !weight_hdr_load);

endmodule

bind mnr_rx_fp_weight mnr_rx_fp_weight_chk #(
    .SHIFT_WIDTH(SHIFT_WIDTH),
    .WEIGHT_BITS(WEIGHT_BITS),
    .BITS_WIDTH (ESTIMATE_WIDTH)
) u_mnr_rx_fp_weight_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .fp_weight_abort      (fp_weight_abort),
    .fp_weight_scale      (fp_weight_scale),
    .cfg_weight_rake_shift(cfg_weight_rake_shift),
    .bits_q               (bits_q),
    .shift_q              (shift_q),
    .scale_q              (scale_q),
    .weight_hdr_load      (weight_hdr_load)
);
