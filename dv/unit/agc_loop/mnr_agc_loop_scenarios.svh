// AGC loop scenarios

  localparam int ConvergeWindows = 12;
  localparam int HuntingSteps = 2;

  int seed = 1;

  function automatic int window_clocks();
    return 1 << cfg.agc_window;
  endfunction

  task automatic wait_clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_windows(int count);
    wait_clocks(count * window_clocks());
  endtask

  task automatic set_defaults();
    cfg = '0;
    cfg.agc_enable = 1'b1;
    cfg.agc_window = 4'd7;
    cfg.rf_gain = 6'd30;
    cfg.rf_settle = 16'd64;
    cfg.bus_timeout = 16'd4096;
    cfg.dc_shift = 4'd10;
    cfg.blank_hold = 8'd8;
    cfg.code_len = 7'd127;
    agc_low = 16'd1024;
    agc_high = 16'd4096;
    agc_clip_level = 8'd8;
    agc_clip_run = 4'd4;
    channel_db = 0.0;
    settle_garbage = 0;
    radio_stall = 0;
    ready_delay_min = 0;
    ready_delay_max = 6;
  endtask

  // Open a receive the way the sequencer does
  task automatic start_receive();
    steps_log.delete();
    windows_used = 0;
    windows_ignored = 0;
    first_in_band = -1;
    step_events = 0;
    forced_events = 0;
    @(posedge clk);
    seq_request <= 1'b1;
    seq_mode <= 2'(ModeReceive);
    @(posedge clk);
    seq_request <= 1'b0;
    enable <= 1'b1;
  endtask

  task automatic end_receive();
    @(posedge clk);
    seq_request <= 1'b1;
    seq_mode <= 2'(ModeOff);
    @(posedge clk);
    seq_request <= 1'b0;
    enable <= 1'b0;
    detect <= 1'b0;
    reacquire <= 1'b0;
    stopped <= 1'b0;
    wait_clocks(40);
  endtask

  task automatic pulse_detect();
    @(posedge clk);
    detect <= 1'b1;
    @(posedge clk);
    detect <= 1'b0;
  endtask

  task automatic pulse_reacquire();
    @(posedge clk);
    reacquire <= 1'b1;
    @(posedge clk);
    reacquire <= 1'b0;
  endtask

  task automatic request_receive_mode();
    @(posedge clk);
    seq_request <= 1'b1;
    seq_mode <= 2'(ModeReceive);
    @(posedge clk);
    seq_request <= 1'b0;
  endtask

  function automatic int reversals(longint after_clock);
    int count = 0;
    int last_direction = 0;
    foreach (steps_log[index]) begin
      int direction;
      if (steps_log[index].clock < after_clock) continue;
      direction = steps_log[index].gain_after > steps_log[index].gain_before ? 1 : -1;
      if (last_direction != 0 && direction != last_direction) count++;
      last_direction = direction;
    end
    return count;
  endfunction

  function automatic int steps_after(longint after_clock);
    int count = 0;
    foreach (steps_log[index]) if (steps_log[index].clock >= after_clock) count++;
    return count;
  endfunction

  // Window count from enable to the first window found in band
  function automatic int converge_windows();
    if (first_in_band < 0) return 1 << 30;
    return int'((first_in_band - m_enable_clock - longint'(StatsLatency + DecideDelay)) /
                longint'(window_clocks())) + 1;
  endfunction

  function automatic void expect_in_band(string scenario);
    if (last_over || last_under || last_clipped)
      mnr_tb_log::error(scenario, $sformatf("last window out of band (over %0b under %0b clip %0b)",
                                            last_over, last_under, last_clipped));
  endfunction

  function automatic void report_steps(string scenario);
    string line = "";
    foreach (steps_log[index])
      line = {line, $sformatf(" %0d->%0d%s", steps_log[index].gain_before,
                              steps_log[index].gain_after, steps_log[index].forced ? "F" : "")};
    mnr_tb_log::info(scenario, $sformatf("steps:%s, windows used %0d, ignored %0d", line,
                                         windows_used, windows_ignored));
  endfunction

  // Convergence from one start gain
  task automatic converge(string scenario, int start_gain, bit expect_down);
    set_defaults();
    cfg.rf_gain = 6'(start_gain);
    start_receive();
    wait_windows(60);
    report_steps(scenario);
    if (steps_log.size() == 0) mnr_tb_log::error(scenario, "no step");
    foreach (steps_log[index]) begin
      if ((steps_log[index].gain_after < steps_log[index].gain_before) != expect_down)
        mnr_tb_log::error(scenario, "step in the wrong direction");
    end
    if (converge_windows() > ConvergeWindows)
      mnr_tb_log::error(scenario, $sformatf("first window in band is %0d, limit %0d",
                                            converge_windows(), ConvergeWindows));
    if (reversals(0) != 0) mnr_tb_log::error(scenario, "gain hunts");
    if (steps_after(first_in_band) > HuntingSteps)
      mnr_tb_log::error(scenario, $sformatf("%0d steps after reaching the band",
                                            steps_after(first_in_band)));
    mnr_tb_log::info(scenario, $sformatf("in band from window %0d, gain %0d", converge_windows(),
                                         agc_gain));
    expect_in_band(scenario);
    end_receive();
  endtask

  // Level close to a threshold for a long run
  task automatic hysteresis(string scenario, real level_db);
    set_defaults();
    channel_db = level_db;
    start_receive();
    wait_windows(250);
    report_steps(scenario);
    if (reversals(0) != 0) mnr_tb_log::error(scenario, "gain hunts");
    if (steps_log.size() > HuntingSteps)
      mnr_tb_log::error(scenario, $sformatf("%0d steps at a steady level", steps_log.size()));
    end_receive();
  endtask

  task automatic freeze();
    longint freeze_clock, release_clock;
    set_defaults();
    cfg.rf_gain = 6'd45;
    start_receive();
    wait_windows(30);
    if (converge_windows() > ConvergeWindows)
      mnr_tb_log::error("freeze", "band not reached before the freeze");
    pulse_detect();
    freeze_clock = longint'(cycle);
    channel_db = -12.0;
    wait_windows(40);
    if (steps_after(freeze_clock) != 0) mnr_tb_log::error("freeze", "step while frozen");
    pulse_reacquire();
    release_clock = longint'(cycle);
    wait_windows(20);
    report_steps("freeze");
    if (steps_after(release_clock) == 0) mnr_tb_log::error("freeze", "no step after the release");
    foreach (steps_log[index]) if (steps_log[index].forced)
      mnr_tb_log::error("freeze", "forced step without clipping");
    expect_in_band("freeze");
    end_receive();
  endtask

  task automatic forced();
    longint boost_clock;
    int forced_before;
    set_defaults();
    start_receive();
    wait_windows(20);
    pulse_detect();
    wait_windows(10);
    if (steps_log.size() != 0) mnr_tb_log::error("forced", "step before the boost");

    // Sustained clipping
    channel_db = 15.0;
    boost_clock = longint'(cycle);
    wait_windows(int'(agc_clip_run) + 3);
    if (forced_events == 0) mnr_tb_log::error("forced", "no forced step under clipping");
    if (agc_unverified) mnr_tb_log::error("forced", "unverified before the estimate stopped");
    wait_windows(40);
    report_steps("forced");
    foreach (steps_log[index]) begin
      if (!steps_log[index].forced || steps_log[index].gain_after > steps_log[index].gain_before)
        mnr_tb_log::error("forced", "step after the freeze that is not a forced step down");
    end
    if (forced_events != steps_log.size())
      mnr_tb_log::error("forced", $sformatf("%0d forced events for %0d steps", forced_events,
                                            steps_log.size()));

    // Forced step after the estimate stopped
    @(posedge clk);
    stopped <= 1'b1;
    forced_before = forced_events;
    channel_db = 25.0;
    wait_windows(int'(agc_clip_run) + 4);
    if (forced_events == forced_before) mnr_tb_log::error("forced", "no second forced step");
    if (!agc_unverified) mnr_tb_log::error("forced", "forced step after the stop not reported");
    mnr_tb_log::info("forced", $sformatf("%0d forced steps, unverified %0b", forced_events,
                                         agc_unverified));
    end_receive();
    if (!agc_unverified) mnr_tb_log::error("forced", "unverified cleared before the next enable");
    start_receive();
    wait_clocks(3);
    if (agc_unverified) mnr_tb_log::error("forced", "unverified kept across enable");
    end_receive();

    // Return to acquisition with the mark set
    set_defaults();
    start_receive();
    wait_windows(20);
    pulse_detect();
    @(posedge clk);
    stopped <= 1'b1;
    channel_db = 25.0;
    wait_windows(int'(agc_clip_run) + 4);
    if (!agc_unverified) mnr_tb_log::error("forced", "no mark before the return");
    @(posedge clk);
    reacquire <= 1'b1;
    @(posedge clk);
    reacquire <= 1'b0;
    stopped <= 1'b0;
    channel_db = 0.0;
    wait_clocks(2);
    if (agc_unverified) mnr_tb_log::error("forced", "unverified kept across the return");
    wait_windows(20);
    if (agc_unverified) mnr_tb_log::error("forced", "unverified set again after the return");
    mnr_tb_log::info("forced", "mark cleared by the return to acquisition");
    end_receive();
  endtask

  task automatic disabled();
    set_defaults();
    cfg.agc_enable = 1'b0;
    cfg.rf_gain = 6'd60;
    start_receive();
    wait_windows(20);
    pulse_detect();
    wait_windows(20);
    report_steps("disabled");
    if (step_events != 0 || steps_log.size() != 0) mnr_tb_log::error("disabled", "step requested");
    if (agc_gain != 6'd60) mnr_tb_log::error("disabled", "gain moved");
    end_receive();
  endtask

  task automatic settle_overlap();
    set_defaults();
    cfg.rf_settle = 16'd300;
    cfg.rf_gain = 6'd55;
    settle_garbage = 1;
    start_receive();
    wait_windows(60);
    report_steps("settle_long");
    if (windows_ignored < 2 * steps_log.size())
      mnr_tb_log::error("settle_long", "too few windows ignored around the steps");
    expect_in_band("settle_long");

    end_receive();

    // No settle marking, slow port
    set_defaults();
    cfg.rf_settle = 16'd0;
    cfg.rf_gain = 6'd55;
    ready_delay_min = 40;
    ready_delay_max = 200;
    start_receive();
    wait_windows(60);
    report_steps("settle_none");
    expect_in_band("settle_none");
    end_receive();
  endtask

  // Port that holds a step request past the settle wait bound
  task automatic stalled_port();
    int requests = 0;
    set_defaults();
    cfg.agc_window = 4'd6;
    cfg.bus_timeout = 16'd40;
    cfg.rf_gain = 6'd60;
    start_receive();
    wait (agc_request);
    @(posedge clk);
    radio_stall = 1;
    mnr_tb_log::info("stalled", "port stalled after the first step request");
    repeat (3 * settle_bound()) begin
      @(posedge clk);
      if (agc_request) requests++;
    end
    if (requests != 0) mnr_tb_log::error("stalled", "second request while the first waits");
    radio_stall = 0;
    wait_windows(60);
    report_steps("stalled");
    if (steps_log.size() < 2) mnr_tb_log::error("stalled", "loop did not resume after the stall");
    end_receive();
  endtask

  task automatic restart();
    set_defaults();
    cfg.rf_gain = 6'd60;
    start_receive();
    wait_windows(40);
    report_steps("restart");
    end_receive();
    cfg.rf_gain = 6'd20;
    start_receive();
    wait_clocks(2);
    if (agc_gain != 6'd20) mnr_tb_log::error("restart", "gain not reloaded from RF_GAIN");
    wait_windows(40);
    report_steps("restart");
    if (steps_log.size() == 0 || steps_log[0].gain_before != 20 || steps_log[0].gain_after <= 20)
      mnr_tb_log::error("restart", "first step does not start from RF_GAIN");
    end_receive();
  endtask

  task automatic reset_in_traffic();
    set_defaults();
    cfg.rf_gain = 6'd60;
    start_receive();
    wait_clocks(3 * window_clocks() + $urandom_range(window_clocks()));
    @(posedge clk);
    rst_n <= 1'b0;
    enable <= 1'b0;
    repeat (4) begin
      @(posedge clk);
      if (agc_request || agc_step || rf_valid)
        mnr_tb_log::error("reset", "request or step during reset");
    end
    rst_n <= 1'b1;
    wait_clocks(10);
    mnr_tb_log::info("reset", "released, starting a new receive");
    converge("reset", 60, 1);
  endtask

  task automatic random_receives(int count);
    int window_logs[6] = '{0, 1, 2, 4, 6, 8};
    int settles[5] = '{0, 1, 16, 64, 300};
    for (int index = 0; index < count; index++) begin
      int span;
      set_defaults();
      cfg.agc_window = 4'(window_logs[$urandom_range(5)]);
      cfg.rf_settle = 16'(settles[$urandom_range(4)]);
      cfg.rf_gain = 6'($urandom_range(GainMax));
      cfg.agc_enable = $urandom_range(9) != 0;
      agc_low = 16'($urandom_range(3000, 100));
      agc_high = 16'(int'(agc_low) * $urandom_range(8, 1) + $urandom_range(200));
      agc_clip_level = 8'($urandom_range(40));
      agc_clip_run = 4'($urandom_range(6));
      settle_garbage = $urandom_range(1);
      ready_delay_max = $urandom_range(20);
      channel_db = real'($urandom_range(30)) - 15.0;
      mnr_tb_log::info("random", $sformatf(
                       "receive %0d: W %0d settle %0d gain %0d enable %0b levels %0d..%0d clip %0d x%0d",
                       index, cfg.agc_window, cfg.rf_settle, cfg.rf_gain, cfg.agc_enable, agc_low,
                       agc_high, agc_clip_level, agc_clip_run));
      start_receive();
      span = cfg.agc_window < 4 ? 4000 : 60 * window_clocks();
      for (int part = 0; part < 6; part++) begin
        wait_clocks(span / 6);
        case ($urandom_range(5))
          0: pulse_detect();
          1: pulse_reacquire();
          2: stopped <= $urandom_range(1);
          3: channel_db = real'($urandom_range(40)) - 15.0;
          4: request_receive_mode();
          default: ;
        endcase
      end
      report_steps("random");
      end_receive();
    end
  endtask

  initial begin
    mnr_tb_log::test_name = TestName;
    mnr_tb_log::watchdog_limit = WatchdogCycles;
    if ($value$plusargs("seed=%d", seed)) mnr_tb_log::info("tb", $sformatf("seed %0d", seed));
    void'($urandom(seed));
    set_defaults();

    // Drop the reset before the first edge so that it acts asynchronously
    #1 rst_n = 1'b0;
    wait_clocks(5);
    rst_n <= 1'b1;
    wait_clocks(5);

    mnr_tb_log::info("tb", "convergence from a high start gain");
    converge("converge_high", 60, 1);
    mnr_tb_log::info("tb", "convergence from a low start gain");
    converge("converge_low", 0, 0);
    mnr_tb_log::info("tb", "hysteresis near the high and the low threshold");
    hysteresis("hysteresis_high", 2.5);
    hysteresis("hysteresis_low", -2.5);
    mnr_tb_log::info("tb", "freeze and release");
    freeze();
    mnr_tb_log::info("tb", "forced steps under sustained clipping");
    forced();
    mnr_tb_log::info("tb", "AGC disabled");
    disabled();
    mnr_tb_log::info("tb", "windows overlapping a settle");
    settle_overlap();
    mnr_tb_log::info("tb", "stalled RF port");
    stalled_port();
    mnr_tb_log::info("tb", "restart at enable");
    restart();
    mnr_tb_log::info("tb", "reset in mid-traffic");
    reset_in_traffic();
    mnr_tb_log::info("tb", "random receives");
    random_receives(120);
    mnr_tb_log::finish();
  end
