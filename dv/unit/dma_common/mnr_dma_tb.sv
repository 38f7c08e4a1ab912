// DMA unit testbench

`timescale 1ns / 1ps

module mnr_dma_tb #(
    parameter string TEST_NAME = "dma_traffic"
);
  import mnr_pkg::*;

  localparam int AddrWidth = 40;
  localparam int WatchdogCycles = 2_000_000;
  localparam int OpCycleLimit = 200_000;
  localparam int RxFifoWords = 16;
  localparam int ClientTx = 0;
  localparam int ClientDump = 1;
  localparam int ClientRx = 2;
  localparam longint unsigned TxRegion = 64'h01_0000_0000;
  localparam longint unsigned DumpRegion = 64'h02_0000_0000;
  localparam longint unsigned RxRegion = 64'h03_0000_0000;
  localparam string ClientName[3] = '{"tx", "dump", "rx"};

  // Design ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  mnr_cfg_t cfg = '0;
  logic seq_dma_tx_start = 1'b0;
  logic [PAYLOAD_LENGTH_WIDTH-1:0] seq_dma_tx_length = '0;
  logic seq_dma_dump_start = 1'b0;
  logic [15:0] seq_dma_dump_words = '0;
  logic seq_dma_rx_start = 1'b0;
  logic [PAYLOAD_LENGTH_WIDTH-1:0] seq_dma_rx_length = '0;
  logic seq_dma_abort = 1'b0;
  logic dma_seq_tx_done;
  logic dma_seq_tx_failed;
  logic dma_seq_dump_done;
  logic dma_seq_dump_failed;
  logic dma_seq_rx_done;
  logic dma_seq_rx_failed;
  logic dma_seq_error;
  logic dma_seq_timeout;
  logic dma_seq_rx_overrun;
  logic dma_seq_timeout_pending;
  logic dma_tx_byte_valid;
  logic [7:0] dma_tx_byte;
  logic tx_dma_byte_ready = 1'b0;
  logic rx_dma_dump_valid = 1'b0;
  logic [AXI_DATA_WIDTH-1:0] rx_dma_dump_word = '0;
  logic dma_rx_dump_ready;
  logic rx_dma_byte_valid = 1'b0;
  logic [7:0] rx_dma_byte = '0;

  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_ID_WIDTH-1:0] m_axi_awid;
  logic [AddrWidth-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_DATA_WIDTH-1:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_WIDTH-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_WIDTH-1:0] m_axi_arid;
  logic [AddrWidth-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [AXI_ID_WIDTH-1:0] m_axi_rid;
  logic [AXI_DATA_WIDTH-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  mnr_dma #(
      .AXI_ADDR_WIDTH(AddrWidth),
      .RX_FIFO_DEPTH (RxFifoWords)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .seq_dma_tx_start       (seq_dma_tx_start),
      .seq_dma_tx_length      (seq_dma_tx_length),
      .seq_dma_dump_start     (seq_dma_dump_start),
      .seq_dma_dump_words     (seq_dma_dump_words),
      .seq_dma_rx_start       (seq_dma_rx_start),
      .seq_dma_rx_length      (seq_dma_rx_length),
      .seq_dma_buf_offset     ('0),
      .seq_dma_abort          (seq_dma_abort),
      .dma_seq_tx_done        (dma_seq_tx_done),
      .dma_seq_tx_failed      (dma_seq_tx_failed),
      .dma_seq_dump_done      (dma_seq_dump_done),
      .dma_seq_dump_failed    (dma_seq_dump_failed),
      .dma_seq_rx_done        (dma_seq_rx_done),
      .dma_seq_rx_failed      (dma_seq_rx_failed),
      .dma_seq_error          (dma_seq_error),
      .dma_seq_timeout        (dma_seq_timeout),
      .dma_seq_rx_overrun     (dma_seq_rx_overrun),
      .dma_seq_timeout_pending(dma_seq_timeout_pending),
      .dma_tx_byte_valid      (dma_tx_byte_valid),
      .dma_tx_byte            (dma_tx_byte),
      .tx_dma_byte_ready      (tx_dma_byte_ready),
      .rx_dma_dump_valid      (rx_dma_dump_valid),
      .rx_dma_dump_word       (rx_dma_dump_word),
      .dma_rx_dump_ready      (dma_rx_dump_ready),
      .rx_dma_byte_valid      (rx_dma_byte_valid),
      .rx_dma_byte            (rx_dma_byte),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awcache          (m_axi_awcache),
      .m_axi_awprot           (m_axi_awprot),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arcache          (m_axi_arcache),
      .m_axi_arprot           (m_axi_arprot),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast)
  );

  mnr_dma_tb_memory #(
      .ADDR_WIDTH(AddrWidth)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_awid   (m_axi_awid),
      .s_axi_awaddr (m_axi_awaddr),
      .s_axi_awlen  (m_axi_awlen),
      .s_axi_awsize (m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_wvalid (m_axi_wvalid),
      .s_axi_wready (m_axi_wready),
      .s_axi_wdata  (m_axi_wdata),
      .s_axi_wstrb  (m_axi_wstrb),
      .s_axi_wlast  (m_axi_wlast),
      .s_axi_bvalid (m_axi_bvalid),
      .s_axi_bready (m_axi_bready),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_arid   (m_axi_arid),
      .s_axi_araddr (m_axi_araddr),
      .s_axi_arlen  (m_axi_arlen),
      .s_axi_arsize (m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (m_axi_rready),
      .s_axi_rid    (m_axi_rid),
      .s_axi_rdata  (m_axi_rdata),
      .s_axi_rresp  (m_axi_rresp),
      .s_axi_rlast  (m_axi_rlast)
  );

  always #1.5 clk = ~clk;

  // Results of one operation
  typedef struct {
    bit failed;
    int cycles;
  } outcome_t;

  longint cycle = 0;
  int error_events = 0;
  int timeout_events = 0;
  int overrun_events = 0;
  int done_count[3] = '{0, 0, 0};
  bit last_failed[3];
  longint last_done_cycle[3];
  int checks = 0;

  // Stream knobs
  int tx_ready_percent = 100;
  int dump_valid_percent = 100;
  int rx_gap_min = 0;
  int rx_gap_max = 0;

  logic [7:0] tx_received[$];
  logic [AXI_DATA_WIDTH-1:0] dump_source[$];
  logic [7:0] rx_source[$];
  int rx_gap_left = 0;
  bit dump_stop = 1'b0;
  logic [7:0] shadow[longint unsigned];

  // Finish with one verdict line
  task automatic fail(string reason);
    $display("TEST FAILED %s: %s", TEST_NAME, reason);
    $fatal(1);
  endtask

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail("watchdog expired");
  end

  // Count results
  always @(posedge clk) begin
    if (rst_n) begin
      error_events   <= error_events + int'(dma_seq_error);
      timeout_events <= timeout_events + int'(dma_seq_timeout);
      overrun_events <= overrun_events + int'(dma_seq_rx_overrun);
      if (dma_seq_tx_done) begin
        done_count[ClientTx] <= done_count[ClientTx] + 1;
        last_failed[ClientTx] <= dma_seq_tx_failed;
        last_done_cycle[ClientTx] <= cycle;
      end
      if (dma_seq_dump_done) begin
        done_count[ClientDump] <= done_count[ClientDump] + 1;
        last_failed[ClientDump] <= dma_seq_dump_failed;
        last_done_cycle[ClientDump] <= cycle;
      end
      if (dma_seq_rx_done) begin
        done_count[ClientRx] <= done_count[ClientRx] + 1;
        last_failed[ClientRx] <= dma_seq_rx_failed;
        last_done_cycle[ClientRx] <= cycle;
      end
    end
  end

  // Beats into the current write burst
  int w_beats_in_burst = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      w_beats_in_burst <= 0;
    end else if (m_axi_wvalid && m_axi_wready) begin
      w_beats_in_burst <= m_axi_wlast ? 0 : w_beats_in_burst + 1;
    end
  end

  // A successful operation has every response of its client back
  localparam int ClientId[3] = '{0, 1, 2};

  always @(posedge clk) begin
    if (rst_n) begin
      if (dma_seq_tx_done && !dma_seq_tx_failed && u_mem.reads_open_by_id[ClientId[ClientTx]] != 0)
      begin
        fail("tx done before its last read response");
      end
      if (dma_seq_dump_done && !dma_seq_dump_failed &&
          u_mem.writes_open_by_id[ClientId[ClientDump]] != 0) begin
        fail("dump done before its last write response");
      end
      if (dma_seq_rx_done && !dma_seq_rx_failed &&
          u_mem.writes_open_by_id[ClientId[ClientRx]] != 0) begin
        fail("rx done before its last write response");
      end
    end
  end

  // Transmitter sink
  always @(posedge clk) begin
    if (rst_n && dma_tx_byte_valid && tx_dma_byte_ready) begin
      tx_received.push_back(dma_tx_byte);
    end
    tx_dma_byte_ready <= chance(tx_ready_percent);
  end

  // Dump word source
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_dma_dump_valid <= 1'b0;
    end else if (dump_stop) begin
      rx_dma_dump_valid <= 1'b0;
    end else if (!rx_dma_dump_valid || dma_rx_dump_ready) begin
      if (dump_source.size() != 0 && chance(dump_valid_percent)) begin
        rx_dma_dump_valid <= 1'b1;
        rx_dma_dump_word  <= dump_source.pop_front();
      end else begin
        rx_dma_dump_valid <= 1'b0;
      end
    end
  end

  // Receive byte source, never stalled
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_dma_byte_valid <= 1'b0;
    end else if (rx_source.size() != 0 && rx_gap_left == 0) begin
      rx_dma_byte_valid <= 1'b1;
      rx_dma_byte <= rx_source.pop_front();
      rx_gap_left <= $urandom_range(rx_gap_max, rx_gap_min);
    end else begin
      rx_dma_byte_valid <= 1'b0;
      if (rx_gap_left != 0) begin
        rx_gap_left <= rx_gap_left - 1;
      end
    end
  end

  // Expected memory
  function automatic logic [7:0] expected_byte(longint unsigned addr);
    if (shadow.exists(addr)) begin
      return shadow[addr];
    end
    return u_mem.background(addr);
  endfunction

  // Compare a range of memory with the expectation
  task automatic check_range(string what, longint unsigned base, longint unsigned bytes);
    for (longint unsigned addr = base; addr < base + bytes; addr++) begin
      if (u_mem.read_byte(addr) !== expected_byte(addr)) begin
        fail($sformatf(
             "%s: byte at %h is %h, expected %h",
             what,
             addr,
             u_mem.read_byte(
                 addr
             ),
             expected_byte(
                 addr
             )
             ));
      end
    end
    checks++;
  endtask

  // Wait for the next done of a client
  task automatic wait_done(int client, int count_before, output outcome_t outcome);
    longint start_cycle;
    start_cycle = cycle;
    while (done_count[client] == count_before) begin
      @(posedge clk);
      if (cycle - start_cycle > OpCycleLimit) begin
        fail($sformatf("%s operation never finished", ClientName[client]));
      end
    end
    outcome.failed = last_failed[client];
    outcome.cycles = int'(last_done_cycle[client] - start_cycle);
  endtask

  // Pulse one start
  task automatic pulse_start(int client);
    @(posedge clk);
    case (client)
      ClientTx: seq_dma_tx_start <= 1'b1;
      ClientDump: seq_dma_dump_start <= 1'b1;
      default: seq_dma_rx_start <= 1'b1;
    endcase
    @(posedge clk);
    seq_dma_tx_start   <= 1'b0;
    seq_dma_dump_start <= 1'b0;
    seq_dma_rx_start   <= 1'b0;
  endtask

  // Transmit fetch, checked byte for byte against memory
  task automatic run_tx(longint unsigned addr, int length, output outcome_t outcome);
    int done_mark;
    done_mark = done_count[ClientTx];
    tx_received.delete();
    cfg.tx_buf_addr   <= addr;
    seq_dma_tx_length <= PAYLOAD_LENGTH_WIDTH'(length);
    pulse_start(ClientTx);
    wait_done(ClientTx, done_mark, outcome);
    if (outcome.failed) begin
      return;
    end
    while (tx_received.size() < length) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (tx_received.size() != length) begin
      fail($sformatf("tx: %0d bytes delivered for a length of %0d", tx_received.size(), length));
    end
    foreach (tx_received[index]) begin
      if (tx_received[index] !== u_mem.read_byte(addr + index)) begin
        fail($sformatf(
             "tx: byte %0d is %h, memory holds %h",
             index,
             tx_received[index],
             u_mem.read_byte(
                 addr + index
             )
             ));
      end
    end
    checks++;
  endtask

  // Load the dump source and its address, without starting
  task automatic prepare_dump(longint unsigned addr, int words,
                              output logic [AXI_DATA_WIDTH-1:0] data[$]);
    data.delete();
    for (int index = 0; index < words; index++) begin
      data.push_back({$urandom, $urandom});
    end
    dump_source = data;
    cfg.dump_addr <= addr;
    seq_dma_dump_words <= 16'(words);
  endtask

  // Empty the dump source after an operation ends early
  task automatic stop_dump_source();
    dump_source.delete();
    dump_stop = 1'b1;
    @(posedge clk);
    @(posedge clk);
    dump_stop = 1'b0;
  endtask

  // Check a finished dump
  task automatic check_dump(longint unsigned addr, logic [AXI_DATA_WIDTH-1:0] data[$],
                            outcome_t outcome, bit expect_fail);
    settle_writes();
    if (outcome.failed) begin
      stop_dump_source();
      accept_partial("dump", addr, data, data.size() * 8);
      return;
    end
    if (expect_fail) begin
      fail("dump succeeded where it should fail");
    end
    foreach (data[index]) begin
      for (int lane = 0; lane < 8; lane++) begin
        shadow[addr+index*8+lane] = data[index][8*lane+:8];
      end
    end
    check_range("dump", addr - 16, longint'(data.size()) * 8 + 32);
  endtask

  // Estimate dump with random words
  task automatic run_dump(longint unsigned addr, int words, output outcome_t outcome,
                          input bit expect_fail = 1'b0);
    int done_mark;
    logic [AXI_DATA_WIDTH-1:0] data[$];
    done_mark = done_count[ClientDump];
    prepare_dump(addr, words, data);
    pulse_start(ClientDump);
    wait_done(ClientDump, done_mark, outcome);
    check_dump(addr, data, outcome, expect_fail);
  endtask

  // Random payload bytes and the receive address
  task automatic prepare_rx(longint unsigned addr, int length, output logic [7:0] bytes[$]);
    bytes.delete();
    for (int index = 0; index < length; index++) begin
      bytes.push_back(8'($urandom));
    end
    cfg.rx_buf_addr   <= addr;
    seq_dma_rx_length <= PAYLOAD_LENGTH_WIDTH'(length);
  endtask

  // Receive payload at the stream's own pace
  task automatic run_rx(longint unsigned addr, int length, output outcome_t outcome,
                        input bit expect_fail = 1'b0);
    int done_mark;
    logic [7:0] bytes[$];
    done_mark = done_count[ClientRx];
    prepare_rx(addr, length, bytes);
    pulse_start(ClientRx);
    rx_source = bytes;
    wait_done(ClientRx, done_mark, outcome);
    check_rx(addr, bytes, outcome, expect_fail);
  endtask

  // Check a finished receive
  task automatic check_rx(longint unsigned addr, logic [7:0] bytes[$], outcome_t outcome,
                          bit expect_fail);
    logic [AXI_DATA_WIDTH-1:0] words[$];
    int length;
    length = bytes.size();
    settle_writes();
    if (outcome.failed) begin
      rx_source.delete();
      for (int index = 0; index < length; index += 8) begin
        logic [AXI_DATA_WIDTH-1:0] word;
        word = '0;
        for (int lane = 0; lane < 8 && index + lane < length; lane++) begin
          word[8*lane+:8] = bytes[index+lane];
        end
        words.push_back(word);
      end
      accept_partial("rx", addr, words, length);
      return;
    end
    if (expect_fail) begin
      fail("receive succeeded where it should fail");
    end
    foreach (bytes[index]) begin
      shadow[addr+index] = bytes[index];
    end
    check_range("rx", addr - 16, longint'(length) + 32);
  endtask

  // After a failed write, every byte is old or new, and nothing outside changed
  task automatic accept_partial(string what, longint unsigned addr,
                                logic [AXI_DATA_WIDTH-1:0] data[$], int bytes);
    for (int index = 0; index < bytes; index++) begin
      logic [7:0] actual;
      logic [7:0] written;
      actual  = u_mem.read_byte(addr + index);
      written = data[index/8][8*(index%8)+:8];
      if (actual !== expected_byte(addr + index) && actual !== written) begin
        fail($sformatf("%s: failed write left %h at %h", what, actual, addr + index));
      end
      shadow[addr+index] = actual;
    end
    check_range({what, " margins"}, addr - 16, 16);
    check_range({what, " margins"}, addr + bytes, 16);
  endtask

  // Let writes that are still in flight land
  task automatic settle_writes();
    while (u_mem.writes_open != 0 || m_axi_wvalid || m_axi_awvalid) begin
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
  endtask

  // Random operation addresses, some close below a 4 KB boundary
  function automatic longint unsigned pick_addr(longint unsigned region, int index, int bytes);
    longint unsigned page;
    page = region + longint'(index) * 64'h4000;
    if (chance(50)) begin
      return page + 4096 - 8 * $urandom_range(1, 20);
    end
    return page + 8 * $urandom_range(0, 255);
  endfunction

  task automatic expect_events(int errors, int timeouts, int overruns);
    repeat (4) @(posedge clk);
    if (error_events != errors || timeout_events != timeouts || overrun_events != overruns) begin
      fail($sformatf(
           "events error %0d timeout %0d overrun %0d, expected %0d %0d %0d",
           error_events,
           timeout_events,
           overrun_events,
           errors,
           timeouts,
           overruns
           ));
    end
  endtask

  task automatic expect_outcome(string what, outcome_t outcome, bit failed);
    if (outcome.failed != failed) begin
      fail($sformatf("%s: failed is %0d, expected %0d", what, outcome.failed, failed));
    end
  endtask

  task automatic reset_pulse(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic set_bus(int ready_percent, int valid_percent, int delay_min, int delay_max);
    u_mem.aw_ready_percent = ready_percent;
    u_mem.w_ready_percent = ready_percent;
    u_mem.ar_ready_percent = ready_percent;
    u_mem.b_valid_percent = valid_percent;
    u_mem.r_valid_percent = valid_percent;
    u_mem.delay_min = delay_min;
    u_mem.delay_max = delay_max;
  endtask

  `include "mnr_dma_tb_scenarios.svh"

  initial begin
    $display("[tb] %s starting", TEST_NAME);

    // Give reset a falling edge, so no flop keeps its random start value
    #0.5;
    rst_n = 1'b0;
    cfg.bus_timeout = 16'd2000;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    case (TEST_NAME)
      "dma_traffic": scenario_traffic();
      "dma_error": scenario_error();
      "dma_timeout": scenario_timeout();
      "dma_abort": scenario_abort();
      "dma_reset": scenario_reset();
      default: fail("unknown test");
    endcase
    if (u_mem.protocol_errors != 0) begin
      fail($sformatf("memory saw %0d protocol errors", u_mem.protocol_errors));
    end
    $display("[tb] %0d range checks, max open writes %0d reads %0d, longest burst %0d", checks,
             u_mem.max_writes_open, u_mem.max_reads_open, u_mem.max_burst_beats);
    $display("TEST PASSED %s", TEST_NAME);
    $finish;
  end

endmodule
