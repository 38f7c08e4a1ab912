// RF control timeout testbench

`timescale 1ns / 1ps

`include "mnr_tb_log.svh"

module mnr_rf_ctrl_tb;
  import mnr_pkg::*;

  localparam string TestName = "rf_ctrl";
  localparam int WatchdogCycles = 100_000;
  localparam int ModeReceive = 1;

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;
  mnr_cfg_t cfg;

  logic seq_request;
  logic [1:0] seq_mode;
  logic seq_tag;
  logic rf_ready;
  logic rf_valid;
  logic [RF_GAIN_WIDTH-1:0] rf_gain;
  logic [1:0] rf_mode;
  logic rf_settle;
  logic rf_accept;
  logic rf_pending;
  logic rf_timeout;
  logic rf_timeout_tag;

  longint unsigned request_cycle;
  longint unsigned timeout_cycles[$];
  logic timeout_tags[$];

  always #1.5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    mnr_tb_log::cycle = cycle;
    if (rst_n && rf_timeout) begin
      timeout_cycles.push_back(cycle);
      timeout_tags.push_back(rf_timeout_tag);
    end
  end

  mnr_rf_ctrl u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .seq_rf_request    (seq_request),
      .seq_rf_mode       (seq_mode),
      .seq_rf_tag        (seq_tag),
      .agc_rf_request    (1'b0),
      .agc_rf_gain       ('0),
      .mnr_rf_valid      (rf_valid),
      .rf_mnr_ready      (rf_ready),
      .mnr_rf_gain       (rf_gain),
      .mnr_rf_mode       (rf_mode),
      .rf_all_settle     (rf_settle),
      .rf_all_accept     (rf_accept),
      .rf_all_pending    (rf_pending),
      .rf_seq_timeout    (rf_timeout),
      .rf_seq_timeout_tag(rf_timeout_tag)
  );

  // Stop a run that hangs
  initial begin
    mnr_tb_log::test_name = TestName;
    wait (cycle >= longint'(WatchdogCycles));
    mnr_tb_log::fail("watchdog expired");
  end

  task automatic settle(int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // Issue one sequencer request into a stalled port
  task automatic stalled_request(logic tag);
    rf_ready <= 1'b0;
    timeout_cycles.delete();
    timeout_tags.delete();
    @(posedge clk);
    seq_request <= 1'b1;
    seq_mode <= 2'(ModeReceive);
    seq_tag <= tag;
    request_cycle = cycle + 1;
    @(posedge clk);
    seq_request <= 1'b0;
  endtask

  // Release the port and let the request finish
  task automatic release_port();
    rf_ready <= 1'b1;
    settle(4);
  endtask

  // Compare the timeout pulses with the expected clock
  task automatic expect_pulse(longint unsigned expected, logic tag, string what);
    if (timeout_cycles.size() != 1) begin
      mnr_tb_log::error(TestName, $sformatf(
                        "%s: %0d timeout pulses, expected one", what, timeout_cycles.size()));
      return;
    end
    if (timeout_cycles[0] != expected)
      mnr_tb_log::error(TestName, $sformatf(
                        "%s: timeout in clock %0d, expected %0d", what, timeout_cycles[0], expected
                        ));
    if (timeout_tags[0] != tag)
      mnr_tb_log::error(TestName, $sformatf(
                        "%s: timeout tag %0d, expected %0d", what, timeout_tags[0], tag));
    mnr_tb_log::info(
        TestName, $sformatf(
        "%s: timeout %0d clocks after the request", what, timeout_cycles[0] - request_cycle));
  endtask

  // Time out with a constant BUS_TIMEOUT
  task automatic scenario_constant(int limit);
    string what = $sformatf("BUS_TIMEOUT %0d", limit);
    int effective = (limit == 0) ? 1 : limit;
    mnr_tb_log::info(TestName, $sformatf("%s held during the stall", what));
    cfg.bus_timeout = 16'(limit);
    stalled_request(1'b1);
    settle(effective + 20);
    expect_pulse(request_cycle + longint'(effective) + 1, 1'b1, what);
    release_port();
  endtask

  // Lower BUS_TIMEOUT below the wait already spent
  task automatic scenario_lowered();
    longint unsigned write_cycle;
    mnr_tb_log::info(TestName, "BUS_TIMEOUT lowered from 4096 to 1000 after 2000 clocks of stall");
    cfg.bus_timeout = 16'd4096;
    stalled_request(1'b0);
    settle(2000);
    @(posedge clk);
    cfg.bus_timeout <= 16'd1000;
    write_cycle = cycle + 1;
    settle(50);
    expect_pulse(write_cycle + 1, 1'b0, "lowered BUS_TIMEOUT");

    // Check that raising it again gives no second pulse
    mnr_tb_log::info(TestName, "BUS_TIMEOUT raised and lowered again after the timeout");
    cfg.bus_timeout <= 16'd4096;
    settle(20);
    cfg.bus_timeout <= 16'd10;
    settle(50);
    if (timeout_cycles.size() != 1)
      mnr_tb_log::error(TestName, $sformatf(
                        "%0d timeout pulses for one request, expected one", timeout_cycles.size()));
    release_port();
  endtask

  initial begin
    cfg = '0;
    seq_request = 1'b0;
    seq_mode = '0;
    seq_tag = 1'b0;
    rf_ready = 1'b1;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    settle(4);
    rst_n <= 1'b1;
    settle(10);

    scenario_constant(20);
    scenario_constant(1);
    scenario_constant(0);
    scenario_lowered();
    mnr_tb_log::finish();
  end

endmodule
