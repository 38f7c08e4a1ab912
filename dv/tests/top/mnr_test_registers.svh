// Register tests

class mnr_test_reg_reset extends mnr_tb_test;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // Check every mapped register against its reset value
  task automatic check_reset_values(string what);
    foreach (env.regs.registers[index]) begin
      mnr_tb_register entry = env.regs.registers[index];
      logic [31:0] data;
      if (entry.offset == REG_TIME_LO) continue;
      env.read(entry.offset, data);
      if (data !== entry.reset_value)
        error($sformatf(
              "%s: %s reads 0x%08h, reset value 0x%08h", what, entry.name, data, entry.reset_value
              ));
    end
  endtask

  virtual task run();
    logic [1:0] resp;
    mnr_tb_axil_status_e status;
    logic [31:0] data;
    int unmapped = 0;

    // Read the reset values
    info("reading every register after reset");
    check_reset_values("after reset");

    // Write read-only registers
    info("writing read-only registers");
    foreach (env.regs.registers[index]) begin
      mnr_tb_register entry = env.regs.registers[index];
      if (entry.access != ACCESS_RO && entry.access != ACCESS_VOLATILE) continue;
      env.host.write(entry.offset, $urandom(), 4'hF, resp, status);
      if (status != AXIL_DONE || resp != 2'b00)
        error($sformatf("write to %s ended %s with response %0d", entry.name, status.name(), resp));
    end

    // Write and read write-only registers
    info("writing write-only registers");
    foreach (env.regs.registers[index]) begin
      mnr_tb_register entry = env.regs.registers[index];
      if (entry.access != ACCESS_WO) continue;
      env.write(entry.offset, $urandom() | 32'h1);
      env.expect_reg(entry.offset, 32'h0, "write-only");
    end
    env.expect_reg(REG_CMD, 32'h0, "command register");

    // Probe unmapped addresses
    info("probing unmapped addresses");
    for (int offset = 0; offset < 4096; offset += 4) begin
      if (env.regs.mapped(12'(offset))) continue;
      unmapped++;
      env.host.read(12'(offset), data, resp, status);
      if (status != AXIL_DONE || resp != 2'b10 || data != 0)
        error($sformatf(
              "read of unmapped 0x%03h: %s, response %0d, data 0x%08h",
              offset,
              status.name(),
              resp,
              data
              ));
      env.host.write(12'(offset), $urandom(), 4'hF, resp, status);
      if (status != AXIL_DONE || resp != 2'b10)
        error($sformatf("write to unmapped 0x%03h: %s, response %0d", offset, status.name(), resp));
    end
    info($sformatf("%0d unmapped addresses probed", unmapped));

    // Check nothing moved
    check_reset_values("after the read-only and unmapped writes");
  endtask
endclass

class mnr_test_reg_access extends mnr_tb_test;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    logic [31:0] expected[logic [11:0]];
    mnr_tb_register writable[$];
    int operations = 400;

    void'($value$plusargs("operations=%d", operations));
    foreach (env.regs.registers[index])
      if (env.regs.registers[index].access == ACCESS_RW) begin
        writable.push_back(env.regs.registers[index]);
        expected[env.regs.registers[index].offset] = env.regs.registers[index].reset_value;
      end

    // Mix random writes and reads
    info($sformatf("%0d random accesses over %0d registers", operations, writable.size()));
    env.host.max_valid_delay = 4;
    env.host.ready_percent   = 50;
    for (int step = 0; step < operations; step++) begin
      mnr_tb_register entry = writable[$urandom_range(0, writable.size()-1)];
      if ($urandom_range(0, 1)) begin
        logic [31:0] data = $urandom();
        logic [ 3:0] strb = 4'($urandom_range(0, 15));
        for (int b = 0; b < 4; b++)
        if (strb[b]) expected[entry.offset][8*b+:8] = data[8*b+:8] & entry.mask[8*b+:8];
        env.write(entry.offset, data, strb);
      end else begin
        env.expect_reg(entry.offset, expected[entry.offset], entry.name);
      end
      if (step % 100 == 99) info($sformatf("%0d accesses done", step + 1));
    end

    // Read everything back
    foreach (writable[index])
      env.expect_reg(writable[index].offset, expected[writable[index].offset], "final sweep");
  endtask
endclass

class mnr_test_reg_side_effects extends mnr_tb_test;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] value;
    logic [31:0] base;
    logic [31:0] start_counts[NUM_COUNTERS];
    int increments[NUM_COUNTERS];
    longint unsigned first_cycle;
    longint unsigned effect;
    longint error_units;

    // Check the time base
    info("reading the time base");
    env.read(REG_TIME_LO, low, 1);
    first_cycle = env.host.read_cycle;
    if (low != env.time_at(first_cycle) [31:0])
      error($sformatf(
            "TIME_LO 0x%08h in clock %0d, expected 0x%08h (zero %0d clocks after release)",
            low,
            first_cycle,
            env.time_at(
                first_cycle
            ) [31:0],
            3
            ));
    env.expect_reg(REG_TIME_HI, 32'h0, "TIME_HI");
    env.wait_clocks($urandom_range(10, 500));
    env.calibrate_time(error_units);
    if (error_units != 0) error($sformatf("time base off by %0d units", error_units));

    // Commit a key
    info("committing a key");
    base = $urandom();
    env.write(REG_COUNTER_BASE, base);
    for (int word = 0; word < 4; word++) env.write(REG_KEY0 + 12'(4 * word), $urandom());
    for (int word = 0; word < 3; word++) env.write(REG_NONCE0 + 12'(4 * word), $urandom());
    env.expect_reg(REG_COUNTER, 32'h0, "COUNTER before the commit");
    env.command(1 << CMD_KEY_COMMIT, effect);
    env.expect_reg(REG_COUNTER, base, "COUNTER after the commit");
    env.expect_reg(REG_KEY0, 32'h0, "KEY0");
    env.expect_reg(REG_NONCE0, 32'h0, "NONCE0");

    // Refuse commands with a sequence of no whole blocks
    info("refused commands");
    env.read_counters(start_counts);
    env.write(REG_STS_PULSES, 32'd100);
    env.command(1 << CMD_TX_START, effect);
    env.command(1 << CMD_RX_START, effect);
    env.write(REG_STS_PULSES, 32'd0);
    increments = '{default: 0};
    increments[CNT_CONFIG_ERROR] = 2;
    env.expect_counters(start_counts, increments,
                        "TX_START and RX_START with STS_PULSES not a multiple of 128");
    env.expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR, "IRQ_STATUS after refused commands");
    env.expect_reg(REG_STATUS, 32'h0, "STATUS after refused commands");
    if (env.host.vif.irq !== 1'b0) error("interrupt high with IRQ_ENABLE clear");

    // Follow the interrupt level
    info("interrupt level and write-one-to-clear");
    env.write(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);
    env.wait_clocks(2);
    if (env.host.vif.irq !== 1'b1) error("interrupt low with ERROR set and enabled");
    env.write(REG_IRQ_STATUS, ~(32'h1 << IRQ_ERROR));
    env.expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR, "IRQ_STATUS after writing zero to ERROR");
    env.write(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR);
    env.expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing ERROR");
    env.wait_clocks(2);
    if (env.host.vif.irq !== 1'b0) error("interrupt high after ERROR was cleared");
    env.write(REG_IRQ_ENABLE, 32'h0);

    // Abort while idle
    info("abort while idle");
    env.read_counters(start_counts);
    env.command(1 << CMD_ABORT, effect);
    env.wait_clocks(70);
    increments = '{default: 0};
    env.expect_counters(start_counts, increments, "ABORT while idle");
    env.expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after ABORT while idle");

    // Clear the counters
    info("counter clear");
    env.command(1 << CMD_COUNTER_CLEAR, effect);
    start_counts = '{default: 0};
    env.expect_counters(start_counts, increments, "after COUNTER_CLEAR");

    // Check the TIME_HI capture
    env.read(REG_TIME_LO, low);
    env.read(REG_TIME_HI, high);
    env.read(REG_TIME_HI, value);
    if (high != value || high[31:8] != 0) error("TIME_HI changed between two reads");
  endtask
endclass
