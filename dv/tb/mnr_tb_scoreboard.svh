// Scoreboard against the reference model

class mnr_tb_scoreboard;
  mnr_tb_env env;
  mnr_model_pkg::mnr_model_tx tx_model;
  int frames_checked;

  function new(mnr_tb_env env);
    this.env = env;
    tx_model = new();
  endfunction

  // Find the DAC frame that starts in a given clock
  function mnr_tb_dac_frame find_frame(longint unsigned first_cycle);
    foreach (env.dac.frames[index])
    if (env.dac.frames[index].first_cycle == first_cycle) return env.dac.frames[index];
    return null;
  endfunction

  function int count_samples(longint unsigned first_cycle, longint unsigned last_cycle);
    int count = 0;
    for (longint unsigned cycle = first_cycle; cycle <= last_cycle; cycle++)
    for (int lane = 0; lane < NUM_LANES; lane++)
    if (env.dac.history.exists(3 * longint'(cycle) + longint'(lane))) count++;
    return count;
  endfunction

  // Compare the DAC port with the model for a frame commanded in a given clock
  function bit check_tx(mnr_model_pkg::mnr_model_frame frame, longint unsigned command_cycle,
                        longint unsigned end_cycle, string what, bit allow_cut = 0);
    mnr_model_pkg::mnr_model_dac_clock_t clocks[$];
    logic [TIME_WIDTH-1:0] now = env.time_at(command_cycle);
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned tail_cycle;
    longint mismatches = 0;
    int expected_count = 0;
    bit cut = 0;
    mnr_tb_dac_frame seen;
    longint launch_lane;

    tx_model.predict_tx_samples(frame, now, clocks);
    if (clocks.size() == 0) begin
      mnr_tb_log::error("board", $sformatf("%s: the model predicts no frame", what));
      return 0;
    end
    first_cycle = env.cycle_at(clocks[0].time_base);
    last_cycle = env.cycle_at(clocks[$].time_base);
    launch_lane = (longint'(tx_model.launch_time(frame, now)) - longint'(clocks[0].time_base)) /
        UNITS_PER_SAMPLE;
    mnr_tb_log::info("board", $sformatf(
                     "%s: launch 0x%010h lane %0d, clocks %0d to %0d",
                     what,
                     tx_model.launch_time(
                         frame, now
                     ),
                     launch_lane,
                     first_cycle,
                     last_cycle
                     ));

    // Compare samples by port time
    tail_cycle = first_cycle;
    foreach (clocks[index]) begin
      longint unsigned cycle = first_cycle + longint'(index);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic signed [7:0] expected = clocks[index].sample[lane].i;
        logic signed [7:0] actual = env.dac.sample_at(3 * longint'(cycle) + lane);
        if (expected != 0) tail_cycle = cycle;
        if (allow_cut && !cut && actual == 0 && expected != 0) begin
          cut = 1;
          mnr_tb_log::info("board", $sformatf(
                           "%s: frame cut at clock %0d lane %0d", what, cycle, lane));
        end
        if (cut) expected = 0;
        if (expected != 0) expected_count++;
        if (actual != expected) begin
          if (mismatches < 5)
            mnr_tb_log::error("board", $sformatf(
                              "%s: sample %0d (clock %0d lane %0d) is %0d, expected %0d",
                              what,
                              3 * index + lane - launch_lane,
                              cycle,
                              lane,
                              actual,
                              expected
                              ));
          mismatches++;
        end
      end
    end
    if (mismatches != 0)
      mnr_tb_log::error("board", $sformatf("%s: %0d samples differ", what, mismatches));

    // Check nothing else reached the port
    if (count_samples(command_cycle, end_cycle) != expected_count)
      mnr_tb_log::error("board", $sformatf(
                        "%s: %0d non-zero samples between the command and the end, expected %0d",
                        what,
                        count_samples(
                            command_cycle, end_cycle
                        ),
                        expected_count
                        ));

    // Check the enable span
    seen = find_frame(first_cycle);
    if (seen == null)
      mnr_tb_log::error("board", $sformatf(
                        "%s: no DAC enable rising in clock %0d", what, first_cycle));
    else if (!cut && (seen.last_cycle < tail_cycle || seen.last_cycle > last_cycle))
      mnr_tb_log::error("board", $sformatf(
                        "%s: enable ends in clock %0d, expected %0d to %0d",
                        what,
                        seen.last_cycle,
                        tail_cycle,
                        last_cycle
                        ));
    frames_checked++;
    return mismatches == 0;
  endfunction
endclass
