// Reset tests

class mnr_test_reset_first_access extends mnr_tb_test;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    for (int start = 0; start < 5; start++) begin
      logic [31:0] id;
      logic [31:0] depth;
      logic [1:0] read_resp;
      logic [1:0] write_resp;
      mnr_tb_axil_status_e read_status;
      mnr_tb_axil_status_e write_status;
      logic [31:0] value = 32'($urandom_range(16, 4096));

      // Change a register, then reset
      env.write(REG_PRE_SYMBOLS, 32'd99);
      env.reset($urandom_range(1, 6));
      info($sformatf("access %0d clocks after the release", start));
      repeat (start) @(posedge env.sys.clk);

      // Read and write together from the chosen clock
      fork
        env.host.read(REG_ID, id, read_resp, read_status, 1);
        env.host.write(REG_PRE_SYMBOLS, value, 4'hF, write_resp, write_status, 1);
      join
      if (read_status != AXIL_DONE || read_resp != 2'b00 || id != 32'h4D4E_5255)
        error($sformatf("first read: %s, response %0d, ID 0x%08h", read_status.name(), read_resp, id
              ));
      if (write_status != AXIL_DONE || write_resp != 2'b00)
        error($sformatf("first write: %s, response %0d", write_status.name(), write_resp));
      if (env.host.read_cycle < env.zero_cycle || env.host.write_cycle < env.zero_cycle)
        error("an access completed before the synchronized release");
      env.read(REG_PRE_SYMBOLS, depth);
      if (depth != (value & 32'h1FFF))
        error($sformatf("PRE_SYMBOLS reads %0d after writing %0d", depth, value));
    end
  endtask
endclass

class mnr_test_reset_axil extends mnr_tb_test;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    for (int round = 0; round < 12; round++) begin
      logic [31:0] data;
      logic [1:0] resp;
      mnr_tb_axil_status_e status;
      int delay = $urandom_range(0, 4);

      env.write(REG_RX_WINDOW, 32'd77);
      env.host.max_valid_delay = 3;
      env.host.ready_percent   = 30;

      // Reset inside a write or a read
      info($sformatf(
           "round %0d: reset %0d clocks into a %s", round, delay, (round % 2) ? "read" : "write"));
      fork
        begin
          if (round % 2) env.host.read(REG_RX_WINDOW, data, resp, status);
          else env.host.write(REG_RX_WINDOW, 32'd55, 4'hF, resp, status);
        end
        begin
          repeat (delay) @(posedge env.sys.clk);
          env.reset($urandom_range(1, 4));
        end
      join

      // Access cleanly afterwards
      env.host.ready_percent = 70;
      env.expect_reg(REG_RX_WINDOW, 32'd1024, "RX_WINDOW after reset");
      env.write(REG_RX_WINDOW, 32'd300);
      env.expect_reg(REG_RX_WINDOW, 32'd300, "RX_WINDOW after a clean write");
      env.expect_reg(REG_ID, 32'h4D4E_5255, "ID after reset");
    end
  endtask
endclass

class mnr_test_reset_tx extends mnr_tb_test;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    mnr_model_pkg::mnr_model_frame frame;
    longint unsigned effect;
    longint error_units;

    for (int round = 0; round < 3; round++) begin
      // Reset in the middle of a frame
      frame = make_frame(31, 16, 2);
      env.load_frame(frame, 64'h1000);
      env.command(1 << CMD_TX_START, effect);
      env.wait_clocks($urandom_range(100, 12000));
      info($sformatf("round %0d: reset in mid-frame, DAC enable %0b", round, env.dac.vif.dac_enable
           ));
      env.reset($urandom_range(1, 5));
      env.wait_clocks(4);
      env.expect_reg(REG_TX_TS_LO, 32'h0, "TX_TS_LO after reset");
      env.expect_reg(REG_STATUS, 32'h0, "STATUS after reset");

      // Send a clean frame
      frame = make_frame(31, 16, 3);
      env.load_frame(frame, 64'h2000);
      env.calibrate_time(error_units);
      env.command(1 << CMD_TX_START, effect);
      transmit(frame, effect, $sformatf("frame after reset %0d", round));
    end
  endtask
endclass

class mnr_test_reset_dma extends mnr_tb_test;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    mnr_model_pkg::mnr_model_frame frame;
    longint unsigned effect;
    longint unsigned limit;
    longint error_units;

    for (int round = 0; round < 3; round++) begin
      // Slow the memory to keep the burst open
      env.memory.configure_backpressure(20, 20, 5, 40);
      frame = make_frame(31, 16, 200);
      env.load_frame(frame, 64'h3000);
      env.command(1 << CMD_TX_START, effect);
      limit = env.sys.cycle + 20000;
      while (env.sys.cycle < limit && !(env.memory.r_queue.size() > 0 &&
                                       (round == 0 || env.memory.read_beats > 0)))
      @(posedge env.sys.clk);
      if (env.sys.cycle >= limit) begin
        error("no payload read burst seen");
        return;
      end
      env.wait_clocks($urandom_range(0, 6));
      info($sformatf(
           "round %0d: reset with %0d read bursts open, %0d beats so far",
           round,
           env.memory.r_queue.size(),
           env.memory.read_beats
           ));
      env.reset($urandom_range(1, 5));

      // Send a clean frame with payload
      env.memory.configure_backpressure(70, 70, 1, 10);
      frame = make_frame(31, 16, 9);
      env.load_frame(frame, 64'h4008);
      env.calibrate_time(error_units);
      env.command(1 << CMD_TX_START, effect);
      transmit(frame, effect, $sformatf("frame after DMA reset %0d", round));
    end
  endtask
endclass

class mnr_test_reset_first_frame extends mnr_tb_test;
  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  // The registers hold their reset values after the release, so the frame has an all-zero code
  // of 127 elements, 64 symbols and an empty header and payload
  function mnr_model_pkg::mnr_model_frame reset_frame();
    mnr_model_pkg::mnr_model_frame frame = make_frame(127, 64, 0);
    frame.cfg.tx_header = '0;
    foreach (frame.code[k]) frame.code[k] = 0;
    return frame;
  endfunction

  virtual task run();
    for (int round = 0; round < 3; round++) begin
      mnr_model_pkg::mnr_model_frame frame = make_frame(31, 16, 2);
      longint unsigned effect;

      // Reset in the middle of a frame
      env.load_frame(frame, 64'h1000);
      env.command(1 << CMD_TX_START, effect);
      env.wait_clocks($urandom_range(100, 12000));
      info($sformatf("round %0d: reset in mid-frame, DAC enable %0b", round, env.dac.vif.dac_enable
           ));
      env.reset($urandom_range(1, 5));

      // Start a frame with the first access after the release
      env.dac.clear();
      env.command(1 << CMD_TX_START, effect);
      info($sformatf(
           "round %0d: TX_START takes effect %0d clocks after the reset release",
           round,
           effect - env.release_cycle
           ));
      if (effect - env.zero_cycle > 2)
        error($sformatf(
              "round %0d: the first write took effect %0d clocks after the synchronized release",
              round,
              effect - env.zero_cycle
              ));
      transmit(reset_frame(), effect, $sformatf("first frame after reset %0d", round));
    end
  endtask
endclass
