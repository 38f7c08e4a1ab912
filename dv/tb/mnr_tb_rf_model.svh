// RF control port model

class mnr_tb_rf_request;
  longint unsigned cycle;
  logic [mnr_pkg::RF_GAIN_WIDTH-1:0] gain;
  logic [1:0] mode;
endclass

class mnr_tb_rf_model;
  virtual mnr_tb_radio_if vif;
  virtual mnr_tb_sys_if sys;

  int min_delay = 0;
  int max_delay = 8;
  bit stalled;

  mnr_tb_rf_request requests[$];
  int countdown;
  bit pending;
  logic [mnr_pkg::RF_GAIN_WIDTH-1:0] held_gain;
  logic [1:0] held_mode;

  function new(virtual mnr_tb_radio_if vif, virtual mnr_tb_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  task automatic run();
    vif.rf_ready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        pending = 0;
        vif.rf_ready <= 1'b0;
        continue;
      end

      // Accept a request
      if (vif.rf_valid && vif.rf_ready) begin
        mnr_tb_rf_request request = new();
        request.cycle = sys.cycle;
        request.gain  = vif.rf_gain;
        request.mode  = vif.rf_mode;
        requests.push_back(request);
        pending = 0;
        if (vif.rf_mode == 2'd3) mnr_tb_log::error("rf", "request with mode 3");
      end else if (vif.rf_valid) begin
        // Check the request stays put until it is taken
        if (pending && (vif.rf_gain != held_gain || vif.rf_mode != held_mode))
          mnr_tb_log::error("rf", "gain or mode changed while the request waited");
        if (!pending) begin
          pending   = 1;
          held_gain = vif.rf_gain;
          held_mode = vif.rf_mode;
          countdown = $urandom_range(min_delay, max_delay);
        end else if (countdown > 0) countdown--;
      end else pending = 0;

      vif.rf_ready <= vif.rf_valid && pending && countdown == 0 && !stalled &&
          !(vif.rf_valid && vif.rf_ready);
    end
  endtask
endclass
