// Figures testbench classes

package mnr_figures_pkg;
  import mnr_pkg::*;
  import mnr_tb_pkg::*;

  localparam int REFERENCE_GAIN = 32;
  localparam int ANALOG_BITS = 24;
  localparam int ANALOG_WORD_BITS = NUM_ANTENNAS * NUM_LANES * 2 * ANALOG_BITS;
  localparam int GAIN_STEPS = 1 << RF_GAIN_WIDTH;

  // Radio ahead of the ADC: applies the requested gain, then rounds and clips to 8 bits
  class mnr_figures_radio;
    virtual mnr_tb_radio_if vif;
    virtual mnr_tb_sys_if sys;

    int file;
    real scale = 256.0;
    real factor[GAIN_STEPS];
    int gain = REFERENCE_GAIN;
    int clipped = 0;
    bit streaming;
    bit done;
    longint unsigned first_cycle;
    longint unsigned lines;

    function new(virtual mnr_tb_radio_if vif, virtual mnr_tb_sys_if sys);
      this.vif = vif;
      this.sys = sys;
      for (int index = 0; index < GAIN_STEPS; index++)
        factor[index] = 10.0 ** (real'(index - REFERENCE_GAIN) / 20.0);
    endfunction

    // Open the file past its header line, which the caller gets back
    function bit open(string path, output string header);
      file = $fopen(path, "r");
      if (file == 0) return 0;
      if ($fgets(header, file) == 0 || header.substr(0, 11) != "# mnr_analog") return 0;
      return 1;
    endfunction

    function logic signed [7:0] convert(logic signed [ANALOG_BITS-1:0] value);
      real level = real'(value) / scale * factor[gain];
      longint rounded = longint'($floor(level + 0.5));
      if (rounded > 127 || rounded < -128) clipped++;
      if (rounded > 127) return 8'sd127;
      if (rounded < -128) return -8'sd128;
      return 8'(rounded);
    endfunction

    // Drive the next clock, with the gain of a receive request from the clock after its handshake
    task automatic run();
      vif.adc_sample <= '0;
      forever begin
        logic [ANALOG_WORD_BITS-1:0] word;
        mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] next;
        @(posedge vif.clk);
        if (vif.rst_n && vif.rf_valid && vif.rf_ready && vif.rf_mode == 2'd1)
          gain = int'(vif.rf_gain);
        next = '0;
        if (streaming && !done) begin
          if ($fscanf(file, "%h", word) == 1) begin
            for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
              for (int lane = 0; lane < NUM_LANES; lane++) begin
                int base = 2 * ANALOG_BITS * (NUM_LANES * antenna + lane);
                next[antenna][lane].i = convert(word[base+ANALOG_BITS+:ANALOG_BITS]);
                next[antenna][lane].q = convert(word[base+:ANALOG_BITS]);
              end
            end
            if (lines == 0) first_cycle = sys.cycle + 1;
            lines++;
          end else begin
            done = 1;
            $fclose(file);
          end
        end
        vif.adc_sample <= next;
      end
    endtask
  endclass

  // One figures run: settings, receive, polling and the result line
  class mnr_figures_run;
    localparam int START_DELAY_CLOCKS = 24;
    localparam int RESULT_COUNT = 18;
    localparam int REFUSED_CLOCKS = 1000;
    localparam int NOTCH_REGISTERS = NUM_ANTENNAS * NOTCHES_PER_ANTENNA;

    mnr_tb_env env;
    mnr_figures_radio radio;
    virtual mnr_tb_axil_if axil;

    string refused = "";
    longint unsigned start_cycle;
    longint unsigned irq_cycle;

    function new(mnr_tb_env env, mnr_figures_radio radio, virtual mnr_tb_axil_if axil);
      this.env   = env;
      this.radio = radio;
      this.axil  = axil;
    endfunction

    // Register access that notes a refused address instead of failing the run
    task automatic poke(logic [11:0] address, logic [31:0] data);
      logic [1:0] response;
      mnr_tb_axil_status_e status;
      env.host.write(address, data, 4'hF, response, status, 1);
      if (status != AXIL_DONE || response != 2'b00)
        refused = {refused, $sformatf(",w%03h", address)};
    endtask

    task automatic peek(logic [11:0] address, output logic [31:0] data);
      logic [1:0] response;
      mnr_tb_axil_status_e status;
      env.host.read(address, data, response, status, 1);
      if (status != AXIL_DONE || response != 2'b00) begin
        refused = {refused, $sformatf(",r%03h", address)};
        data = '0;
      end
    endtask

    // Write the settings file, one "address value" pair in hex a line
    task automatic apply_settings(string path);
      int file = $fopen(path, "r");
      int address;
      int value;
      int count = 0;
      if (file == 0) mnr_tb_log::fail($sformatf("cannot open settings %s", path));
      while ($fscanf(
          file, "%h %h", address, value
      ) == 2) begin
        poke(12'(address), 32'(value));
        count++;
      end
      $fclose(file);
      mnr_tb_log::info("figures", $sformatf("%0d settings written from %s", count, path));
    endtask

    // Note the first interrupt after the receive start
    task automatic watch_irq();
      forever begin
        @(posedge env.sys.clk);
        if (start_cycle != 0 && irq_cycle == 0 && axil.irq) irq_cycle = env.sys.cycle;
      end
    endtask

    task automatic main();
      string stimulus;
      string settings;
      string header;
      int restart = 0;
      longint error_units;
      longint unsigned effect;
      longint unsigned detect_cycle = 0;
      longint unsigned preamble_cycles = 0;
      longint unsigned search_first = 0;
      longint unsigned search_last = 0;
      bit searching = 0;
      string search_spans = "";
      string rf_log = "";
      longint unsigned last_poll = 0;
      longint unsigned ts_cycle = 0;
      longint unsigned ts_valid_cycle = 0;
      logic [31:0] value;
      logic [31:0] rx_status = '0;
      logic [31:0] ts_low = '0;
      logic [31:0] ts_high = '0;
      logic [31:0] results[RESULT_COUNT];
      logic [3:0] state = SEQ_IDLE;
      logic [3:0] previous_state;
      int detections = 0;
      int starts = 0;
      int receive_requests = 0;
      logic [31:0] notch_status[NOTCH_REGISTERS] = '{default: '0};
      bit busy_seen = 0;
      logic [11:0] result_address[RESULT_COUNT] = '{
          REG_RX_STATUS,
          REG_RX_TS_LO,
          REG_RX_TS_HI,
          REG_RX_HEADER,
          REG_RX_FIRST_PATH,
          REG_RX_PEAK_POWER,
          REG_RX_NOISE_POWER,
          REG_RX_FRAMES,
          REG_RX_ANGLE,
          REG_RX_CARRIER_RATE,
          REG_RX_STS_FIRST_PATH,
          REG_RX_STS_POWER,
          REG_RX_FP_POWER,
          REG_RX_FIT_RESIDUAL,
          REG_RX_TIMING_CORRECTION,
          REG_RX_CLOCK_RATE,
          REG_STATUS,
          REG_IRQ_STATUS
      };
      string result_name[RESULT_COUNT] = '{
          "rx_status",
          "ts_lo",
          "ts_hi",
          "header",
          "first_path",
          "peak",
          "noise",
          "frames",
          "angle",
          "carrier_rate",
          "sts_first_path",
          "sts_power",
          "fp_power",
          "fit_residual",
          "timing_correction",
          "clock_rate",
          "status",
          "irq_status"
      };

      // Read the plusargs and open the stimulus
      if (!$value$plusargs("stimulus=%s", stimulus)) mnr_tb_log::fail("no +stimulus file given");
      if (!$value$plusargs("settings=%s", settings)) mnr_tb_log::fail("no +settings file given");
      void'($value$plusargs("restart=%d", restart));
      if (!radio.open(stimulus, header))
        mnr_tb_log::fail($sformatf("%s is not an analog stimulus", stimulus));

      // Start the shared components, without the ADC driver and DAC monitor of the testbench
      env.host.idle();
      fork
        env.host.run();
        env.memory.run();
        env.rf.run();
        env.track_cycle();
        radio.run();
        watch_irq();
      join_none
      env.reset(8);
      env.wait_clocks(8);
      mnr_tb_log::info("figures", $sformatf("reset released, stimulus %s", stimulus));

      // Program the receiver and tie clocks to the time base
      apply_settings(settings);
      env.calibrate_time(error_units);

      // Start the stimulus, then the receive
      radio.streaming = 1;
      env.wait_clocks(START_DELAY_CLOCKS);
      env.command(1 << CMD_RX_START, effect);
      start_cycle = effect;
      starts++;
      mnr_tb_log::info(
          "figures", $sformatf(
          "receive started in clock %0d, stream from clock %0d", effect, radio.first_cycle));

      // Poll the state, and the timestamp from the detection on
      forever begin
        longint unsigned handshake;
        peek(REG_STATUS, value);
        handshake = env.host.read_cycle;
        previous_state = state;
        state = value[3:0];
        if (previous_state == SEQ_RX_PREAMBLE && !radio.done)
          preamble_cycles += handshake - last_poll;
        last_poll = handshake;
        if (previous_state == SEQ_RX_PREAMBLE && state == SEQ_RX_DELIMITER) begin
          detections++;
          if (detect_cycle == 0) detect_cycle = handshake;
          mnr_tb_log::info("figures", $sformatf("detection %0d", detections));

          // Read the notches while the receive runs, because they restart when it ends
          for (int index = 0; index < NOTCH_REGISTERS; index++) begin
            peek(REG_NOTCH_STATUS0 + 12'(4 * index), value);
            notch_status[index] |= value;
          end
        end
        if (restart == 0 && detections != 0) begin
          peek(REG_RX_STATUS, value);
          if (value[6] && ts_valid_cycle == 0) ts_valid_cycle = env.host.read_cycle;
          rx_status = value;
          peek(REG_RX_TS_LO, value);
          if (value != ts_low) ts_cycle = env.host.read_cycle;
          ts_low = value;
          peek(REG_RX_TS_HI, value);
          if (value != ts_high) ts_cycle = env.host.read_cycle;
          ts_high = value;
        end
        if (state != SEQ_IDLE) busy_seen = 1;

        // Keep each search from the first to the last poll that saw it, so that no clock outside
        // the search and no clock after the stimulus is counted
        if (state == SEQ_RX_PREAMBLE && !radio.done) begin
          if (!searching) search_first = handshake;
          searching   = 1;
          search_last = handshake;
        end else if (searching) begin
          search_spans = {search_spans, $sformatf(",%0d", search_last - search_first)};
          searching = 0;
        end

        // Give up on a receive that never started, as after a refused command
        if (!busy_seen && env.sys.cycle > start_cycle + REFUSED_CLOCKS) begin
          mnr_tb_log::info("figures", "receive never started");
          break;
        end
        if (state == SEQ_IDLE && previous_state != SEQ_IDLE) begin
          mnr_tb_log::info("figures", $sformatf("receive %0d ended", starts));
          if (restart == 0 || radio.done) break;
          env.command(1 << CMD_RX_START, effect);
          starts++;
        end

        // Close the last noise window at the end of the stimulus
        if (restart != 0 && radio.done) begin
          if (state != SEQ_IDLE) env.command(1 << CMD_ABORT, effect);
          break;
        end
      end

      // Close a search cut short by the end of the run
      if (searching) search_spans = {search_spans, $sformatf(",%0d", search_last - search_first)};

      // Report every result in one line
      $write("FIGURE stream_first=%0d stream_time=%0d", radio.first_cycle, env.time_at(
             radio.first_cycle));
      $write(" lines=%0d starts=%0d detections=%0d detect_cycle=%0d preamble_cycles=%0d",
             radio.lines, starts, detections, detect_cycle, preamble_cycles);
      foreach (env.rf.requests[index]) begin
        if (env.rf.requests[index].mode == 2'd1) receive_requests++;
        rf_log = {
          rf_log,
          $sformatf(
              ",%0d:%0d:%0d",
              env.rf.requests[index].cycle,
              env.rf.requests[index].mode,
              env.rf.requests[index].gain
          )
        };
      end
      $write(" ts_cycle=%0d ts_valid_cycle=%0d irq_cycle=%0d rf_requests=%0d gain=%0d clipped=%0d",
             ts_cycle, ts_valid_cycle, irq_cycle, receive_requests, radio.gain, radio.clipped);
      for (int index = 0; index < RESULT_COUNT; index++) begin
        peek(result_address[index], results[index]);
        $write(" %s=%0d", result_name[index], results[index]);
      end
      for (int index = 0; index < NOTCH_REGISTERS; index++)
        $write(" notch%0d=%0d", index, notch_status[index]);
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        peek(REG_COUNTER0 + 12'(4 * counter), value);
        $write(" counter%0d=%0d", counter, value);
      end
      $write(" search_spans=%s", search_spans == "" ? "none" : search_spans.substr(
             1, search_spans.len() - 1));
      $write(" start_cycle=%0d rf_log=%s", start_cycle, rf_log == "" ? "none" : rf_log.substr(
             1, rf_log.len() - 1));
      $write(" refused=%s\n", refused == "" ? "none" : refused.substr(1, refused.len() - 1));
    endtask
  endclass
endpackage
