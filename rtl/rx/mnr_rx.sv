// Receive path

module mnr_rx
  import mnr_pkg::*;
  import mnr_rx_engine_pkg::*;
  import mnr_rx_header_pkg::*;
  import mnr_rx_sts_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input mnr_cfg_t cfg,
    input logic [2*CODE_LEN_MAX-1:0] regs_rx_code,
    input logic [TIME_WIDTH-1:0] time_now,

    input mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] adc_rx_sample,

    output logic                     agc_rf_request,
    output logic [RF_GAIN_WIDTH-1:0] agc_rf_gain,
    input  logic                     rf_rx_accept,
    input  logic                     rf_rx_settle,
    input  logic                     rf_rx_pending,

    input logic seq_rx_enable,
    input logic seq_rx_reacquire,
    input logic seq_rx_dump_start,
    input logic seq_rx_abort,

    output logic                             rx_sts_ready,
    input  logic                             sts_rx_valid,
    input  logic                             sts_rx_bit,
    input  logic [STS_PULSE_COUNT_WIDTH-1:0] sts_rx_pulse,

    output mnr_rx_event_t                                                 rx_seq_event,
    output mnr_rx_result_t                                                rx_seq_result,
    output logic                                                          rx_seq_dump_done,
    output mnr_notch_status_t [NUM_ANTENNAS-1:0][NOTCHES_PER_ANTENNA-1:0] rx_regs_notch_status,

    output logic                      rx_dma_dump_valid,
    output logic [AXI_DATA_WIDTH-1:0] rx_dma_dump_word,
    input  logic                      dma_rx_dump_ready,
    output logic                      rx_dma_byte_valid,
    output logic [               7:0] rx_dma_byte
);

  localparam int RATE_WIDTH = 32;
  localparam int POWER_WIDTH = 32;
  localparam int CLIP_COUNT_WIDTH = 17;

  // Front end
  logic ctl_front_enable;
  logic ctl_front_notch_freeze;
  logic acq_front_rate_load;
  logic [RATE_WIDTH-1:0] acq_front_carrier_rate;
  logic [RATE_WIDTH-1:0] acq_front_clock_rate;
  logic acq_front_jump;
  logic [TAP_WIDTH-1:0] acq_front_jump_offset;
  logic [FRAME_WIDTH-1:0] delim_front_lookup_frame;
  logic [TIME_WIDTH-1:0] front_delim_boundary_time;
  mnr_lanes_t [NUM_ANTENNAS-1:0] front_corr_lanes;
  mnr_label_bundle_t front_corr_label;
  logic [RATE_WIDTH-1:0] front_trk_phase;
  logic trk_front_carrier_load;
  logic [RATE_WIDTH-1:0] trk_front_carrier_rate;
  logic trk_front_clock_load;
  logic [RATE_WIDTH-1:0] trk_front_clock_rate;
  logic [NUM_ANTENNAS-1:0] front_agc_window_done;
  logic [NUM_ANTENNAS-1:0] front_agc_window_settle;
  logic [NUM_ANTENNAS-1:0][POWER_WIDTH-1:0] front_agc_power;
  logic [NUM_ANTENNAS-1:0][CLIP_COUNT_WIDTH-1:0] front_agc_clip_count;
  logic [NUM_ANTENNAS-1:0] front_agc_notch_restart;

  mnr_rx_front u_front (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .seq_front_time_p0         (time_now),
      .ctl_front_enable_p0       (ctl_front_enable),
      .ctl_front_notch_freeze    (ctl_front_notch_freeze),
      .rf_front_settle_p0        (rf_rx_settle),
      .adc_front_sample_p0       (adc_rx_sample),
      .trk_front_carrier_load_p0 (trk_front_carrier_load),
      .trk_front_carrier_rate_p0 (trk_front_carrier_rate),
      .trk_front_clock_load_p0   (trk_front_clock_load),
      .trk_front_clock_rate_p0   (trk_front_clock_rate),
      .trk_front_jump_p0         (acq_front_jump),
      .trk_front_jump_offset_p0  (acq_front_jump_offset),
      .dlm_front_frame_p0        (delim_front_lookup_frame),
      .front_dlm_boundary_hit_p1 (),
      .front_dlm_boundary_time_p1(front_delim_boundary_time),
      .front_corr_lanes_p23      (front_corr_lanes),
      .front_corr_label_p23      (front_corr_label),
      .front_trk_phase_p23       (front_trk_phase),
      .front_agc_window_done_q   (front_agc_window_done),
      .front_agc_window_settle_q (front_agc_window_settle),
      .front_agc_power_q         (front_agc_power),
      .front_agc_clip_count_q    (front_agc_clip_count),
      .front_agc_notch_restart_q (front_agc_notch_restart),
      .front_host_notch_status_q (rx_regs_notch_status)
  );

  // Correlators and engines, one per antenna
  mnr_corr_bundle_t [NUM_ANTENNAS-1:0] corr_eng_bundle;
  mnr_engine_mode_t ctl_eng_mode;
  logic ctl_eng_write;
  logic ctl_eng_block_start;
  logic ctl_eng_stream;
  logic ctl_eng_read_start;
  // The engines run in lockstep, so only antenna 0's frame marks are used.
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_ANTENNAS-1:0] eng_ctl_frame_start;
  logic [NUM_ANTENNAS-1:0][FRAME_WIDTH-1:0] eng_ctl_frame;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_ANTENNAS-1:0][NUM_LANES-1:0] eng_acq_valid;
  logic [NUM_ANTENNAS-1:0][NUM_LANES-1:0][TAP_WIDTH-1:0] eng_acq_tap;
  logic [NUM_ANTENNAS-1:0][NUM_LANES-1:0][2*ACQ_D_WIDTH-1:0] eng_acq_d;
  mnr_ref_taps_t [NUM_ANTENNAS-1:0] eng_delim_ref;
  logic [NUM_ANTENNAS-1:0] eng_read_valid;
  logic [NUM_ANTENNAS-1:0][TAP_WIDTH-1:0] eng_read_tap;
  logic [NUM_ANTENNAS-1:0][ENGINE_WORD_WIDTH-1:0] eng_read_word;
  logic read_eng_ready;
  logic ctl_corr_flush;

  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : g_antenna
    mnr_rx_corr u_corr (
        .clk                (clk),
        .rst_n              (rst_n),
        .cfg                (cfg),
        .reg_corr_code      (regs_rx_code),
        .front_corr_lanes_p0(front_corr_lanes[antenna]),
        .front_corr_label_p0(front_corr_label),
        .ctl_corr_flush     (ctl_corr_flush),
        .corr_eng_bundle_p5 (corr_eng_bundle[antenna])
    );

    mnr_rx_engine u_engine (
        .clk                (clk),
        .rst_n              (rst_n),
        .cfg                (cfg),
        .corr_eng_bundle_p0 (corr_eng_bundle[antenna]),
        .ctl_eng_mode       (ctl_eng_mode),
        .ctl_eng_write      (ctl_eng_write),
        .ctl_eng_block_start(ctl_eng_block_start),
        .ctl_eng_stream     (ctl_eng_stream),
        .eng_ctl_frame_start(eng_ctl_frame_start[antenna]),
        .eng_ctl_frame      (eng_ctl_frame[antenna]),
        .eng_acq_valid_p5   (eng_acq_valid[antenna]),
        .eng_acq_tap_p5     (eng_acq_tap[antenna]),
        .eng_acq_frame_p5   (),
        .eng_acq_d_p5       (eng_acq_d[antenna]),
        .eng_trk_ref_taps_p6(eng_delim_ref[antenna]),
        .ctl_eng_read_start (ctl_eng_read_start),
        .eng_read_valid     (eng_read_valid[antenna]),
        .eng_read_tap       (eng_read_tap[antenna]),
        .eng_read_word      (eng_read_word[antenna]),
        .rd_eng_ready       (read_eng_ready)
    );
  end

  // Receive controller
  mnr_rx_event_t ctl_seq_event;
  logic agc_ctl_step;
  logic agc_ctl_forced;
  logic ctl_agc_stopped;
  logic ctl_result_unverified;
  logic [SYMBOL_COUNT_WIDTH-1:0] ctl_seq_frames;
  logic read_ctl_request;
  logic ctl_acq_enable;
  logic ctl_acq_start;
  logic ctl_acq_accept;
  logic [FRAME_WIDTH-1:0] ctl_acq_frame;
  logic acq_ctl_done;
  mnr_acq_result_t acq_ctl_result;
  logic acq_ctl_armed;
  logic trk_ctl_lock_lost;
  logic ctl_delim_enable;
  logic ctl_delim_start;
  logic [FRAME_WIDTH-1:0] ctl_delim_start_frame;
  logic delim_ctl_decision;
  logic [FRAME_WIDTH-1:0] delim_ctl_decision_frame;
  mnr_delim_event_t delim_ctl_event;

  mnr_rx_ctrl u_ctrl (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .ctl_front_enable        (ctl_front_enable),
      .ctl_corr_flush          (ctl_corr_flush),
      .front_ctl_label         (front_corr_label),
      .front_ctl_sample_valid  (front_corr_lanes[0].valid),
      .agc_ctl_step            (agc_ctl_step),
      .agc_ctl_forced          (agc_ctl_forced),
      .ctl_agc_stopped         (ctl_agc_stopped),
      .ctl_result_unverified   (ctl_result_unverified),
      .seq_rx_enable           (seq_rx_enable),
      .seq_rx_reacquire        (seq_rx_reacquire),
      .seq_ctl_read_request    (read_ctl_request),
      .ctl_seq_event           (ctl_seq_event),
      .ctl_seq_frames          (ctl_seq_frames),
      .eng_ctl_frame_start     (eng_ctl_frame_start[0]),
      .eng_ctl_frame           (eng_ctl_frame[0]),
      .ctl_eng_mode            (ctl_eng_mode),
      .ctl_eng_write           (ctl_eng_write),
      .ctl_eng_block_start     (ctl_eng_block_start),
      .ctl_eng_stream          (ctl_eng_stream),
      .ctl_eng_read_start      (ctl_eng_read_start),
      .ctl_acq_enable          (ctl_acq_enable),
      .ctl_acq_start           (ctl_acq_start),
      .ctl_acq_accept          (ctl_acq_accept),
      .ctl_acq_frame           (ctl_acq_frame),
      .acq_ctl_done            (acq_ctl_done),
      .acq_ctl_result          (acq_ctl_result),
      .acq_ctl_armed           (acq_ctl_armed),
      .trk_ctl_lock_lost       (trk_ctl_lock_lost),
      .ctl_delim_enable        (ctl_delim_enable),
      .ctl_delim_start         (ctl_delim_start),
      .ctl_delim_start_frame   (ctl_delim_start_frame),
      .delim_ctl_decision      (delim_ctl_decision),
      .delim_ctl_decision_frame(delim_ctl_decision_frame),
      .delim_ctl_event         (delim_ctl_event)
  );

  // Gain control
  logic agc_seq_unverified;

  mnr_rx_agc u_agc (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg                      (cfg),
      .ctl_agc_enable_p0        (ctl_front_enable),
      .ctl_agc_detect_p0        (ctl_seq_event.detect),
      .seq_agc_reacquire_p0     (seq_rx_reacquire),
      .ctl_agc_stopped_p0       (ctl_agc_stopped),
      .agc_ctl_step             (agc_ctl_step),
      .agc_ctl_forced           (agc_ctl_forced),
      .agc_seq_unverified       (agc_seq_unverified),
      .front_agc_window_done_q  (front_agc_window_done),
      .front_agc_window_settle_q(front_agc_window_settle),
      .front_agc_power_q        (front_agc_power),
      .front_agc_clip_count_q   (front_agc_clip_count),
      .front_agc_notch_restart_q(front_agc_notch_restart),
      .agc_rf_request           (agc_rf_request),
      .agc_rf_gain              (agc_rf_gain),
      .rf_all_accept            (rf_rx_accept),
      .rf_all_settle            (rf_rx_settle),
      .rf_all_pending           (rf_rx_pending)
  );

  // Acquisition detector
  mnr_rx_acq u_acq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .eng_acq_valid         (eng_acq_valid),
      .eng_acq_tap           (eng_acq_tap),
      .eng_acq_d             (eng_acq_d),
      .ctl_acq_enable        (ctl_acq_enable),
      .ctl_acq_start         (ctl_acq_start),
      .ctl_acq_accept        (ctl_acq_accept),
      .ctl_acq_frame         (ctl_acq_frame),
      .acq_ctl_done          (acq_ctl_done),
      .acq_ctl_result        (acq_ctl_result),
      .acq_ctl_armed         (acq_ctl_armed),
      .trk_acq_carrier_load  (trk_front_carrier_load),
      .trk_acq_carrier_rate  (trk_front_carrier_rate),
      .trk_acq_lock_lost     (trk_ctl_lock_lost && !ctl_agc_stopped),
      .acq_front_rate_load   (acq_front_rate_load),
      .acq_front_carrier_rate(acq_front_carrier_rate),
      .acq_front_clock_rate  (acq_front_clock_rate),
      .acq_front_jump        (acq_front_jump),
      .acq_front_jump_offset (acq_front_jump_offset)
  );

  // Delimiter unit
  mnr_rx_delim u_delim (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg                      (cfg),
      .eng_delim_ref            (eng_delim_ref),
      .ctl_delim_enable         (ctl_delim_enable),
      .ctl_delim_start          (ctl_delim_start),
      .ctl_delim_start_frame    (ctl_delim_start_frame),
      .delim_ctl_decision       (delim_ctl_decision),
      .delim_ctl_decision_frame (delim_ctl_decision_frame),
      .delim_ctl_event          (delim_ctl_event),
      .delim_front_lookup_frame (delim_front_lookup_frame),
      .front_delim_boundary_time(front_delim_boundary_time)
  );

  // Tracking loops
  mnr_sts_ref_t [NUM_ANTENNAS-1:0] sts_trk_ref;
  mnr_data_ref_t [NUM_ANTENNAS-1:0] hdr_trk_ref;
  logic signed [TRACK_PHASE_WIDTH-1:0] hdr_trk_phase;
  logic signed [15:0] track_fp_correction;
  logic [RATE_WIDTH-1:0] trk_result_clock_rate;

  mnr_rx_track u_track (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .ctl_trk_enable        (ctl_front_enable),
      .ctl_trk_timeout       (ctl_seq_event.delim_timeout || seq_rx_reacquire),
      .acq_trk_rate_load     (acq_front_rate_load),
      .acq_trk_carrier_rate  (acq_front_carrier_rate),
      .acq_trk_clock_rate    (acq_front_clock_rate),
      .front_trk_label_p0    (front_corr_label),
      .front_trk_phase_p0    (front_trk_phase),
      .eng_trk_frame_start   (eng_ctl_frame_start[0]),
      .eng_trk_frame         (eng_ctl_frame[0]),
      .ctl_trk_eng_mode      (ctl_eng_mode),
      .ctl_trk_eng_write     (ctl_eng_write),
      .eng_trk_ref_taps      (eng_delim_ref),
      .sts_trk_ref           (sts_trk_ref),
      .hdr_trk_ref           (hdr_trk_ref),
      .hdr_trk_phase         (hdr_trk_phase),
      .delim_trk_event       (delim_ctl_event),
      .trk_front_carrier_load(trk_front_carrier_load),
      .trk_front_carrier_rate(trk_front_carrier_rate),
      .trk_front_clock_load  (trk_front_clock_load),
      .trk_front_clock_rate  (trk_front_clock_rate),
      .track_fp_correction   (track_fp_correction),
      .trk_result_clock_rate (trk_result_clock_rate),
      .trk_ctl_lock_lost     (trk_ctl_lock_lost)
  );

  // Stop the frame's units at a return to acquisition as at the end of the receive
  logic receive_stop;

  assign receive_stop = !seq_rx_enable || seq_rx_reacquire;

  // Sequence estimates, placed once for both antennas
  logic sequence_start;
  sts_slots_t place_acc_slots;
  logic place_acc_done;
  logic place_hdr_start;
  logic [FRAME_WIDTH-1:0] place_hdr_last_frame;
  logic signed [TAP_WIDTH+1:0] place_hdr_offset;
  // The accumulators run in lockstep, so only antenna 0's end is used
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_ANTENNAS-1:0] acc_chk_done;
  // verilator lint_on UNUSEDSIGNAL
  logic sts_read_start;
  logic sts_read_ready;
  logic [NUM_ANTENNAS-1:0] sts_read_valid;
  logic [NUM_ANTENNAS-1:0][STS_TAP_WIDTH-1:0] sts_read_tap;
  mnr_iq23_t [NUM_ANTENNAS-1:0] sts_read_word;

  assign sequence_start = delim_ctl_event.confirm && (cfg.sts_pulses != '0);

  mnr_rx_sts_place u_sts_place (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .ctl_place_start     (sequence_start),
      .ctl_place_last_frame(delim_ctl_event.last_frame),
      .ctl_place_abort     (receive_stop),
      .front_place_label_p0(front_corr_label),
      .place_sts_ready     (rx_sts_ready),
      .sts_place_valid     (sts_rx_valid),
      .sts_place_bit       (sts_rx_bit),
      .sts_place_pulse     (sts_rx_pulse),
      .place_acc_slots_p3  (place_acc_slots),
      .place_acc_done_p3   (place_acc_done),
      .place_hdr_start     (place_hdr_start),
      .place_hdr_last_frame(place_hdr_last_frame),
      .place_hdr_offset    (place_hdr_offset),
      .place_ctl_busy      ()
  );

  // The accumulators keep their words after the enable falls, for the dump
  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : g_sequence
    mnr_rx_sts u_sts (
        .clk               (clk),
        .rst_n             (rst_n),
        .ctl_acc_start     (sequence_start),
        .ctl_acc_abort     (seq_rx_abort),
        .front_acc_lanes_p0(front_corr_lanes[antenna]),
        .place_acc_slots_p3(place_acc_slots),
        .place_acc_done_p3 (place_acc_done),
        .acc_trk_ref_p5    (sts_trk_ref[antenna]),
        .acc_chk_done_p6   (acc_chk_done[antenna]),
        .ctl_acc_read_start(sts_read_start),
        .acc_read_valid    (sts_read_valid[antenna]),
        .acc_read_tap      (sts_read_tap[antenna]),
        .acc_read_word     (sts_read_word[antenna]),
        .rd_acc_ready      (sts_read_ready)
    );
  end

  // First path, started by the delimiter confirmation
  logic fp_read_start;
  logic fp_read_ready;
  logic fp_hdr_weight_load;
  rake_weights_t [NUM_ANTENNAS-1:0] fp_hdr_weight;
  logic fp_busy;
  // The peak tap has no register of its own.
  // verilator lint_off UNUSEDSIGNAL
  mnr_fp_result_t fp_result;
  // verilator lint_on UNUSEDSIGNAL

  mnr_rx_fp u_fp (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .ctl_fp_start       (delim_ctl_event.confirm),
      .ctl_fp_abort       (receive_stop),
      .ctl_fp_rmarker     (delim_ctl_event.rmarker),
      .track_fp_correction(track_fp_correction),
      .fp_eng_read_start  (fp_read_start),
      .eng_fp_read_valid  (eng_read_valid),
      .eng_fp_read_tap    (eng_read_tap),
      .eng_fp_read_word   (eng_read_word),
      .fp_eng_read_ready  (fp_read_ready),
      .fp_hdr_weight_load (fp_hdr_weight_load),
      .fp_hdr_weight      (fp_hdr_weight),
      .fp_ctl_busy        (fp_busy),
      .fp_ctl_result      (fp_result)
  );

  // Sequence first path and consistency check
  logic fp_known;
  logic check_read_start;
  logic check_read_ready;
  logic check_busy;
  logic check_done;
  logic check_late;
  logic check_early;
  logic check_weak;
  logic [TAP_WIDTH-1:0] check_tap;
  logic [STS_POWER_WIDTH-1:0] check_power;
  logic dump_sequence;

  mnr_rx_sts_check u_sts_check (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .regs_chk_code     (regs_rx_code),
      .ctl_chk_start     (sequence_start),
      .ctl_chk_abort     (receive_stop),
      .ctl_chk_frames    (ctl_seq_frames),
      .fp_chk_known      (fp_known),
      .fp_chk_tap        (fp_result.tap),
      .fp_chk_early_tap  (fp_result.early_tap),
      .fp_chk_power      (fp_result.fp_power),
      .acc_chk_done      (acc_chk_done[0]),
      .chk_acc_read_start(check_read_start),
      .acc_chk_read_valid(sts_read_valid),
      .acc_chk_read_tap  (sts_read_tap),
      .acc_chk_read_word (sts_read_word),
      .chk_acc_read_ready(check_read_ready),
      .chk_ctl_busy      (check_busy),
      .chk_ctl_done      (check_done),
      .chk_ctl_late      (check_late),
      .chk_ctl_early     (check_early),
      .chk_ctl_weak      (check_weak),
      .chk_ctl_tap       (check_tap),
      .chk_ctl_power     (check_power)
  );

  // Start the header after the sequence, or on the confirmation without one
  logic header_start;
  logic [FRAME_WIDTH-1:0] header_last_frame;
  logic signed [TAP_WIDTH+1:0] header_offset;

  assign header_start = (delim_ctl_event.confirm && (cfg.sts_pulses == '0)) || place_hdr_start;
  assign header_last_frame = place_hdr_start ? place_hdr_last_frame : delim_ctl_event.last_frame;
  assign header_offset = place_hdr_start ? place_hdr_offset : '0;

  // Header demodulator, followed by the payload periods
  mnr_header_result_t hdr_result;
  logic hdr_pay_soft_valid;
  logic signed [SOFT_WIDTH-1:0] hdr_pay_soft;
  logic [WEIGHT_LOG2_WIDTH-1:0] hdr_pay_soft_scale;
  logic hdr_pay_fault;

  mnr_rx_header #(
      .PAYLOAD(1'b1)
  ) u_header (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .ctl_hdr_start     (header_start),
      .ctl_hdr_last_frame(header_last_frame),
      .ctl_hdr_offset    (header_offset),
      .ctl_hdr_abort     (receive_stop),
      .front_hdr_lanes_p0(front_corr_lanes),
      .front_hdr_label_p0(front_corr_label),
      .front_hdr_phase_p0(front_trk_phase),
      .fp_hdr_weight_load(fp_hdr_weight_load),
      .fp_hdr_weight     (fp_hdr_weight),
      .hdr_ctl_busy      (),
      .hdr_ctl_result    (hdr_result),
      .hdr_ctl_fault     (),
      .hdr_ctl_soft_valid(),
      .hdr_ctl_soft      (),
      .hdr_pay_soft_valid(hdr_pay_soft_valid),
      .hdr_pay_soft      (hdr_pay_soft),
      .hdr_pay_soft_scale(hdr_pay_soft_scale),
      .hdr_pay_fault     (hdr_pay_fault),
      .hdr_trk_ref       (hdr_trk_ref),
      .hdr_trk_phase     (hdr_trk_phase)
  );

  // Payload decoder, started by a good header
  logic payload_start;
  logic payload_done;
  logic payload_ok;

  assign payload_start = hdr_result.done && rx_seq_event.header_ok;

  mnr_rx_payload u_payload (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .ctl_pay_start        (payload_start),
      .ctl_pay_length       (hdr_result.fields[PAYLOAD_LENGTH_WIDTH-1:0]),
      .ctl_pay_abort        (receive_stop),
      .hdr_pay_soft_valid_p0(hdr_pay_soft_valid),
      .hdr_pay_soft_p0      (hdr_pay_soft),
      .hdr_pay_soft_scale   (hdr_pay_soft_scale),
      .hdr_pay_fault        (hdr_pay_fault),
      .pay_ctl_busy         (),
      .pay_ctl_done         (payload_done),
      .pay_ctl_ok           (payload_ok),
      .pay_dma_byte_valid   (rx_dma_byte_valid),
      .pay_dma_byte         (rx_dma_byte)
  );

  // Estimate dump
  logic dump_read_start;
  logic dump_read_ready;
  logic dump_sts_read_start;
  logic dump_sts_read_ready;

  mnr_rx_dump u_dump (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .ctl_dump_start     (seq_rx_dump_start),
      .ctl_dump_sequence  (dump_sequence),
      .ctl_dump_abort     (seq_rx_abort),
      .dump_ctl_busy      (),
      .dump_ctl_done      (rx_seq_dump_done),
      .dump_eng_read_start(dump_read_start),
      .eng_dump_read_valid(eng_read_valid),
      .eng_dump_read_tap  (eng_read_tap),
      .eng_dump_read_word (eng_read_word),
      .dump_eng_read_ready(dump_read_ready),
      .dump_acc_read_start(dump_sts_read_start),
      .acc_dump_read_valid(sts_read_valid),
      .acc_dump_read_tap  (sts_read_tap),
      .acc_dump_read_word (sts_read_word),
      .dump_acc_read_ready(dump_sts_read_ready),
      .rx_dma_dump_valid  (rx_dma_dump_valid),
      .rx_dma_dump_word   (rx_dma_dump_word),
      .dma_rx_dump_ready  (dma_rx_dump_ready)
  );

  // Share the engines' read port, first path before dump
  assign read_ctl_request = fp_read_start || dump_read_start;
  assign read_eng_ready = fp_busy ? fp_read_ready : dump_read_ready;

  // Share the sequence read ports, check before dump
  assign sts_read_start = check_read_start || dump_sts_read_start;
  assign sts_read_ready = check_busy ? check_read_ready : dump_sts_read_ready;

  // Hold the notch frequencies from detection to the end of the reception
  assign ctl_front_notch_freeze = ctl_front_enable && !ctl_acq_enable;

  // Collect events and results
  mnr_rx_result #(
      .RATE_WIDTH(RATE_WIDTH)
  ) u_result (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_result_buf_len     (cfg.rx_buf_len),
      .seq_result_enable      (seq_rx_enable),
      .seq_result_reacquire   (seq_rx_reacquire),
      .ctl_result_event       (ctl_seq_event),
      .ctl_result_frames      (ctl_seq_frames),
      .ctl_result_unverified  (ctl_result_unverified),
      .delim_result_confirm   (delim_ctl_event.confirm),
      .sts_result_start       (sequence_start),
      .acq_result_rate_load   (acq_front_rate_load),
      .acq_result_carrier_rate(acq_front_carrier_rate),
      .trk_result_clock_rate  (trk_result_clock_rate),
      .trk_result_correction  (track_fp_correction),
      .agc_result_unverified  (agc_seq_unverified),
      .fp_result_data         (fp_result),
      .hdr_result_data        (hdr_result),
      .pay_result_done        (payload_done),
      .pay_result_ok          (payload_ok),
      .chk_result_done        (check_done),
      .chk_result_late        (check_late),
      .chk_result_early       (check_early),
      .chk_result_weak        (check_weak),
      .chk_result_tap         (check_tap),
      .chk_result_power       (check_power),
      .result_fp_known        (fp_known),
      .result_dump_sequence   (dump_sequence),
      .result_seq_event       (rx_seq_event),
      .result_seq_result      (rx_seq_result)
  );

endmodule
