// Receive front end

module mnr_rx_front
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
#(
    localparam int RATE_WIDTH = 32,
    localparam int POWER_WIDTH = 32,
    localparam int CLIP_COUNT_WIDTH = 17,

    // Clocks from the ADC port to the front outputs
    localparam int COND_LATENCY  = 5 + NOTCHES_PER_ANTENNA * NOTCH_LATENCY,
    localparam int DEROT_LATENCY = 4,
    localparam int LABEL_LATENCY = 2,
    localparam int FRONT_LATENCY = COND_LATENCY + DEROT_LATENCY,

    // Clocks from a rate load or jump to the first output that uses it
    localparam int LOAD_CLOCKS = DEROT_LATENCY + 1
) (
    input logic clk,
    input logic rst_n,

    input mnr_cfg_t                  cfg,
    input logic     [TIME_WIDTH-1:0] seq_front_time_p0,

    input logic                                       ctl_front_enable_p0,
    input logic                                       ctl_front_notch_freeze,
    input logic                                       rf_front_settle_p0,
    input mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] adc_front_sample_p0,

    input logic                  trk_front_carrier_load_p0,
    input logic [RATE_WIDTH-1:0] trk_front_carrier_rate_p0,
    input logic                  trk_front_clock_load_p0,
    input logic [RATE_WIDTH-1:0] trk_front_clock_rate_p0,
    input logic                  trk_front_jump_p0,
    input logic [ TAP_WIDTH-1:0] trk_front_jump_offset_p0,

    input  logic [FRAME_WIDTH-1:0] dlm_front_frame_p0,
    output logic                   front_dlm_boundary_hit_p1,
    output logic [ TIME_WIDTH-1:0] front_dlm_boundary_time_p1,

    output mnr_lanes_t        [NUM_ANTENNAS-1:0] front_corr_lanes_p23,
    output mnr_label_bundle_t                    front_corr_label_p23,

    output mnr_notch_status_t [NUM_ANTENNAS-1:0][NOTCHES_PER_ANTENNA-1:0] front_host_notch_status_q,
    output logic [RATE_WIDTH-1:0] front_trk_phase_p23,

    output logic [NUM_ANTENNAS-1:0]                       front_agc_window_done_q,
    output logic [NUM_ANTENNAS-1:0]                       front_agc_window_settle_q,
    output logic [NUM_ANTENNAS-1:0][     POWER_WIDTH-1:0] front_agc_power_q,
    output logic [NUM_ANTENNAS-1:0][CLIP_COUNT_WIDTH-1:0] front_agc_clip_count_q,
    output logic [NUM_ANTENNAS-1:0]                       front_agc_notch_restart_q
);

  localparam int LABEL_INPUT = FRONT_LATENCY - LABEL_LATENCY;

  // Delay the enable level to the derotator and labels
  logic [LABEL_INPUT:1] enable_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_pipe_q <= '0;
    end else begin
      enable_pipe_q <= {enable_pipe_q[LABEL_INPUT-1:1], ctl_front_enable_p0};
    end
  end

  // Conditioning per antenna
  mnr_lanes_t [NUM_ANTENNAS-1:0] cond_derot_lanes_p19;

  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : g_cond
    mnr_rx_cond #(
        .POWER_WIDTH     (POWER_WIDTH),
        .CLIP_COUNT_WIDTH(CLIP_COUNT_WIDTH)
    ) u_cond (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .cfg                     (cfg),
        .ctl_cond_enable_p0      (ctl_front_enable_p0),
        .ctl_cond_notch_freeze   (ctl_front_notch_freeze),
        .rf_cond_settle_p0       (rf_front_settle_p0),
        .adc_cond_sample_p0      (adc_front_sample_p0[antenna]),
        .cond_derot_lanes_p19    (cond_derot_lanes_p19[antenna]),
        .cond_host_notch_status_q(front_host_notch_status_q[antenna]),
        .cond_agc_notch_restart_q(front_agc_notch_restart_q[antenna]),
        .cond_agc_window_done_q  (front_agc_window_done_q[antenna]),
        .cond_agc_window_settle_q(front_agc_window_settle_q[antenna]),
        .cond_agc_power_q        (front_agc_power_q[antenna]),
        .cond_agc_clip_count_q   (front_agc_clip_count_q[antenna])
    );
  end

  // Derotator shared by the antennas
  mnr_rx_derot u_derot (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .front_derot_enable_p0 (enable_pipe_q[COND_LATENCY]),
      .cond_derot_lanes_p0   (cond_derot_lanes_p19),
      .trk_derot_rate_load_p0(trk_front_carrier_load_p0),
      .trk_derot_rate_p0     (trk_front_carrier_rate_p0),
      .derot_corr_lanes_p4   (front_corr_lanes_p23)
  );

  // Labels
  mnr_rx_label #(
      .PORT_CLOCKS(FRONT_LATENCY),
      .LOAD_CLOCKS(LOAD_CLOCKS)
  ) u_label (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .seq_label_time_p0         (seq_front_time_p0),
      .front_label_enable_p0     (enable_pipe_q[LABEL_INPUT]),
      .front_label_valid_p0      (enable_pipe_q[LABEL_INPUT]),
      .trk_label_rate_load_p0    (trk_front_clock_load_p0),
      .trk_label_rate_p0         (trk_front_clock_rate_p0),
      .trk_label_jump_p0         (trk_front_jump_p0),
      .trk_label_jump_offset_p0  (trk_front_jump_offset_p0),
      .dlm_label_frame_p0        (dlm_front_frame_p0),
      .label_dlm_boundary_hit_p1 (front_dlm_boundary_hit_p1),
      .label_dlm_boundary_time_p1(front_dlm_boundary_time_p1),
      .label_corr_bundle_p2      (front_corr_label_p23),
      .label_trk_phase_p2        (front_trk_phase_p23)
  );

endmodule
