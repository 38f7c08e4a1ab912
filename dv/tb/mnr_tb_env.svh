// Testbench environment

class mnr_tb_env;
  virtual mnr_tb_sys_if sys;
  mnr_tb_axil_master host;
  mnr_tb_axi_memory #(AXI_ADDR_WIDTH) memory;
  mnr_tb_dac_monitor dac;
  mnr_tb_adc_driver adc;
  mnr_tb_rf_model rf;
  mnr_tb_regmap regs;
  mnr_tb_scoreboard board;

  // Time base bookkeeping, from the last reset release
  longint unsigned release_cycle;
  longint unsigned zero_cycle;
  longint time_adjust;

  function new(virtual mnr_tb_sys_if sys, virtual mnr_tb_axil_if axil,
               virtual mnr_tb_axi_if #(AXI_ADDR_WIDTH) axi, virtual mnr_tb_radio_if radio);
    this.sys = sys;
    host = new(axil, sys);
    memory = new(axi, sys);
    dac = new(radio, sys);
    adc = new(radio, sys, dac);
    adc.env = this;
    rf = new(radio, sys);
    regs = new();
    board = new(this);
  endfunction

  task automatic start();
    host.idle();
    fork
      host.run();
      memory.run();
      dac.run();
      adc.run();
      rf.run();
      track_cycle();
    join_none
  endtask

  task automatic track_cycle();
    forever begin
      @(posedge sys.clk);
      mnr_tb_log::cycle = sys.cycle;
    end
  endtask

  // Pulse rst_n between clock edges
  task automatic reset(int clocks = 4);
    @(negedge sys.clk);
    sys.rst_n = 1'b0;
    mnr_tb_log::info("env", $sformatf("reset asserted for %0d clocks", clocks));
    repeat (clocks) @(negedge sys.clk);
    sys.rst_n = 1'b1;
    release_cycle = sys.cycle;
    zero_cycle = release_cycle + 3;
    time_adjust = 0;
  endtask

  task automatic wait_clocks(longint clocks);
    repeat (clocks) @(posedge sys.clk);
  endtask

  // Time base value in a given clock
  function logic [TIME_WIDTH-1:0] time_at(longint unsigned cycle);
    return TIME_WIDTH'(longint'(UNITS_PER_CLOCK) * (longint'(cycle) - longint'(zero_cycle)) +
                       time_adjust);
  endfunction

  function longint unsigned cycle_at(logic [TIME_WIDTH-1:0] time_value);
    longint offset = longint'(mnr_pkg::time_diff(time_value, time_at(zero_cycle)));
    return longint'(zero_cycle) + offset / UNITS_PER_CLOCK;
  endfunction

  // Register access, failing on a bad response
  task automatic write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                       bit quick = 0);
    logic [1:0] resp;
    mnr_tb_axil_status_e status;
    host.write(addr, data, strb, resp, status, quick);
    if (status == AXIL_TIMEOUT)
      mnr_tb_log::fail($sformatf("register port did not answer a write to 0x%03h", addr));
    if (status != AXIL_DONE)
      mnr_tb_log::error("env", $sformatf("write to 0x%03h ended with %s", addr, status.name()));
    else if (resp != 2'b00)
      mnr_tb_log::error("env", $sformatf("write to 0x%03h got response %0d", addr, resp));
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] data, input bit quick = 0);
    logic [1:0] resp;
    mnr_tb_axil_status_e status;
    host.read(addr, data, resp, status, quick);
    if (status == AXIL_TIMEOUT)
      mnr_tb_log::fail($sformatf("register port did not answer a read of 0x%03h", addr));
    if (status != AXIL_DONE)
      mnr_tb_log::error("env", $sformatf("read of 0x%03h ended with %s", addr, status.name()));
    else if (resp != 2'b00)
      mnr_tb_log::error("env", $sformatf("read of 0x%03h got response %0d", addr, resp));
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] expected, string what,
                            logic [31:0] mask = '1);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== expected)
      mnr_tb_log::error("env", $sformatf(
                        "%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  // Command write with fixed timing, returning the clock it took effect in.
  // A write takes effect at the edge that completes its handshakes, so the
  // command acts in the clock after the handshake clock.
  task automatic command(int bits, output longint unsigned effect_cycle);
    write(REG_CMD, 32'(bits), 4'hF, 1);
    effect_cycle = host.write_cycle + 1;
  endtask

  // Read the time base and line the bookkeeping up with it
  task automatic calibrate_time(output longint error_units);
    logic [31:0] low;
    logic [31:0] high;
    logic [TIME_WIDTH-1:0] value;
    longint unsigned cycle;
    read(REG_TIME_LO, low, 1);
    cycle = host.read_cycle;
    read(REG_TIME_HI, high, 1);
    value = {high[7:0], low};
    error_units = longint'(mnr_pkg::time_diff(value, time_at(cycle)));
    time_adjust += error_units;
  endtask

  task automatic read_counters(output logic [31:0] values[NUM_COUNTERS]);
    for (int counter = 0; counter < NUM_COUNTERS; counter++)
      read(REG_COUNTER0 + 12'(4 * counter), values[counter]);
  endtask

  // Compare counters against a snapshot plus the expected increments
  task automatic expect_counters(logic [31:0] start_counts[NUM_COUNTERS],
                                 int increments[NUM_COUNTERS], string what);
    logic [31:0] end_counts[NUM_COUNTERS];
    read_counters(end_counts);
    for (int counter = 0; counter < NUM_COUNTERS; counter++)
      if (end_counts[counter] != start_counts[counter] + 32'(increments[counter]))
        mnr_tb_log::error("env", $sformatf(
                          "%s: %s went from %0d to %0d, expected +%0d",
                          what,
                          mnr_tb_regmap::counter_name(
                              counter
                          ),
                          start_counts[counter],
                          end_counts[counter],
                          increments[counter]
                          ));
  endtask

  // Poll STATUS until BUSY falls
  task automatic wait_idle(longint timeout, output bit idle, output longint unsigned idle_cycle);
    logic [31:0] status;
    longint unsigned limit = sys.cycle + timeout;
    idle = 0;
    while (sys.cycle < limit) begin
      read(REG_STATUS, status, 1);
      if (!status[4]) begin
        idle = 1;
        idle_cycle = host.read_cycle;
        return;
      end
      wait_clocks(16);
    end
  endtask

  // Poll IRQ_STATUS until one of the given bits is set
  task automatic wait_irq(logic [31:0] bits, longint timeout, output logic [31:0] seen);
    longint unsigned limit = sys.cycle + timeout;
    seen = '0;
    while (sys.cycle < limit) begin
      read(REG_IRQ_STATUS, seen, 1);
      if ((seen & bits) != 0) return;
      wait_clocks(32);
    end
  endtask

  // Load a transmit frame into the registers and the payload memory
  task automatic load_frame(mnr_model_pkg::mnr_model_frame frame, logic [63:0] buffer);
    logic [31:0] words[8];
    words = '{default: '0};
    foreach (frame.code[k]) begin
      logic [1:0] field = (frame.code[k] > 0) ? 2'd1 : (frame.code[k] < 0) ? 2'd3 : 2'd0;
      words[k/16][2*(k%16)+:2] = field;
    end
    for (int word = 0; word < 8; word++) write(REG_CODE0 + 12'(4 * word), words[word]);
    write(REG_CODE_LEN, 32'(frame.cfg.code_len));
    write(REG_PRE_SYMBOLS, 32'(frame.cfg.pre_symbols));
    write(REG_STS_PULSES, 32'(frame.cfg.sts_pulses));
    write(REG_TX_HEADER, 32'(frame.cfg.tx_header));
    write(REG_TX_ANT_DELAY, 32'(frame.cfg.tx_ant_delay));
    write(REG_TX_TIME_LO, frame.cfg.tx_time[31:0]);
    write(REG_TX_TIME_HI, 32'(frame.cfg.tx_time[39:32]));
    write(REG_TX_BUF_ADDR_LO, buffer[31:0]);
    write(REG_TX_BUF_ADDR_HI, buffer[63:32]);
    frame.cfg.tx_buf_addr = buffer;
    foreach (frame.payload[n]) memory.write_byte(buffer + 64'(n), frame.payload[n]);
  endtask

  task automatic set_op_ctrl(logic [31:0] value);
    write(REG_OP_CTRL, value);
  endtask
endclass
