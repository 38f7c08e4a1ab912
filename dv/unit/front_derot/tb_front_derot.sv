// Derotator unit testbench

`timescale 1ns / 1ps

module tb_front_derot;
  import mnr_pkg::*;

  localparam int LATENCY = 4;
  localparam int LOAD_CLOCKS = 5;
  localparam int RING = 64;
  localparam int CLOCKS = 200_000;
  localparam int WATCHDOG_CLOCKS = 1_000_000;
  localparam longint PHASE_MOD = 64'd1 << 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mnr_cfg_t cfg;
  logic enable;
  mnr_lanes_t [NUM_ANTENNAS-1:0] lanes_in, lanes_out;
  logic rate_load;
  logic [31:0] rate;

  mnr_rx_derot dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .front_derot_enable_p0 (enable),
      .cond_derot_lanes_p0   (lanes_in),
      .trk_derot_rate_load_p0(rate_load),
      .trk_derot_rate_p0     (rate),
      .derot_corr_lanes_p4   (lanes_out)
  );

  always #1.5 clk = ~clk;

  // Reference table from the definition
  int cos_table[256], sin_table[256];

  function automatic int round_half_away(real value);
    return value < 0.0 ? -int'($floor(-value + 0.5)) : int'($floor(value + 0.5));
  endfunction

  // Expected outputs by clock
  mnr_lanes_t [NUM_ANTENNAS-1:0] expected[RING];

  // Model state
  longint phase, model_rate;
  bit load_pending;
  longint pending_rate;
  bit model_enabled;

  // Coverage counts
  bit index_seen[256];
  int saturated, loads, restarts, errors;
  longint clock_count;

  task automatic fail(string message);
    errors++;
    $display("[tb_front_derot] clock %0d: %s", clock_count, message);
    if (errors > 10) begin
      $display("TEST FAILED front_derot: %s", message);
      $fatal(1);
    end
  endtask

  function automatic int saturate(int value);
    if (value > 127 || value < -127) saturated++;
    return value > 127 ? 127 : value < -127 ? -127 : value;
  endfunction

  // Model one input clock
  task automatic model_clock(longint clock);
    int slot, index, c, s, i_in, q_in;
    longint angle;

    slot = int'((clock + LATENCY) % RING);
    expected[slot] = '0;
    if (!enable) begin
      model_enabled = 1'b0;
      load_pending  = 1'b0;
      return;
    end

    if (!model_enabled) begin
      phase = 0;
      model_rate = longint'(cfg.carrier_rate);
      model_enabled = 1'b1;
      restarts++;
    end else begin
      phase = (phase + 3 * model_rate) % PHASE_MOD;
      if (load_pending) begin
        model_rate = pending_rate;
        loads++;
      end
    end
    load_pending = rate_load;
    pending_rate = longint'(rate);

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      angle = (phase + lane * model_rate) % PHASE_MOD;
      index = int'(((angle + (64'd1 << 23)) >> 24) % 256);
      index_seen[index] = 1'b1;
      c = cos_table[index];
      s = sin_table[index];
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        i_in = int'(lanes_in[antenna].sample[lane].i);
        q_in = int'(lanes_in[antenna].sample[lane].q);
        expected[slot][antenna].sample[lane].i = 8'(saturate((i_in * c + q_in * s + 128) >>> 8));
        expected[slot][antenna].sample[lane].q = 8'(saturate((q_in * c - i_in * s + 128) >>> 8));
        expected[slot][antenna].valid[lane] = lanes_in[antenna].valid[lane];
      end
    end
  endtask

  // Stimulus
  int segment_left, quiet_left;

  function automatic logic [31:0] pick_rate();
    case ($urandom_range(
        3
    ))
      0: return 32'($urandom_range(20_000_000)) - 32'd10_000_000;
      1: return 32'd0;
      default: return $urandom;
    endcase
  endfunction

  task automatic drive_inputs();
    rate_load = 1'b0;
    rate = $urandom;
    if (segment_left == 0) begin
      quiet_left   = $urandom_range(1, 8);
      segment_left = -1;
    end
    if (quiet_left > 0) begin
      enable = 1'b0;
      quiet_left--;
      if (quiet_left == 0) begin
        segment_left = $urandom_range(200, 20_000);
        cfg.carrier_rate = pick_rate();
      end
    end else begin
      enable = 1'b1;
      segment_left--;
      if ($urandom_range(299) == 0) begin
        rate_load = 1'b1;
        rate = pick_rate();
      end
    end
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lanes_in[antenna].sample[lane].i = 8'(int'($urandom_range(254)) - 127);
        lanes_in[antenna].sample[lane].q = 8'(int'($urandom_range(254)) - 127);
        lanes_in[antenna].valid[lane] = $urandom_range(15) != 0;
      end
    end
  endtask

  initial begin
    int seed, unseen;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("[tb_front_derot] seed %0d", seed);
    for (int i = 0; i < 256; i++) begin
      cos_table[i]  = round_half_away(255.0 * $cos(2.0 * 3.14159265358979323846 * i / 256.0));
      sin_table[i]  = round_half_away(255.0 * $sin(2.0 * 3.14159265358979323846 * i / 256.0));
      index_seen[i] = 1'b0;
    end
    foreach (expected[i]) expected[i] = '0;

    cfg = '0;
    enable = 1'b0;
    lanes_in = '0;
    rate_load = 1'b0;
    rate = '0;
    model_enabled = 1'b0;
    load_pending = 1'b0;
    segment_left = -1;
    quiet_left = 5;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    clock_count = 0;
    for (int block = 0; block < 4; block++) begin
      repeat (CLOCKS / 4) begin
        @(negedge clk);
        if (lanes_out !== expected[int'(clock_count%RING)]) begin
          fail($sformatf("samples %p, expected %p", lanes_out, expected[int'(clock_count%RING)]));
        end
        drive_inputs();
        model_clock(clock_count);
        clock_count++;
      end
      $display(
          "[tb_front_derot] %0d clocks: %0d rate loads, %0d restarts, %0d saturated components",
          clock_count, loads, restarts, saturated);
    end

    unseen = 0;
    foreach (index_seen[i]) if (!index_seen[i]) unseen++;
    if (errors != 0) begin
      $display("TEST FAILED front_derot: %0d mismatches", errors);
      $fatal(1);
    end
    if (unseen != 0 || loads == 0 || restarts < 3 || saturated == 0) begin
      $display(
          "TEST FAILED front_derot: a stimulus case was not reached (%0d table entries unused)",
          unseen);
      $fatal(1);
    end
    $display("TEST PASSED front_derot");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("TEST FAILED front_derot: watchdog after %0d clocks", WATCHDOG_CLOCKS);
    $fatal(1);
  end

endmodule
