// Sequence accumulator assertions

module mnr_rx_sts_chk
  import mnr_pkg::*;
  import mnr_rx_sts_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic read_enable,
    input logic read_start,
    input logic read_stop,
    input logic acc_read_valid,
    input logic rd_acc_ready,
    input logic [STS_TAP_WIDTH-1:0] acc_read_tap,
    input logic acc_trk_ref_valid,
    input logic acc_chk_done_p6
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // The stream never takes a bank from the accumulation
  a_read_only_when_idle :
  assert property (read_enable |-> !busy);

  a_stream_starts_idle :
  assert property (read_start |-> !busy);

  // Taps leave in order, one stream at a time
  a_taps_in_order :
  assert property (acc_read_valid && rd_acc_ready && acc_read_tap != STS_TAP_WIDTH'(STS_TAPS - 1)
      |=> !acc_read_valid || acc_read_tap == $past(
      acc_read_tap
  ) + 1'b1);

  // An abort or a new start empties the stream, so a word not yet taken is dropped
  a_word_held_until_taken :
  assert property (acc_read_valid && !rd_acc_ready && !read_stop |=> acc_read_valid && $stable(
      acc_read_tap
  ));

  // Records and ends are one-clock pulses
  a_record_one_clock :
  assert property (acc_trk_ref_valid |=> !acc_trk_ref_valid);

  a_done_one_clock :
  assert property (acc_chk_done_p6 |=> !acc_chk_done_p6);

endmodule

bind mnr_rx_sts mnr_rx_sts_chk u_mnr_rx_sts_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .busy             (busy),
    .read_enable      (read_enable),
    .read_start       (read_start),
    .read_stop        (ctl_acc_abort || ctl_acc_start),
    .acc_read_valid   (acc_read_valid),
    .rd_acc_ready     (rd_acc_ready),
    .acc_read_tap     (acc_read_tap),
    .acc_trk_ref_valid(acc_trk_ref_p5.valid),
    .acc_chk_done_p6  (acc_chk_done_p6)
);
