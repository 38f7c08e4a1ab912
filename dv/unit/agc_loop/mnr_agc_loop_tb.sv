// AGC loop testbench

`timescale 1ns / 1ps

`include "mnr_tb_log.svh"

module mnr_agc_loop_tb;
  import mnr_pkg::*;

  localparam string TestName = "agc_loop";
  localparam longint WatchdogCycles = 4_000_000;
  localparam int StatsLatency = 7;
  localparam int DecideDelay = 3;
  localparam int StepDelay = FRONT_LATENCY_CLOCKS;
  localparam int SettleQuiet = StatsLatency + 1;
  localparam int GainMax = 63;
  localparam int NumClasses = 8;
  localparam int StepTable[NumClasses] = '{1, 3, 6, 9, 12, 15, 18, 21};
  localparam int ReferenceGain = 30;
  localparam real ReferenceSigma = 32.0;
  localparam real AntennaOffsetDb[NUM_ANTENNAS] = '{0.0, -4.0};
  localparam int ModeOff = 0;
  localparam int ModeReceive = 1;

  typedef enum {
    M_IDLE,
    M_TRACK,
    M_SETTLE
  } model_state_t;

  typedef struct {
    longint done_clock;
    longint decide_clock;
    longint power[NUM_ANTENNAS];
    int clip[NUM_ANTENNAS];
    bit clean;
    bit settle;
  } window_t;

  typedef struct {
    longint clock;
    bit forced;
  } step_event_t;

  typedef struct {
    longint clock;
    int gain_before;
    int gain_after;
    bit forced;
  } step_record_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  always #1.5 clk = ~clk;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    mnr_tb_log::cycle = cycle;
    if (cycle >= WatchdogCycles) mnr_tb_log::fail($sformatf("watchdog after %0d clocks", cycle));
  end

  // Stimulus and settings
  mnr_cfg_t cfg;
  logic [15:0] agc_low;
  logic [15:0] agc_high;
  logic [7:0] agc_clip_level;
  logic [3:0] agc_clip_run;
  logic enable = 1'b0;
  logic detect = 1'b0;
  logic reacquire = 1'b0;
  logic stopped = 1'b0;
  logic seq_request = 1'b0;
  logic [1:0] seq_mode = '0;
  logic rf_ready = 1'b0;
  mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] adc_sample = '0;

  // Design
  logic [NUM_ANTENNAS-1:0] window_done;
  logic [NUM_ANTENNAS-1:0] window_settle;
  logic [NUM_ANTENNAS-1:0][31:0] window_power;
  logic [NUM_ANTENNAS-1:0][16:0] window_clip;
  logic agc_request;
  logic [RF_GAIN_WIDTH-1:0] agc_gain;
  logic agc_step;
  logic agc_forced;
  logic agc_unverified;
  logic rf_valid;
  logic [RF_GAIN_WIDTH-1:0] rf_gain;
  logic [1:0] rf_mode;
  logic rf_settle;
  logic rf_accept;
  logic rf_pending;
  logic [NUM_ANTENNAS-1:0] notch_restart;

  mnr_rx_front u_front (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .seq_front_time_p0         ('0),
      .ctl_front_enable_p0       (enable),
      .ctl_front_notch_freeze    (1'b0),
      .rf_front_settle_p0        (rf_settle),
      .adc_front_sample_p0       (adc_sample),
      .trk_front_carrier_load_p0 (1'b0),
      .trk_front_carrier_rate_p0 ('0),
      .trk_front_clock_load_p0   (1'b0),
      .trk_front_clock_rate_p0   ('0),
      .trk_front_jump_p0         (1'b0),
      .trk_front_jump_offset_p0  ('0),
      .dlm_front_frame_p0        ('0),
      .front_dlm_boundary_hit_p1 (),
      .front_dlm_boundary_time_p1(),
      .front_corr_lanes_p23      (),
      .front_corr_label_p23      (),
      .front_agc_window_done_q   (window_done),
      .front_agc_window_settle_q (window_settle),
      .front_agc_power_q         (window_power),
      .front_agc_clip_count_q    (window_clip),
      .front_agc_notch_restart_q (notch_restart)
  );

  // Place the AGC settings in the configuration
  mnr_cfg_t agc_cfg;

  always_comb begin
    agc_cfg = cfg;
    agc_cfg.agc_low = agc_low;
    agc_cfg.agc_high = agc_high;
    agc_cfg.agc_clip_level = agc_clip_level;
    agc_cfg.agc_clip_run = agc_clip_run;
  end

  mnr_rx_agc u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg                      (agc_cfg),
      .ctl_agc_enable_p0        (enable),
      .ctl_agc_detect_p0        (detect),
      .seq_agc_reacquire_p0     (reacquire),
      .ctl_agc_stopped_p0       (stopped),
      .agc_ctl_step             (agc_step),
      .agc_ctl_forced           (agc_forced),
      .agc_seq_unverified       (agc_unverified),
      .front_agc_window_done_q  (window_done),
      .front_agc_window_settle_q(window_settle),
      .front_agc_power_q        (window_power),
      .front_agc_clip_count_q   (window_clip),
      .front_agc_notch_restart_q(notch_restart),
      .agc_rf_request           (agc_request),
      .agc_rf_gain              (agc_gain),
      .rf_all_accept            (rf_accept),
      .rf_all_settle            (rf_settle),
      .rf_all_pending           (rf_pending)
  );

  mnr_rf_ctrl u_rf (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .seq_rf_request(seq_request),
      .seq_rf_mode   (seq_mode),
      .agc_rf_request(agc_request),
      .agc_rf_gain   (agc_gain),
      .mnr_rf_valid  (rf_valid),
      .rf_mnr_ready  (rf_ready),
      .mnr_rf_gain   (rf_gain),
      .mnr_rf_mode   (rf_mode),
      .rf_all_settle (rf_settle),
      .rf_all_accept (rf_accept),
      .rf_all_pending(rf_pending),
      .rf_seq_timeout()
  );

  `include "mnr_agc_loop_model.svh"

  `include "mnr_agc_loop_scenarios.svh"

endmodule
