// Abort probe of the receive units

module mnr_tb_abort_probe #(
    parameter string UNIT = "unit"
) (
    input logic clk,
    input logic start,
    input logic arrival,
    input logic abort,
    input logic busy,
    input logic report,
    input logic need_a,
    input logic need_b
);
  import mnr_tb_pkg::*;

  bit   main_instance;
  logic start_q;
  logic abort_q;
  logic report_q;
  logic seen_a_q;
  logic seen_b_q;
  logic ready_q;
  logic ready;

  // Record the main instance only, because the peer of a round has units of its own
  initial begin : find_instance
    automatic string path = $sformatf("%m");
    automatic string peer = "peer_harness";
    main_instance = 1'b1;
    for (int index = 0; index + peer.len() <= path.len(); index++)
    if (path.substr(index, index + peer.len() - 1) == peer) main_instance = 1'b0;
    start_q  = 1'b0;
    abort_q  = 1'b0;
    report_q = 1'b0;
    seen_a_q = 1'b0;
    seen_b_q = 1'b0;
    ready_q  = 1'b0;
  end

  // Hold each input the unit waits for from its start on
  assign ready = (seen_a_q || need_a) && (seen_b_q || need_b);

  // Note every arrival and the rising edge of the other inputs
  always @(posedge clk) begin
    if (main_instance && (arrival || (start && !start_q) || (abort && !abort_q) ||
                          (report && !report_q) || (ready && !ready_q)))
      mnr_tb_abort_log::record(UNIT, mnr_tb_top.sys.cycle, start && !start_q, arrival,
                               abort && !abort_q, busy, report && !report_q, ready && !ready_q);
    start_q  <= start;
    abort_q  <= abort;
    report_q <= report;
    ready_q  <= ready && !start;
    seen_a_q <= (seen_a_q || need_a) && !start;
    seen_b_q <= (seen_b_q || need_b) && !start;
  end
endmodule

// The decoder reports an overrun, and the sequence check its done once the sequence estimate
// and the preamble first path are in
bind mnr_rx_viterbi mnr_tb_abort_probe #(
    .UNIT("decoder")
) u_mnr_tb_abort_probe (
    .clk    (clk),
    .start  (ctl_vit_start),
    .arrival(dem_vit_soft_valid_p0),
    .abort  (ctl_vit_abort),
    .busy   (vit_ctl_busy),
    .report (vit_ctl_overrun),
    .need_a (1'b0),
    .need_b (1'b0)
);

bind mnr_rx_sts_check mnr_tb_abort_probe #(
    .UNIT("sequence check")
) u_mnr_tb_abort_probe (
    .clk    (clk),
    .start  (ctl_chk_start),
    .arrival(1'b0),
    .abort  (ctl_chk_abort),
    .busy   (chk_ctl_busy),
    .report (chk_ctl_done),
    .need_a (acc_chk_done),
    .need_b (fp_chk_known)
);
