// DMA test scenarios

// Mixed traffic on all clients
task automatic scenario_traffic();
  $display("[tb] phase 1: all clients with random backpressure and delays");
  set_bus(70, 70, 0, 30);
  tx_ready_percent = 60;
  dump_valid_percent = 80;
  rx_gap_min = 4;
  rx_gap_max = 20;
  fork
    begin : tx_thread
      int lengths[$] = '{0, 1, 7, 8, 9, 1023, 64, 513};
      outcome_t tx_outcome;
      for (int op = 0; op < 12; op++) begin
        int length;
        length = (op < lengths.size()) ? lengths[op] : $urandom_range(1, 1023);
        run_tx(pick_addr(TxRegion, op, length), length, tx_outcome);
        expect_outcome("tx", tx_outcome, 1'b0);
        $display("[tb] tx op %0d: %0d bytes, fetched in %0d cycles", op, length, tx_outcome.cycles);
      end
    end
    begin : dump_thread
      int counts[$] = '{0, 1, 16, 17, 300, 2};
      outcome_t dump_outcome;
      for (int op = 0; op < 8; op++) begin
        int words;
        words = (op < counts.size()) ? counts[op] : $urandom_range(1, 700);
        run_dump(pick_addr(DumpRegion, op, words * 8), words, dump_outcome);
        expect_outcome("dump", dump_outcome, 1'b0);
        $display("[tb] dump op %0d: %0d words in %0d cycles", op, words, dump_outcome.cycles);
      end
    end
    begin : rx_thread
      int lengths[$] = '{0, 1, 8, 9, 1023, 127, 128};
      outcome_t rx_outcome;
      for (int op = 0; op < 10; op++) begin
        int length;
        length = (op < lengths.size()) ? lengths[op] : $urandom_range(1, 1023);
        run_rx(pick_addr(RxRegion, op, length), length, rx_outcome);
        expect_outcome("rx", rx_outcome, 1'b0);
        $display("[tb] rx op %0d: %0d bytes in %0d cycles", op, length, rx_outcome.cycles);
      end
    end
  join
  expect_events(0, 0, 0);

  $display("[tb] phase 2: long response delays keep several transactions open");
  set_bus(100, 100, 150, 250);
  tx_ready_percent = 100;
  rx_gap_min = 20;
  rx_gap_max = 40;
  fork
    begin
      outcome_t tx_outcome;
      run_tx(TxRegion + 64'h10_0000, 1023, tx_outcome);
      expect_outcome("tx", tx_outcome, 1'b0);
    end
    begin
      outcome_t dump_outcome;
      run_dump(DumpRegion + 64'h10_0000, 400, dump_outcome);
      expect_outcome("dump", dump_outcome, 1'b0);
    end
    begin
      outcome_t rx_outcome;
      run_rx(RxRegion + 64'h10_0000, 300, rx_outcome);
      expect_outcome("rx", rx_outcome, 1'b0);
    end
  join
  expect_events(0, 0, 0);

  // Outstanding depth, burst length and 4 KB splits were exercised
  if (u_mem.max_writes_open < 4 || u_mem.max_reads_open < 4) begin
    fail($sformatf(
         "only %0d writes and %0d reads were open at once",
         u_mem.max_writes_open,
         u_mem.max_reads_open
         ));
  end
  if (u_mem.max_burst_beats != AXI_MAX_BURST || u_mem.boundary_bursts == 0 ||
      u_mem.partial_strobes == 0) begin
    fail($sformatf(
         "bursts of %0d beats, %0d ending on 4 KB, %0d partial strobes",
         u_mem.max_burst_beats,
         u_mem.boundary_bursts,
         u_mem.partial_strobes
         ));
  end
  if (u_mem.zero_strobes != 0) begin
    fail("empty strobes without an early end");
  end
endtask

// Error responses, counted once per operation
task automatic scenario_error();
  outcome_t outcome;
  longint unsigned addr;
  int done_mark;
  logic [AXI_DATA_WIDTH-1:0] data[$];

  set_bus(80, 80, 0, 20);
  rx_gap_min = 1;
  rx_gap_max = 4;

  $display("[tb] dump with SLVERR on two of its bursts");
  addr = DumpRegion + 64'h1000;
  u_mem.error_base = addr + 128;
  u_mem.error_limit = addr + 384;
  u_mem.error_code = 2'b10;
  run_dump(addr, 100, outcome, 1'b1);
  expect_outcome("dump", outcome, 1'b1);
  expect_events(1, 0, 0);
  run_dump(DumpRegion + 64'h3000, 100, outcome);
  expect_outcome("dump after error", outcome, 1'b0);
  expect_events(1, 0, 0);

  $display("[tb] dump with SLVERR on its last burst only");
  addr = DumpRegion + 64'h5000;
  u_mem.error_base = addr + 96 * 8;
  u_mem.error_limit = addr + 100 * 8;
  run_dump(addr, 100, outcome, 1'b1);
  expect_outcome("dump", outcome, 1'b1);
  expect_events(2, 0, 0);

  $display("[tb] receive with DECERR");
  addr = RxRegion + 64'h2000 - 64;
  u_mem.error_base = addr;
  u_mem.error_limit = addr + 64;
  u_mem.error_code = 2'b11;
  run_rx(addr, 300, outcome, 1'b1);
  expect_outcome("rx", outcome, 1'b1);
  expect_events(3, 0, 0);
  run_rx(RxRegion + 64'h5000, 300, outcome);
  expect_outcome("rx after error", outcome, 1'b0);
  expect_events(3, 0, 0);

  $display("[tb] transmit fetch with SLVERR");
  addr = TxRegion + 64'h3000;
  u_mem.error_base = addr + 64;
  u_mem.error_limit = addr + 96;
  u_mem.error_code = 2'b10;
  tx_ready_percent = 100;
  run_tx(addr, 500, outcome);
  expect_outcome("tx", outcome, 1'b1);
  repeat (2) @(posedge clk);
  if (dma_tx_byte_valid) begin
    fail("transmit bytes still offered after an error");
  end
  expect_events(4, 0, 0);
  run_tx(TxRegion + 64'h6000, 500, outcome);
  expect_outcome("tx after error", outcome, 1'b0);
  expect_events(4, 0, 0);

  $display("[tb] error responses after an abort are dropped");
  addr = DumpRegion + 64'h8000;
  u_mem.error_base = addr;
  u_mem.error_limit = addr + 4096;
  u_mem.late_base = addr;
  u_mem.late_limit = addr + 4096;
  u_mem.late_delay = 300;
  done_mark = done_count[ClientDump];
  prepare_dump(addr, 64, data);
  pulse_start(ClientDump);
  while (u_mem.b_pending.size() < 2) begin
    @(posedge clk);
  end
  @(posedge clk);
  seq_dma_abort <= 1'b1;
  @(posedge clk);
  seq_dma_abort <= 1'b0;
  stop_dump_source();
  if (u_mem.writes_open == 0) begin
    fail("no late responses left after the abort");
  end

  // The next dump starts while the late error responses are still due
  run_dump(DumpRegion + 64'hA000, 64, outcome);
  expect_outcome("dump after abort", outcome, 1'b0);
  if (done_count[ClientDump] != done_mark + 1) begin
    fail("aborted dump reported done");
  end
  expect_events(4, 0, 0);
  accept_partial("aborted dump", addr, data, 64 * 8);
  u_mem.error_limit = 0;
  u_mem.late_limit  = 0;
endtask

// Bus timeouts, late responses and stuck channels
task automatic scenario_timeout();
  outcome_t outcome;
  longint unsigned addr;
  int done_mark;
  int timeouts;
  logic [AXI_DATA_WIDTH-1:0] data[$];
  logic [7:0] bytes[$];

  cfg.bus_timeout = 16'd200;
  set_bus(100, 100, 0, 10);
  tx_ready_percent = 100;
  rx_gap_min = 0;
  rx_gap_max = 1;
  timeouts = 0;

  $display("[tb] write response later than the timeout, then SLVERR");
  addr = DumpRegion + 64'h1000;
  u_mem.late_base = addr;
  u_mem.late_limit = addr + 128;
  u_mem.late_delay = 700;
  u_mem.error_base = addr;
  u_mem.error_limit = addr + 128;
  done_mark = done_count[ClientDump];
  prepare_dump(addr, 32, data);
  pulse_start(ClientDump);
  wait_done(ClientDump, done_mark, outcome);
  expect_outcome("late dump", outcome, 1'b1);
  stop_dump_source();
  timeouts++;
  expect_events(0, timeouts, 0);
  if (!dma_seq_timeout_pending) begin
    fail("no timeout pending while the late response is outstanding");
  end
  check_fail_fast(timeouts);

  // Pending clears with the last response, which is not counted
  while (dma_seq_timeout_pending) begin
    @(posedge clk);
  end
  if (u_mem.writes_open != 0) begin
    fail("timeout pending cleared before the last response");
  end
  expect_events(0, timeouts, 0);
  accept_partial("late dump", addr, data, 32 * 8);
  run_dump(DumpRegion + 64'h3000, 32, outcome);
  expect_outcome("dump after late response", outcome, 1'b0);
  expect_events(0, timeouts, 0);
  u_mem.late_limit  = 0;
  u_mem.error_limit = 0;

  $display("[tb] read response later than the timeout");
  addr = TxRegion + 64'h2000;
  u_mem.late_base = addr + 32;
  u_mem.late_limit = addr + 64;
  u_mem.late_delay = 500;
  run_tx(addr, 200, outcome);
  expect_outcome("late tx", outcome, 1'b1);
  timeouts++;
  expect_events(0, timeouts, 0);
  check_fail_fast(timeouts);
  while (dma_seq_timeout_pending) begin
    @(posedge clk);
  end
  expect_events(0, timeouts, 0);
  u_mem.late_limit = 0;
  run_tx(TxRegion + 64'h4000, 200, outcome);
  expect_outcome("tx after late response", outcome, 1'b0);
  expect_events(0, timeouts, 0);

  $display("[tb] WREADY held low for good, abort before the timeout");
  u_mem.w_hold_low = 1'b1;
  done_mark = done_count[ClientDump];
  prepare_dump(DumpRegion + 64'h5000, 40, data);
  pulse_start(ClientDump);
  repeat (100) @(posedge clk);
  check_abort_quick();
  stop_dump_source();
  expect_events(0, timeouts, 0);
  if (dma_seq_timeout_pending) begin
    fail("abort marked a timeout pending");
  end

  // The next write waits behind the stuck beats and times out
  done_mark = done_count[ClientRx];
  prepare_rx(RxRegion + 64'h5000, 100, bytes);
  pulse_start(ClientRx);
  rx_source = bytes;
  wait_done(ClientRx, done_mark, outcome);
  expect_outcome("rx behind stuck beats", outcome, 1'b1);
  rx_source.delete();
  timeouts++;
  expect_events(0, timeouts, 0);
  if (outcome.cycles > 500) begin
    fail($sformatf("rx took %0d cycles to time out", outcome.cycles));
  end
  check_fail_fast(timeouts);
  repeat (1000) @(posedge clk);
  if (!dma_seq_timeout_pending || !m_axi_wvalid) begin
    fail("stuck write was abandoned");
  end
  expect_events(0, timeouts, 0);

  $display("[tb] reset clears the stuck write, receive in the first cycle after");
  u_mem.w_hold_low = 1'b0;
  start_after_reset(ClientRx, RxRegion + 64'h6000, 100);
  expect_events(0, timeouts, 0);

  $display("[tb] AWREADY held low for good");
  u_mem.aw_hold_low = 1'b1;
  done_mark = done_count[ClientRx];
  prepare_rx(RxRegion + 64'h7000, 100, bytes);
  pulse_start(ClientRx);
  rx_source = bytes;
  wait_done(ClientRx, done_mark, outcome);
  expect_outcome("stuck rx", outcome, 1'b1);
  rx_source.delete();
  timeouts++;
  expect_events(0, timeouts, 0);
  check_fail_fast(timeouts);
  check_abort_quick();

  $display("[tb] reset clears the stuck address, dump and fetch in the first cycle after");
  u_mem.aw_hold_low = 1'b0;
  start_after_reset(ClientDump, DumpRegion + 64'h8000, 50);
  start_after_reset(ClientTx, TxRegion + 64'h8000, 300);
  expect_events(0, timeouts, 0);
endtask

// Overrun and abort under traffic
task automatic scenario_abort();
  outcome_t outcome;
  longint unsigned addr;
  int done_mark;
  int kept;
  int done_before[3];
  logic [7:0] bytes[$];
  logic [7:0] rx_bytes[$];
  logic [AXI_DATA_WIDTH-1:0] data[$];
  logic [AXI_DATA_WIDTH-1:0] rx_words[$];

  set_bus(100, 100, 0, 10);

  $display("[tb] receive overrun while AWREADY is held low");
  addr = RxRegion + 64'h1000;
  rx_gap_min = 0;
  rx_gap_max = 0;
  u_mem.aw_hold_low = 1'b1;
  done_mark = done_count[ClientRx];
  prepare_rx(addr, 400, bytes);
  foreach (bytes[index]) begin
    bytes[index] = ~u_mem.background(addr + index);
  end
  pulse_start(ClientRx);
  rx_source = bytes;
  repeat (600) @(posedge clk);
  u_mem.aw_hold_low = 1'b0;
  wait_done(ClientRx, done_mark, outcome);
  settle_writes();
  expect_outcome("overrun rx", outcome, 1'b1);
  expect_events(0, 0, 1);

  // Memory holds a word-aligned prefix of the frame and nothing after it
  kept = 0;
  while (kept < 400 && u_mem.read_byte(
      addr + kept
  ) === bytes[kept]) begin
    kept++;
  end
  if (kept % 8 != 0 || kept < RxFifoWords * 8 + 8 || kept >= 400) begin
    fail($sformatf("overrun kept %0d bytes", kept));
  end
  for (int index = 0; index < kept; index++) begin
    shadow[addr+index] = bytes[index];
  end
  check_range("overrun rx", addr - 16, 400 + 32);
  $display("[tb] overrun kept %0d of 400 bytes", kept);

  $display("[tb] abort with every client busy");
  set_bus(60, 60, 50, 150);
  rx_gap_min = 1;
  rx_gap_max = 3;
  tx_ready_percent = 50;
  done_before = done_count;
  prepare_dump(DumpRegion + 64'h2000, 500, data);
  pulse_start(ClientDump);
  prepare_rx(RxRegion + 64'h3000, 1000, rx_bytes);
  pulse_start(ClientRx);
  rx_source = rx_bytes;
  cfg.tx_buf_addr   <= TxRegion + 64'h3000;
  seq_dma_tx_length <= 10'd1000;
  pulse_start(ClientTx);
  repeat (200) @(posedge clk);
  for (int wait_cycles = 0; u_mem.writes_open == 0 || u_mem.reads_open == 0; wait_cycles++) begin
    if (wait_cycles > 2000) begin
      fail("no transactions open at the abort");
    end
    @(posedge clk);
  end
  @(posedge clk);
  seq_dma_abort <= 1'b1;
  @(posedge clk);
  seq_dma_abort <= 1'b0;
  #0.1;
  if (dma_tx_byte_valid || dma_rx_dump_ready) begin
    fail("clients still busy one cycle after the abort");
  end
  stop_dump_source();
  rx_source.delete();

  // A new dump starts while the aborted transactions drain
  run_dump(DumpRegion + 64'h6000, 80, outcome);
  expect_outcome("dump after abort", outcome, 1'b0);
  while (u_mem.writes_open != 0 || u_mem.reads_open != 0) begin
    @(posedge clk);
  end
  repeat (4) @(posedge clk);
  if (done_count[ClientTx] != done_before[ClientTx] ||
      done_count[ClientRx] != done_before[ClientRx] ||
      done_count[ClientDump] != done_before[ClientDump] + 1) begin
    fail("an aborted operation reported done");
  end
  expect_events(0, 0, 1);
  accept_partial("aborted dump", DumpRegion + 64'h2000, data, 500 * 8);
  for (int index = 0; index < 1000; index += 8) begin
    logic [AXI_DATA_WIDTH-1:0] word;
    word = '0;
    for (int lane = 0; lane < 8; lane++) begin
      word[8*lane+:8] = rx_bytes[index+lane];
    end
    rx_words.push_back(word);
  end
  accept_partial("aborted rx", RxRegion + 64'h3000, rx_words, 1000);

  $display("[tb] operations after the abort");
  set_bus(80, 80, 0, 20);
  tx_ready_percent = 80;
  run_tx(TxRegion + 64'h7000, 700, outcome);
  expect_outcome("tx after abort", outcome, 1'b0);
  run_rx(RxRegion + 64'h7000, 333, outcome);
  expect_outcome("rx after abort", outcome, 1'b0);
  expect_events(0, 0, 1);
endtask

// Reset in the middle of bursts
task automatic scenario_reset();
  logic [AXI_DATA_WIDTH-1:0] data[$];
  logic [7:0] bytes[$];
  int done_before[3];
  int first_client;

  set_bus(70, 70, 0, 20);
  rx_gap_min = 0;
  rx_gap_max = 2;
  tx_ready_percent = 50;

  for (int round = 0; round < 3; round++) begin
    $display("[tb] reset round %0d: traffic on every client", round);
    prepare_dump(DumpRegion + longint'(round) * 64'h10000, 400, data);
    pulse_start(ClientDump);
    prepare_rx(RxRegion + longint'(round) * 64'h10000, 900, bytes);
    pulse_start(ClientRx);
    rx_source = bytes;
    cfg.tx_buf_addr   <= TxRegion + longint'(round) * 64'h10000;
    seq_dma_tx_length <= 10'd1000;
    pulse_start(ClientTx);

    // Wait for a write burst past its first beat
    do begin
      @(posedge clk);
    end while (!(m_axi_wvalid && !m_axi_wlast && w_beats_in_burst > 2));
    #1;
    rst_n = 1'b0;
    #0.1;
    check_quiet_in_reset();
    dump_source.delete();
    rx_source.delete();
    tx_received.delete();
    repeat (3) @(posedge clk);
    check_quiet_in_reset();
    done_before = done_count;

    case (round)
      0: first_client = ClientDump;
      1: first_client = ClientRx;
      default: first_client = ClientTx;
    endcase
    start_after_reset(first_client,
                      (first_client == ClientDump) ? DumpRegion + 64'h80000 :
                      (first_client == ClientRx) ? RxRegion + 64'h80000 : TxRegion + 64'h80000,
                      200 + 300 * round);
    for (int client = 0; client < 3; client++) begin
      if (client != first_client && done_count[client] != done_before[client]) begin
        fail($sformatf("%s reported done for an operation cut by reset", ClientName[client]));
      end
    end
  end
  expect_events(0, 0, 0);
endtask

// A request while a timeout is pending fails at once
task automatic check_fail_fast(ref int timeouts);
  for (int client = 0; client < 3; client++) begin
    outcome_t outcome;
    int done_mark;
    done_mark = done_count[client];
    pulse_start(client);
    wait_done(client, done_mark, outcome);
    expect_outcome({ClientName[client], " while pending"}, outcome, 1'b1);
    if (outcome.cycles > 2) begin
      fail($sformatf(
           "%s request took %0d cycles to fail while a timeout was pending",
           ClientName[client],
           outcome.cycles
           ));
    end
    timeouts++;
  end
  expect_events(0, timeouts, 0);
  stop_dump_source();
  $display("[tb] every client failed at once while the timeout was pending");
endtask

// Abort returns every client to idle in one cycle
task automatic check_abort_quick();
  int done_before[3];
  done_before = done_count;
  @(posedge clk);
  seq_dma_abort <= 1'b1;
  @(posedge clk);
  seq_dma_abort <= 1'b0;
  #0.1;
  if (dma_tx_byte_valid || dma_rx_dump_ready) begin
    fail("clients busy after abort");
  end
  repeat (20) @(posedge clk);
  if (done_count != done_before) begin
    fail("done reported after abort");
  end
  $display("[tb] abort returned the clients to idle while the bus was stuck");
endtask

// Release reset with a start in the same edge, so the first clock runs it
task automatic start_after_reset(int client, longint unsigned addr, int length);
  outcome_t outcome;
  int done_mark;
  logic [AXI_DATA_WIDTH-1:0] data[$];
  logic [7:0] bytes[$];

  @(posedge clk);
  rst_n <= 1'b0;
  repeat (3) @(posedge clk);
  done_mark = done_count[client];
  case (client)
    ClientTx: begin
      tx_received.delete();
      cfg.tx_buf_addr   <= addr;
      seq_dma_tx_length <= PAYLOAD_LENGTH_WIDTH'(length);
      seq_dma_tx_start  <= 1'b1;
    end
    ClientDump: begin
      prepare_dump(addr, length, data);
      seq_dma_dump_start <= 1'b1;
    end
    default: begin
      prepare_rx(addr, length, bytes);
      seq_dma_rx_start <= 1'b1;
    end
  endcase
  rst_n <= 1'b1;
  @(posedge clk);
  seq_dma_tx_start   <= 1'b0;
  seq_dma_dump_start <= 1'b0;
  seq_dma_rx_start   <= 1'b0;
  if (client == ClientRx) begin
    rx_source = bytes;
  end
  if (dma_seq_timeout_pending) begin
    fail("timeout still pending after reset");
  end
  wait_done(client, done_mark, outcome);
  expect_outcome({ClientName[client], " after reset"}, outcome, 1'b0);
  case (client)
    ClientTx: begin
      while (tx_received.size() < length) begin
        @(posedge clk);
      end
      foreach (tx_received[index]) begin
        if (tx_received[index] !== u_mem.read_byte(addr + index)) begin
          fail($sformatf("tx after reset: byte %0d differs", index));
        end
      end
      checks++;
    end
    ClientDump: check_dump(addr, data, outcome, 1'b0);
    default: check_rx(addr, bytes, outcome, 1'b0);
  endcase
  $display("[tb] %s started in the first cycle after reset and finished", ClientName[client]);
endtask

// Outputs stay quiet while reset is asserted
task automatic check_quiet_in_reset();
  if (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_bready || m_axi_rready ||
      dma_tx_byte_valid || dma_rx_dump_ready || dma_seq_timeout_pending) begin
    fail("an output is active in reset");
  end
endtask
