// DAC port monitor

class mnr_tb_dac_frame;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  mnr_pkg::mnr_iq8_t samples[$];
endclass

class mnr_tb_dac_monitor;
  virtual mnr_tb_radio_if vif;
  virtual mnr_tb_sys_if sys;

  // Every non-zero sample by stream index 3 x clock + lane
  logic signed [7:0] history[longint];
  mnr_tb_dac_frame frames[$];
  mnr_tb_dac_frame open_frame;
  longint unsigned enabled_clocks;

  function new(virtual mnr_tb_radio_if vif, virtual mnr_tb_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  function void clear();
    history.delete();
    frames.delete();
    open_frame = null;
  endfunction

  function logic signed [7:0] sample_at(longint index);
    return history.exists(index) ? history[index] : 8'sd0;
  endfunction

  task automatic run();
    forever begin
      @(posedge vif.clk);
      record(sys.cycle);
    end
  endtask

  function void record(longint unsigned cycle);
    bit any = 0;
    for (int lane = 0; lane < mnr_pkg::NUM_LANES; lane++) begin
      mnr_pkg::mnr_iq8_t sample = vif.dac_sample[lane];
      if ($isunknown(sample)) mnr_tb_log::error("dac", "sample is unknown");
      if (sample.q != 0) mnr_tb_log::error("dac", $sformatf("lane %0d Q is %0d", lane, sample.q));
      if (sample.i != 0) begin
        history[3*longint'(cycle)+longint'(lane)] = sample.i;
        any = 1;
      end
    end
    if (any && vif.dac_enable !== 1'b1)
      mnr_tb_log::error("dac", "non-zero sample with the enable low");

    // Group enabled clocks into frames
    if (vif.dac_enable === 1'b1) begin
      enabled_clocks++;
      if (open_frame == null) begin
        open_frame = new();
        open_frame.first_cycle = cycle;
        mnr_tb_log::info("dac", "frame starts");
      end
      open_frame.last_cycle = cycle;
      for (int lane = 0; lane < mnr_pkg::NUM_LANES; lane++)
      open_frame.samples.push_back(vif.dac_sample[lane]);
    end else if (open_frame != null) begin
      frames.push_back(open_frame);
      mnr_tb_log::info(
          "dac", $sformatf(
          "frame ends after %0d clocks", open_frame.last_cycle - open_frame.first_cycle + 1));
      open_frame = null;
    end
  endfunction
endclass
