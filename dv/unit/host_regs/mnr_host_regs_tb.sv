// Register file unit testbench

`timescale 1ns / 1ps

`include "mnr_tb_log.svh"
`include "mnr_tb_axil_master.svh"

module mnr_host_regs_tb;
  import mnr_pkg::*;

  localparam string TestName = "host_regs";
  localparam int WatchdogCycles = 400_000;
  localparam logic [TIME_WIDTH-1:0] TimeOffset = 40'h13_0000_0000 - 40'(192 * 60_000);
  localparam logic [31:0] IdValue = 32'h4D4E_5255;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;
  localparam logic [6:0] IrqBits = 7'b111_1111;

  typedef enum {
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_WO,
    ACCESS_W1C,
    ACCESS_CMD
  } access_t;

  typedef struct {
    string name;
    logic [11:0] address;
    access_t access;
    logic [31:0] reset;
    logic [31:0] mask;
  } register_t;

  // Clock, reset and ports
  logic clk = 1'b0;
  always #5 clk = ~clk;

  mnr_tb_sys_if sys (.clk(clk));
  mnr_tb_axil_if axil (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  logic [TIME_WIDTH-1:0] time_now;
  mnr_cfg_t regs_all_cfg;
  mnr_cmd_t regs_seq_cmd;
  logic [2*CODE_LEN_MAX-1:0] regs_acq_code;
  logic [127:0] regs_sts_key;
  logic [95:0] regs_sts_nonce;
  logic [COUNTER_WIDTH-1:0] regs_sts_counter;
  mnr_seq_state_t seq_regs_state = SEQ_IDLE;
  logic seq_regs_busy = 1'b0;
  logic seq_regs_tx_active = 1'b0;
  logic seq_regs_rx_active = 1'b0;
  mnr_events_t seq_regs_events = '0;
  mnr_events_t seq_regs_extra_events = '0;
  mnr_round_status_t seq_regs_round_status = '0;
  logic seq_regs_round_start = 1'b0;
  logic seq_regs_record_write = 1'b0;
  logic [ROUND_MESSAGE_WIDTH-1:0] seq_regs_record_message = '0;
  mnr_record_t seq_regs_record = '0;
  logic [NUM_IRQS-1:0] seq_regs_irq_set = '0;
  logic seq_regs_rx_start = 1'b0;
  logic seq_regs_counter_advance = 1'b0;
  logic [COUNTER_WIDTH-1:0] seq_regs_counter_amount = 32;
  logic dma_regs_timeout_pending = 1'b0;
  mnr_rx_result_t rx_regs_result = '0;
  mnr_notch_status_t [NUM_ANTENNAS-1:0][NOTCHES_PER_ANTENNA-1:0] rx_regs_notch_status = '0;
  mnr_tx_status_t tx_regs_status = '0;
  logic mnr_host_irq;

  assign time_now = TimeOffset + TIME_WIDTH'(192) * TIME_WIDTH'(sys.cycle);

  mnr_regs u_dut (
      .clk                     (clk),
      .rst_n                   (sys.rst_n),
      .s_axil_awvalid          (axil.awvalid),
      .s_axil_awready          (axil.awready),
      .s_axil_awaddr           (axil.awaddr),
      .s_axil_awprot           (axil.awprot),
      .s_axil_wvalid           (axil.wvalid),
      .s_axil_wready           (axil.wready),
      .s_axil_wdata            (axil.wdata),
      .s_axil_wstrb            (axil.wstrb),
      .s_axil_bvalid           (axil.bvalid),
      .s_axil_bready           (axil.bready),
      .s_axil_bresp            (axil.bresp),
      .s_axil_arvalid          (axil.arvalid),
      .s_axil_arready          (axil.arready),
      .s_axil_araddr           (axil.araddr),
      .s_axil_arprot           (axil.arprot),
      .s_axil_rvalid           (axil.rvalid),
      .s_axil_rready           (axil.rready),
      .s_axil_rdata            (axil.rdata),
      .s_axil_rresp            (axil.rresp),
      .timebase_regs_now       (time_now),
      .regs_all_cfg            (regs_all_cfg),
      .regs_seq_cmd            (regs_seq_cmd),
      .regs_acq_code           (regs_acq_code),
      .regs_sts_key            (regs_sts_key),
      .regs_sts_nonce          (regs_sts_nonce),
      .regs_sts_counter        (regs_sts_counter),
      .seq_regs_state          (seq_regs_state),
      .seq_regs_busy           (seq_regs_busy),
      .seq_regs_tx_active      (seq_regs_tx_active),
      .seq_regs_rx_active      (seq_regs_rx_active),
      .seq_regs_events         (seq_regs_events),
      .seq_regs_irq_set        (seq_regs_irq_set),
      .seq_regs_rx_start       (seq_regs_rx_start),
      .seq_regs_sts_capture    (1'b0),
      .seq_regs_counter_advance(seq_regs_counter_advance),
      .seq_regs_counter_amount (seq_regs_counter_amount),
      .dma_regs_timeout_pending(dma_regs_timeout_pending),
      .seq_regs_extra_events   (seq_regs_extra_events),
      .seq_regs_round_status   (seq_regs_round_status),
      .seq_regs_round_start    (seq_regs_round_start),
      .seq_regs_record_write   (seq_regs_record_write),
      .seq_regs_record_message (seq_regs_record_message),
      .seq_regs_record         (seq_regs_record),
      .rx_regs_result          (rx_regs_result),
      .rx_regs_notch_status    (rx_regs_notch_status),
      .tx_regs_status          (tx_regs_status),
      .mnr_host_irq            (mnr_host_irq)
  );

  mnr_tb_axil_master master;

  // Expected state
  register_t map[$];
  logic [31:0] model[logic [11:0]];
  logic [31:0] key_shadow[7];
  logic [127:0] key_model;
  logic [95:0] nonce_model;
  logic [31:0] base_model;
  logic [31:0] counter_model;
  logic [31:0] counts[NUM_COUNTERS];
  logic [6:0] irq_model;
  mnr_cmd_t cmd_seen[$];

  // Register map from the interface guide
  function automatic void add(string name, logic [11:0] address, access_t access,
                              logic [31:0] reset = '0, logic [31:0] mask = '0);
    register_t entry;
    entry.name = name;
    entry.address = address;
    entry.access = access;
    entry.reset = reset;
    entry.mask = mask;
    map.push_back(entry);
  endfunction

  function automatic void build_map();
    map.delete();
    add("ID", 12'h000, ACCESS_RO, IdValue);
    add("CMD", 12'h004, ACCESS_CMD);
    add("STATUS", 12'h008, ACCESS_RO);
    add("IRQ_STATUS", 12'h00C, ACCESS_W1C);
    add("IRQ_ENABLE", 12'h010, ACCESS_RW, 0, 32'h7F);
    add("TIME_LO", 12'h014, ACCESS_RO);
    add("TIME_HI", 12'h018, ACCESS_RO);
    add("OP_CTRL", 12'h01C, ACCESS_RW, 32'h10, 32'h7F);
    add("CODE_LEN", 12'h020, ACCESS_RW, 127, 32'h7F);
    add("PRE_SYMBOLS", 12'h024, ACCESS_RW, 64, 32'h1FFF);
    add("STS_PULSES", 12'h028, ACCESS_RW, 0, 32'h1FFF);
    add("TX_HEADER", 12'h02C, ACCESS_RW, 0, 32'h3FFF);
    add("TX_TIME_LO", 12'h030, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("TX_TIME_HI", 12'h034, ACCESS_RW, 0, 32'hFF);
    add("RX_TIME_LO", 12'h038, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("RX_TIME_HI", 12'h03C, ACCESS_RW, 0, 32'hFF);
    add("TX_ANT_DELAY", 12'h040, ACCESS_RW, 0, 32'hFFFF);
    add("RX_ANT_DELAY", 12'h044, ACCESS_RW, 0, 32'hFFFF);
    add("RX_WINDOW", 12'h048, ACCESS_RW, 1024, 32'hFFFF);
    add("RX_DELIM_LIMIT", 12'h04C, ACCESS_RW, 4112, 32'h1FFF);
    add("RX_BUF_LEN", 12'h050, ACCESS_RW, 1023, 32'h7FF);
    add("RF_GAIN", 12'h060, ACCESS_RW, 32, 32'h3F);
    add("RF_SETTLE", 12'h064, ACCESS_RW, 64, 32'hFFFF);
    add("DC_SHIFT", 12'h068, ACCESS_RW, 10, 32'hF);
    add("BLANK", 12'h06C, ACCESS_RW, 32'h0008_0000, 32'h00FF_01FF);
    add("ACQ_CONFIG", 12'h070, ACCESS_RW, 32'h0408, 32'h073F);
    add("ACQ_THRESHOLD", 12'h074, ACCESS_RW, 32'h400, 32'h01FF_FFFF);
    add("ACQ_ALPHA", 12'h078, ACCESS_RW, 32'h400, 32'hFFFF);
    add("CARRIER_RATE", 12'h07C, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("CLOCK_RATIO", 12'h080, ACCESS_RW, 8179, 32'hFFFF);
    add("CLOCK_RATE", 12'h084, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("P_REF", 12'h088, ACCESS_RW, 64, 32'h3FF);
    add("STS_OFFSET", 12'h08C, ACCESS_RW, 96, 32'h3FF);
    add("DELIM_CONFIG", 12'h090, ACCESS_RW, 32'hA00C, 32'hFF1F);
    add("RAKE_SHIFT", 12'h094, ACCESS_RW, 32'h0900, 32'h1F1F);
    add("FP_CONFIG", 12'h098, ACCESS_RW, 32'h0040_0508, 32'h03FF_071F);
    add("FP_NOISE_OFFSET", 12'h09C, ACCESS_RW, 256, 32'h3FF);
    add("FP_THRESHOLD", 12'h0A0, ACCESS_RW, 32'h8040, 32'hFFFF);
    add("ANGLE_OFFSET", 12'h0A4, ACCESS_RW, 0, 32'hFFFF);
    add("TAMPER_CONFIG", 12'h0A8, ACCESS_RW, 32'h1040_0204, 32'hFFFF_FFFF);
    add("AGC_CONFIG", 12'h0AC, ACCESS_RW, 32'h0008_0408, 32'h00FF_0F0F);
    add("AGC_LEVELS", 12'h0B0, ACCESS_RW, 32'h1000_0400, 32'hFFFF_FFFF);
    add("TRACK_CONFIG", 12'h0B4, ACCESS_RW, 32'h8E06_0804, 32'h9F1F_1F1F);
    add("NOTCH_CONFIG", 12'h0B8, ACCESS_RW, 32'h0000_8603, 32'h0000_FF03);
    add("NOTCH_LEVEL", 12'h0BC, ACCESS_RW, 32'h0020_0050, 32'h00FF_00FF);
    add("DUMP_ADDR_LO", 12'h0C0, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("DUMP_ADDR_HI", 12'h0C4, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("RX_BUF_ADDR_LO", 12'h0C8, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("RX_BUF_ADDR_HI", 12'h0CC, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("TX_BUF_ADDR_LO", 12'h0D0, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("TX_BUF_ADDR_HI", 12'h0D4, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("BUS_TIMEOUT", 12'h0D8, ACCESS_RW, 4096, 32'hFFFF);
    add("TRACK_SEQUENCE", 12'h0DC, ACCESS_RW, 32'h0A04_0300, 32'h1F1F_1F1F);
    add("ROUND_CTRL", 12'h0E0, ACCESS_RW, 0, 32'h3);
    add("ROUND_REPLY_DELAY", 12'h0E4, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("ROUND_RX_DELAY", 12'h0E8, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("ROUND_RX_WINDOW", 12'h0EC, ACCESS_RW, 16, 32'hFFFF);
    add("ROUND_BUF_STRIDE", 12'h0F0, ACCESS_RW, 0, 32'hFFFF);
    for (int word = 0; word < 4; word++)
    add($sformatf("KEY%0d", word), 12'h100 + 12'(4 * word), ACCESS_WO);
    for (int word = 0; word < 3; word++)
    add($sformatf("NONCE%0d", word), 12'h110 + 12'(4 * word), ACCESS_WO);
    add("COUNTER_BASE", 12'h11C, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("COUNTER", 12'h120, ACCESS_RO);
    for (int word = 0; word < 8; word++) begin
      add($sformatf("CODE%0d", word), 12'h140 + 12'(4 * word), ACCESS_RW, 0,
          word == 7 ? 32'h3FFF_FFFF : 32'hFFFF_FFFF);
    end
    for (int notch = 0; notch < 4; notch++)
    add($sformatf("NOTCH_STATUS%0d", notch), 12'h1D0 + 12'(4 * notch), ACCESS_RO);
    add("RX_STATUS", 12'h180, ACCESS_RO);
    add("RX_TS_LO", 12'h184, ACCESS_RO);
    add("RX_TS_HI", 12'h188, ACCESS_RO);
    add("RX_HEADER", 12'h18C, ACCESS_RO);
    add("RX_FIRST_PATH", 12'h190, ACCESS_RO);
    add("RX_PEAK_POWER", 12'h194, ACCESS_RO);
    add("RX_NOISE_POWER", 12'h198, ACCESS_RO);
    add("RX_FRAMES", 12'h19C, ACCESS_RO);
    add("RX_ANGLE", 12'h1A0, ACCESS_RO);
    add("RX_CARRIER_RATE", 12'h1A4, ACCESS_RO);
    for (int word = 0; word < 6; word++)
    add($sformatf("RX_RESULT_%0d", word), 12'h1A8 + 12'(4 * word), ACCESS_RO);
    add("TX_TS_LO", 12'h1C0, ACCESS_RO);
    add("TX_TS_HI", 12'h1C4, ACCESS_RO);
    add("ROUND_STATUS", 12'h1E0, ACCESS_RO);
    for (int word = 0; word < 4 * ROUND_MESSAGES_MAX; word++) begin
      add($sformatf("RECORD%0d_%0d", word / 4, word % 4), 12'h200 + 12'(4 * word), ACCESS_RO);
    end
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      add($sformatf("COUNTER_%0d", index), 12'h300 + 12'(4 * index), ACCESS_RO);
    end
  endfunction

  function automatic int find(logic [11:0] address);
    foreach (map[index]) if (map[index].address == address) return index;
    return -1;
  endfunction

  function automatic void reset_model();
    foreach (map[index])
    if (map[index].access == ACCESS_RW) model[map[index].address] = map[index].reset;
    foreach (key_shadow[word]) key_shadow[word] = '0;
    key_model = '0;
    nonce_model = '0;
    base_model = '0;
    counter_model = '0;
    foreach (counts[index]) counts[index] = '0;
    irq_model = '0;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strobe);
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strobe[lane]}};
    return mask;
  endfunction

  // Expected read value of a mapped register, TIME_LO excepted
  function automatic logic [31:0] expected(logic [11:0] address);
    int index = find(address);
    register_t entry = map[index];
    case (entry.access)
      ACCESS_RW: return model[address];
      ACCESS_W1C: return 32'(irq_model);
      ACCESS_WO, ACCESS_CMD: return '0;
      default: ;
    endcase
    if (address == 12'h000) return IdValue;
    if (address == 12'h008) begin
      return {
        24'd0,
        seq_regs_rx_active,
        seq_regs_tx_active,
        dma_regs_timeout_pending,
        seq_regs_busy,
        4'(seq_regs_state)
      };
    end
    if (address == 12'h120) return counter_model;
    if (address >= 12'h300) return counts[(address-12'h300)/4];
    return '0;
  endfunction

  // Bus helpers
  task automatic write(logic [11:0] address, logic [31:0] data, logic [3:0] strobe = 4'hF,
                       logic [1:0] want = Okay);
    logic [1:0] resp;
    mnr_tb_axil_status_e status;
    master.write(address, data, strobe, resp, status);
    if (status != AXIL_DONE)
      mnr_tb_log::error("bus", $sformatf("write 0x%03h did not complete", address));
    else if (resp != want)
      mnr_tb_log::error("bus", $sformatf("write 0x%03h resp %0d, expected %0d", address, resp, want
                        ));
  endtask

  task automatic read(logic [11:0] address, output logic [31:0] data,
                      input logic [1:0] want = Okay);
    logic [1:0] resp;
    mnr_tb_axil_status_e status;
    master.read(address, data, resp, status);
    if (status != AXIL_DONE)
      mnr_tb_log::error("bus", $sformatf("read 0x%03h did not complete", address));
    else if (resp != want)
      mnr_tb_log::error("bus", $sformatf("read 0x%03h resp %0d, expected %0d", address, resp, want
                        ));
  endtask

  task automatic check(logic [11:0] address, string what);
    logic [31:0] data;
    logic [31:0] want;
    read(address, data);
    want = expected(address);
    if (data !== want) begin
      mnr_tb_log::error("check", $sformatf(
                        "%s: %s (0x%03h) read 0x%08h, expected 0x%08h",
                        what,
                        map[find(
                            address
                        )].name,
                        address,
                        data,
                        want
                        ));
    end
  endtask

  task automatic check_all(string what);
    foreach (map[index]) begin
      if (map[index].address inside {12'h014, 12'h018}) continue;
      check(map[index].address, what);
    end
  endtask

  // Model of a write to a mapped register
  function automatic void apply_write(logic [11:0] address, logic [31:0] data, logic [3:0] strobe);
    int index = find(address);
    logic [31:0] mask = strobe_mask(strobe);
    if (index < 0) return;
    case (map[index].access)
      ACCESS_RW: begin
        model[address] = ((model[address] & ~mask) | (data & mask)) & map[index].mask;
        if (address == 12'h11C) base_model = model[address];
      end
      ACCESS_W1C: irq_model = irq_model & ~(data[6:0] & mask[6:0]);
      ACCESS_WO: begin
        int word = (address - 12'h100) / 4;
        key_shadow[word] = (key_shadow[word] & ~mask) | (data & mask);
      end
      ACCESS_CMD: begin
        if (mask[CMD_COUNTER_CLEAR] && data[CMD_COUNTER_CLEAR]) foreach (counts[i]) counts[i] = '0;
        if (mask[CMD_KEY_COMMIT] && data[CMD_KEY_COMMIT]) commit_model();
      end
      default: ;
    endcase
  endfunction

  function automatic void commit_model();
    key_model = {key_shadow[0], key_shadow[1], key_shadow[2], key_shadow[3]};
    nonce_model = {key_shadow[4], key_shadow[5], key_shadow[6]};
    counter_model = base_model;
  endfunction

  task automatic model_write(logic [11:0] address, logic [31:0] data, logic [3:0] strobe = 4'hF);
    write(address, data, strobe, find(address) < 0 ? Slverr : Okay);
    apply_write(address, data, strobe);
  endtask

  // Write with AW and W together, and run a hook in the clock of the handshake
  task automatic raw_write(logic [11:0] address, logic [31:0] data, input int hook);
    master.write_lock.get();
    master.write_open = 1;
    @(posedge clk);
    axil.awvalid <= 1'b1;
    axil.awaddr  <= address;
    axil.wvalid  <= 1'b1;
    axil.wdata   <= data;
    axil.wstrb   <= 4'hF;
    forever begin
      #1;
      if (axil.awready && axil.wready) break;
      @(posedge clk);
    end
    drive_hook(hook);
    @(posedge clk);
    axil.awvalid <= 1'b0;
    axil.wvalid  <= 1'b0;
    release_hook();
    axil.bready <= 1'b1;
    do @(posedge clk); while (!axil.bvalid);
    axil.bready <= 1'b0;
    master.write_open = 0;
    master.write_lock.put();
  endtask

  localparam int HookNone = 0;
  localparam int HookIrqSet = 1;
  localparam int HookEvents = 2;
  localparam int HookAdvance = 3;

  task automatic drive_hook(int hook);
    case (hook)
      HookIrqSet: seq_regs_irq_set <= IrqBits & ~(7'(1) << IRQ_ERROR);
      HookEvents: seq_regs_events <= '1;
      HookAdvance: seq_regs_counter_advance <= 1'b1;
      default: ;
    endcase
  endtask

  task automatic release_hook();
    seq_regs_irq_set <= '0;
    seq_regs_events <= '0;
    seq_regs_counter_advance <= 1'b0;
  endtask

  // Random address outside the map
  function automatic logic [11:0] unmapped_address();
    logic [11:0] address;
    do address = {10'($urandom), 2'b00}; while (find(address) >= 0);
    return address;
  endfunction

  // Phases
  task automatic phase_reset_values();
    mnr_tb_log::info(TestName, "reset values of every register");
    check_all("reset value");
    check(12'h018, "reset value");
  endtask

  task automatic phase_round_trips();
    register_t rw[$];
    logic [31:0] data;
    mnr_tb_log::info(TestName, "read-write round trips with strobes");
    foreach (map[index]) if (map[index].access == ACCESS_RW) rw.push_back(map[index]);
    for (int pass = 0; pass < 4; pass++) begin
      rw.shuffle();
      foreach (rw[index]) begin
        logic [3:0] strobe = (pass == 0) ? 4'hF : 4'($urandom);
        model_write(rw[index].address, $urandom, strobe);
        if ($urandom_range(0, 3) == 0) check(rw[index].address, "round trip");
      end
      check_all($sformatf("round trip pass %0d", pass));
    end

    // Configuration outputs follow the registers
    if (regs_all_cfg.code_len !== model[12'h020][6:0]) mnr_tb_log::error("cfg", "code_len");
    if (regs_all_cfg.rx_buf_addr !== {model[12'h0CC], model[12'h0C8]})
      mnr_tb_log::error("cfg", "rx_buf_addr");
    if (regs_all_cfg.tx_time !== {model[12'h034][7:0], model[12'h030]})
      mnr_tb_log::error("cfg", "tx_time");
    if (regs_all_cfg.fp_window !== model[12'h098][25:16]) mnr_tb_log::error("cfg", "fp_window");
    if (regs_all_cfg.tx_header !== 16'(model[12'h02C])) mnr_tb_log::error("cfg", "tx_header");
    for (int element = 0; element < CODE_LEN_MAX; element++) begin
      logic [31:0] word = model[12'h140+12'(4*(element/16))];
      if (regs_acq_code[2*element+:2] !== word[2*(element%16)+:2]) begin
        mnr_tb_log::error("cfg", $sformatf("code element %0d", element));
      end
    end
    read(12'h020, data);
  endtask

  task automatic phase_read_only();
    mnr_tb_log::info(TestName, "read-only, write-only and command registers");
    foreach (map[index]) begin
      if (map[index].access inside {ACCESS_RO, ACCESS_WO, ACCESS_CMD} &&
          !(map[index].address inside {12'h004, 12'h014})) begin
        if (map[index].access == ACCESS_WO) model_write(map[index].address, $urandom);
        else model_write(map[index].address, $urandom);
        check(map[index].address, "read-only or write-only");
      end
    end
    if (regs_sts_key !== key_model)
      mnr_tb_log::error("key", "shadow write changed the working key");
    check_all("after read-only writes");
  endtask

  task automatic phase_unmapped();
    logic [31:0] data;
    mnr_tb_log::info(TestName, "SLVERR on unmapped addresses");
    for (int trial = 0; trial < 150; trial++) begin
      logic [11:0] address = unmapped_address();
      if (trial % 2 == 0) begin
        write(address, $urandom, 4'hF, Slverr);
      end else begin
        read(address, data, Slverr);
        if (data !== '0)
          mnr_tb_log::error("unmapped", $sformatf("0x%03h read 0x%08h", address, data));
      end
    end
    check_all("after unmapped accesses");
  endtask

  task automatic phase_interrupts();
    mnr_tb_log::info(TestName, "interrupt status, enable and W1C against a same-clock set");
    model_write(12'h010, 32'h7F);
    @(posedge clk);
    seq_regs_irq_set <= 7'b011_0111;
    @(posedge clk);
    seq_regs_irq_set <= '0;
    irq_model |= 7'b011_0111;
    repeat (2) @(posedge clk);
    check(12'h00C, "set");
    if (!mnr_host_irq) mnr_tb_log::error("irq", "level low with enabled status");

    // Clear while the hardware sets the same bits
    raw_write(12'h00C, 32'h7F, HookIrqSet);
    irq_model = IrqBits & ~(7'(1) << IRQ_ERROR);
    check(12'h00C, "same-clock set");

    // Plain clear, then the level drops
    model_write(12'h00C, 32'h7F);
    check(12'h00C, "clear");
    repeat (2) @(posedge clk);
    if (mnr_host_irq) mnr_tb_log::error("irq", "level high with clear status");

    // ERROR follows any counted event, masked by IRQ_ENABLE
    model_write(12'h010, 32'(1 << IRQ_ERROR) ^ 32'h7F);
    @(posedge clk);
    seq_regs_events <= 14'(1) << 7;
    @(posedge clk);
    seq_regs_events <= '0;
    counts[7]++;
    irq_model |= 7'(1) << IRQ_ERROR;
    repeat (2) @(posedge clk);
    check(12'h00C, "error set");
    if (mnr_host_irq) mnr_tb_log::error("irq", "level high with the bit disabled");
    model_write(12'h010, 32'h7F);
    repeat (2) @(posedge clk);
    if (!mnr_host_irq) mnr_tb_log::error("irq", "level low after enable");
    model_write(12'h00C, 32'h7F);
  endtask

  task automatic phase_counters();
    mnr_tb_log::info(TestName, "event counters, saturation and clear against an increment");
    for (int round = 0; round < 40; round++) begin
      mnr_events_t pulse = NUM_COUNTERS'($urandom);
      @(posedge clk);
      seq_regs_events <= pulse;
      @(posedge clk);
      seq_regs_events <= '0;
      for (int index = 0; index < NUM_COUNTERS; index++) if (pulse[index]) counts[index]++;
    end
    irq_model |= 7'(1) << IRQ_ERROR;
    check_all("counted");

    // An event on both inputs in one clock counts two
    for (int round = 0; round < 10; round++) begin
      mnr_events_t pulse = NUM_COUNTERS'($urandom);
      mnr_events_t extra = NUM_COUNTERS'($urandom);
      @(posedge clk);
      seq_regs_events <= pulse;
      seq_regs_extra_events <= extra;
      @(posedge clk);
      seq_regs_events <= '0;
      seq_regs_extra_events <= '0;
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        counts[index] += 32'(pulse[index]) + 32'(extra[index]);
      end
    end
    check_all("two events in one clock");

    // Bring two counters close to saturation, with the step check paused
    $assertoff(0, u_dut.u_regs_chk);
    @(negedge clk);
    u_dut.u_counters.count_q[3]  = 32'hFFFF_FFFD;
    u_dut.u_counters.count_q[12] = 32'hFFFF_FFFE;
    @(posedge clk);
    @(negedge clk);
    $asserton(0, u_dut.u_regs_chk);
    counts[3]  = 32'hFFFF_FFFD;
    counts[12] = 32'hFFFF_FFFE;
    for (int round = 0; round < 5; round++) begin
      @(posedge clk);
      seq_regs_events <= (14'(1) << 3) | (14'(1) << 12);
      seq_regs_extra_events <= 14'(1) << 12;
      @(posedge clk);
      seq_regs_events <= '0;
      seq_regs_extra_events <= '0;
      if (counts[3] != '1) counts[3]++;
      counts[12] = (counts[12] >= 32'hFFFF_FFFE) ? '1 : counts[12] + 2;
    end
    check(12'h30C, "saturation");
    check(12'h330, "saturation");

    // Clear wins over a same-clock increment of every counter
    raw_write(12'h004, 32'(1 << CMD_COUNTER_CLEAR), HookEvents);
    foreach (counts[index]) counts[index] = '0;
    check_all("clear against increment");
    model_write(12'h00C, 32'h7F);
  endtask

  task automatic phase_key();
    mnr_tb_log::info(TestName, "key and nonce shadows, commit and the counter advance");
    for (int word = 0; word < 7; word++) begin
      model_write(12'h100 + 12'(4 * word), $urandom, 4'($urandom) | 4'h1);
      model_write(12'h100 + 12'(4 * word), $urandom, 4'($urandom));
    end
    model_write(12'h11C, $urandom);
    if (regs_sts_key !== '0 || regs_sts_nonce !== '0)
      mnr_tb_log::error("key", "changed before commit");

    // Commit alone
    model_write(12'h004, 32'(1 << CMD_KEY_COMMIT));
    if (regs_sts_key !== key_model) mnr_tb_log::error("key", "key after commit");
    if (regs_sts_nonce !== nonce_model) mnr_tb_log::error("key", "nonce after commit");
    check(12'h120, "commit");

    // Advance alone
    @(posedge clk);
    seq_regs_counter_advance <= 1'b1;
    @(posedge clk);
    seq_regs_counter_advance <= 1'b0;
    counter_model += 32;
    check(12'h120, "advance");

    // Commit wins over a same-clock advance
    model_write(12'h11C, $urandom);
    raw_write(12'h004, 32'(1 << CMD_KEY_COMMIT), HookAdvance);
    commit_model();
    check(12'h120, "commit against advance");
    for (int word = 0; word < 7; word++) check(12'h100 + 12'(4 * word), "key reads zero");
  endtask

  task automatic phase_time();
    logic [31:0] low;
    logic [31:0] high;
    logic [TIME_WIDTH-1:0] want;
    mnr_tb_log::info(TestName, "TIME_LO and TIME_HI snapshot across a carry into bit 32");
    while (time_now < 40'h12_FFFF_F000) @(posedge clk);
    for (int trial = 0; trial < 30; trial++) begin
      read(12'h014, low);
      want = TimeOffset + TIME_WIDTH'(192) * TIME_WIDTH'(master.read_cycle);
      repeat ($urandom_range(0, 20)) @(posedge clk);
      read(12'h018, high);
      if ({high[7:0], low} !== want || high[31:8] != '0) begin
        mnr_tb_log::error("time", $sformatf(
                          "snapshot 0x%02h_%08h, expected 0x%010h", high, low, want));
      end
    end
    if (time_now < 40'h13_0000_0000) mnr_tb_log::error("time", "the carry was not crossed");
  endtask

  task automatic phase_results();
    mnr_rx_result_t result;
    logic [31:0] data;
    mnr_tb_log::info(TestName, "status, receive and transmit results");
    seq_regs_state <= SEQ_RX_HEADER;
    seq_regs_busy <= 1'b1;
    seq_regs_rx_active <= 1'b1;
    dma_regs_timeout_pending <= 1'b1;
    check(12'h008, "status");
    seq_regs_state <= SEQ_TX_RUN;
    seq_regs_rx_active <= 1'b0;
    seq_regs_tx_active <= 1'b1;
    dma_regs_timeout_pending <= 1'b0;
    check(12'h008, "status");

    // Receive result on a valid pulse
    result = '0;
    result.ts_valid = 1'b1;
    result.valid = 1'b1;
    result.header_ok = 1'b1;
    result.tamper = 1'b1;
    result.timestamp = {8'hA5, 32'(($urandom))};
    result.header = 16'($urandom);
    result.fp_tap = 10'($urandom);
    result.fp_fraction = 6'($urandom);
    result.peak_power = $urandom;
    result.noise_power = $urandom;
    result.frames = 13'($urandom);
    result.angle = 16'($urandom);
    result.carrier_rate = $urandom;
    @(posedge clk);
    rx_regs_result <= result;
    @(posedge clk);
    rx_regs_result <= '0;
    irq_model |= 7'(1) << IRQ_RX_TIMESTAMP;
    read(12'h180, data);
    if (data !== 32'h53) mnr_tb_log::error("result", $sformatf("RX_STATUS 0x%08h", data));
    read(12'h184, data);
    if (data !== result.timestamp[31:0]) mnr_tb_log::error("result", "RX_TS_LO");
    read(12'h188, data);
    if (data !== 32'(result.timestamp[39:32])) mnr_tb_log::error("result", "RX_TS_HI");
    read(12'h18C, data);
    if (data !== 32'(result.header)) mnr_tb_log::error("result", "RX_HEADER");
    read(12'h190, data);
    if (data !== {10'd0, result.fp_fraction, 6'd0, result.fp_tap})
      mnr_tb_log::error("result", "RX_FIRST_PATH");
    read(12'h194, data);
    if (data !== result.peak_power) mnr_tb_log::error("result", "RX_PEAK_POWER");
    read(12'h198, data);
    if (data !== result.noise_power) mnr_tb_log::error("result", "RX_NOISE_POWER");
    read(12'h19C, data);
    if (data !== 32'(result.frames)) mnr_tb_log::error("result", "RX_FRAMES");
    read(12'h1A0, data);
    if (data !== 32'(result.angle)) mnr_tb_log::error("result", "RX_ANGLE");
    read(12'h1A4, data);
    if (data !== result.carrier_rate) mnr_tb_log::error("result", "RX_CARRIER_RATE");

    // Cleared when a receive starts
    @(posedge clk);
    seq_regs_rx_start <= 1'b1;
    @(posedge clk);
    seq_regs_rx_start <= 1'b0;
    for (logic [11:0] address = 12'h180; address <= 12'h1A4; address += 4)
      check(address, "cleared");

    // A loss of lock after the delimiter sets LOCK_LOST and counts on its own
    mnr_tb_log::info(TestName, "loss of lock in the header group and its counter");
    result = '0;
    result.valid = 1'b1;
    result.lock_lost = 1'b1;
    result.lock_lost_event = 1'b1;
    @(posedge clk);
    rx_regs_result <= result;
    seq_regs_extra_events <= '0;
    seq_regs_extra_events.lock_lost <= 1'b1;
    @(posedge clk);
    rx_regs_result <= '0;
    seq_regs_extra_events <= '0;
    counts[NUM_COUNTERS-1] += 2;
    irq_model |= 7'(1) << IRQ_ERROR;
    read(12'h180, data);
    if (data !== 32'h81)
      mnr_tb_log::error("result", $sformatf("RX_STATUS 0x%08h after a loss", data));
    check(12'h338, "LOCK_LOST from the result and the extra input in one clock");
    check(12'h00C, "ERROR from the loss of lock");
    @(posedge clk);
    seq_regs_rx_start <= 1'b1;
    @(posedge clk);
    seq_regs_rx_start <= 1'b0;
    check(12'h180, "cleared after the loss");

    // Transmit timestamp at the start pulse
    @(posedge clk);
    tx_regs_status.started   <= 1'b1;
    tx_regs_status.timestamp <= 40'h5A_1234_5678;
    @(posedge clk);
    tx_regs_status <= '0;
    read(12'h1C0, data);
    if (data !== 32'h1234_5678) mnr_tb_log::error("result", "TX_TS_LO");
    read(12'h1C4, data);
    if (data !== 32'h5A) mnr_tb_log::error("result", "TX_TS_HI");
    seq_regs_state <= SEQ_IDLE;
    seq_regs_busy <= 1'b0;
    seq_regs_tx_active <= 1'b0;
  endtask

  // Round status and records, cleared by the round start
  task automatic phase_round();
    mnr_round_status_t status;
    mnr_record_t written[ROUND_MESSAGES_MAX];
    logic [31:0] data;
    logic [31:0] want;
    mnr_tb_log::info(TestName, "round status and per-message records");
    status = mnr_round_status_t'($urandom);
    seq_regs_round_status <= status;
    @(posedge clk);
    read(12'h1E0, data);
    want = {
      20'd0, status.cause, 2'd0, status.message, 1'b0, status.failed, status.complete, status.active
    };
    if (data !== want) mnr_tb_log::error("round", $sformatf("ROUND_STATUS 0x%08h", data));
    for (int message = 0; message < ROUND_MESSAGES_MAX; message++) begin
      written[message] = {$urandom, $urandom, $urandom, $urandom};
      @(posedge clk);
      seq_regs_record_write <= 1'b1;
      seq_regs_record_message <= ROUND_MESSAGE_WIDTH'(message);
      seq_regs_record <= written[message];
      @(posedge clk);
      seq_regs_record_write <= 1'b0;
    end
    for (int message = 0; message < ROUND_MESSAGES_MAX; message++) begin
      mnr_record_t record = written[message];
      for (int word = 0; word < 4; word++) begin
        case (word)
          0: want = record.timestamp[31:0];
          1: begin
            want = {
              16'd0,
              record.lock_lost,
              record.unverified,
              record.tamper,
              record.sts_checked,
              record.payload_ok,
              record.header_ok,
              record.transmit,
              record.valid,
              record.timestamp[39:32]
            };
          end
          2: want = record.quality;
          default: want = {6'd0, record.fp_tap, record.angle};
        endcase
        read(12'h200 + 12'(16 * message + 4 * word), data);
        if (data !== want) begin
          mnr_tb_log::error(
              "round", $sformatf(
              "RECORD%0d word %0d read 0x%08h, expected 0x%08h", message, word, data, want));
        end
      end
    end
    @(posedge clk);
    seq_regs_round_start  <= 1'b1;
    seq_regs_round_status <= '0;
    @(posedge clk);
    seq_regs_round_start <= 1'b0;
    check(12'h1E0, "round status cleared");
    for (int word = 0; word < 4 * ROUND_MESSAGES_MAX; word++) begin
      check(12'h200 + 12'(4 * word), "records cleared");
    end
  endtask

  task automatic phase_commands();
    longint unsigned handshake;
    mnr_tb_log::info(TestName, "command pulses one clock after the write edge");
    cmd_seen.delete();
    for (int trial = 0; trial < 20; trial++) begin
      logic [31:0] bits = 32'($urandom) & 32'h0000_003B;
      cmd_seen.delete();
      model_write(12'h004, bits);
      handshake = master.write_cycle;
      repeat (2) @(posedge clk);
      if (cmd_seen.size() != ((bits & 32'h3B) != 0 ? 1 : 0)) begin
        mnr_tb_log::error("cmd", $sformatf("%0d pulses for 0x%02h", cmd_seen.size(), bits));
      end else if (cmd_seen.size() == 1) begin
        mnr_cmd_t pulse = cmd_seen.pop_front();
        if (pulse.tx_start != bits[0] || pulse.rx_start != bits[1] || pulse.abort != bits[3] ||
            pulse.counter_clear != bits[4] || pulse.key_commit != bits[5]) begin
          mnr_tb_log::error("cmd", $sformatf("pulse bits wrong for 0x%02h", bits));
        end
        if (cmd_clock != handshake + 1) begin
          mnr_tb_log::error("cmd", $sformatf(
                            "pulse in clock %0d, write edge in %0d", cmd_clock, handshake));
        end
      end
    end
  endtask

  // Record command pulses
  longint unsigned cmd_clock;
  always @(posedge clk) begin
    if (sys.rst_n && regs_seq_cmd != '0) begin
      cmd_seen.push_back(regs_seq_cmd);
      cmd_clock = sys.cycle;
    end
  end

  task automatic phase_reset_during_access();
    mnr_tb_log::info(TestName, "reset in the middle of accesses");
    for (int trial = 0; trial < 12; trial++) begin
      logic [1:0] resp;
      logic [31:0] data;
      mnr_tb_axil_status_e write_status;
      mnr_tb_axil_status_e read_status;
      int delay = $urandom_range(0, 6);
      fork
        master.write(12'h024, $urandom, 4'hF, resp, write_status);
        master.read(12'h020, data, resp, read_status);
        begin
          repeat (delay) @(posedge clk);
          sys.rst_n <= 1'b0;
          repeat (3) begin
            @(posedge clk);
            #1;
            if (axil.awready || axil.wready || axil.arready || axil.bvalid || axil.rvalid || mnr_host_irq)
              mnr_tb_log::error("reset", "port active in reset");
          end
          sys.rst_n <= 1'b1;
        end
      join
      reset_model();
      master.idle();
      @(posedge clk);
    end
    check_all("after reset in access");
  endtask

  task automatic phase_first_cycle();
    longint unsigned release_cycle;
    logic [31:0] data;
    mnr_tb_log::info(TestName, "access held through reset, accepted in the first ready clock");
    master.write_lock.get();
    master.read_lock.get();
    master.write_open = 1;
    @(posedge clk);
    sys.rst_n <= 1'b0;
    axil.awvalid <= 1'b1;
    axil.awaddr <= 12'h064;
    axil.wvalid <= 1'b1;
    axil.wdata <= 32'h0000_1234;
    axil.wstrb <= 4'hF;
    axil.arvalid <= 1'b1;
    axil.araddr <= 12'h020;
    repeat (4) @(posedge clk);
    sys.rst_n <= 1'b1;
    release_cycle = sys.cycle + 1;
    reset_model();

    // Ready rises in the first clock after the release
    @(posedge clk);
    #1;
    if (!(axil.awready && axil.wready && axil.arready))
      mnr_tb_log::error("reset", "ready not high after the release");
    @(posedge clk);
    axil.awvalid <= 1'b0;
    axil.wvalid  <= 1'b0;
    axil.arvalid <= 1'b0;
    axil.bready  <= 1'b1;
    axil.rready  <= 1'b1;
    @(posedge clk);
    if (!axil.bvalid || axil.bresp != Okay)
      mnr_tb_log::error("reset", "no write response after the release");
    if (!axil.rvalid || axil.rdata != 32'd127) mnr_tb_log::error("reset", "read after the release");
    @(posedge clk);
    axil.bready <= 1'b0;
    axil.rready <= 1'b0;
    master.write_open = 0;
    master.write_lock.put();
    master.read_lock.put();
    model[12'h064] = 32'h1234;
    check(12'h064, "first-cycle write");
    mnr_tb_log::info(TestName, $sformatf("reset released in clock %0d", release_cycle));
  endtask

  // Concurrent reader of constant registers during random traffic
  task automatic background_reads(int count);
    logic [31:0] data;
    for (int trial = 0; trial < count; trial++) begin
      read(12'h000, data);
      if (data !== IdValue) mnr_tb_log::error("bus", "ID during traffic");
    end
  endtask

  // Clock count, watchdog and run
  always @(posedge clk) mnr_tb_log::cycle = sys.cycle;

  initial begin
    mnr_tb_log::test_name = TestName;
    wait (sys.cycle >= WatchdogCycles);
    mnr_tb_log::fail("watchdog expired");
  end

  initial begin
    master = new(axil, sys);
    master.idle();
    build_map();
    reset_model();

    // Make a falling edge, because the reset is asynchronous
    sys.rst_n = 1'b1;
    #1;
    sys.rst_n = 1'b0;
    repeat (5) @(posedge clk);
    sys.rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    phase_reset_values();
    fork
      phase_round_trips();
      background_reads(40);
    join
    phase_read_only();
    phase_unmapped();
    phase_interrupts();
    phase_counters();
    phase_key();
    phase_results();
    phase_round();
    phase_commands();
    phase_time();
    phase_reset_during_access();
    phase_first_cycle();
    check_all("final");
    mnr_tb_log::finish();
  end

endmodule
