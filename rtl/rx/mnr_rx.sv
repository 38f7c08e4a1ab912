// Receive path

module mnr_rx
  import mnr_pkg::*;
  import mnr_rx_engine_pkg::*;
  import mnr_rx_header_pkg::*;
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

    input  logic           seq_rx_enable,
    input  logic           seq_rx_reacquire,
    input  logic           seq_rx_dump_start,
    input  logic           seq_rx_abort,
    output mnr_rx_event_t  rx_seq_event,
    output mnr_rx_result_t rx_seq_result,
    output logic           rx_seq_dump_done,

    output logic                      rx_dma_dump_valid,
    output logic [AXI_DATA_WIDTH-1:0] rx_dma_dump_word,
    input  logic                      dma_rx_dump_ready,
    output logic                      rx_dma_byte_valid,
    output logic [               7:0] rx_dma_byte
);

  localparam int RateWidth = 32;
  localparam int PowerWidth = 32;
  localparam int ClipCountWidth = 17;

  // Front end
  logic ctl_front_enable;
  logic acq_front_rate_load;
  logic [RateWidth-1:0] acq_front_carrier_rate;
  logic [RateWidth-1:0] acq_front_clock_rate;
  logic acq_front_jump;
  logic [TAP_WIDTH-1:0] acq_front_jump_offset;
  logic [FRAME_WIDTH-1:0] delim_front_lookup_frame;
  logic [TIME_WIDTH-1:0] front_delim_boundary_time;
  mnr_lanes_t [NUM_ANTENNAS-1:0] front_corr_lanes;
  mnr_label_bundle_t front_corr_label;
  logic [NUM_ANTENNAS-1:0] front_agc_window_done;
  logic [NUM_ANTENNAS-1:0] front_agc_window_settle;
  logic [NUM_ANTENNAS-1:0][PowerWidth-1:0] front_agc_power;
  logic [NUM_ANTENNAS-1:0][ClipCountWidth-1:0] front_agc_clip_count;

  mnr_rx_front u_front (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .seq_front_time_p0         (time_now),
      .ctl_front_enable_p0       (ctl_front_enable),
      .rf_front_settle_p0        (rf_rx_settle),
      .adc_front_sample_p0       (adc_rx_sample),
      .trk_front_carrier_load_p0 (acq_front_rate_load),
      .trk_front_carrier_rate_p0 (acq_front_carrier_rate),
      .trk_front_clock_load_p0   (acq_front_rate_load),
      .trk_front_clock_rate_p0   (acq_front_clock_rate),
      .trk_front_jump_p0         (acq_front_jump),
      .trk_front_jump_offset_p0  (acq_front_jump_offset),
      .dlm_front_frame_p0        (delim_front_lookup_frame),
      .front_dlm_boundary_hit_p1 (),
      .front_dlm_boundary_time_p1(front_delim_boundary_time),
      .front_corr_lanes_p9       (front_corr_lanes),
      .front_corr_label_p9       (front_corr_label),
      .front_agc_window_done_q   (front_agc_window_done),
      .front_agc_window_settle_q (front_agc_window_settle),
      .front_agc_power_q         (front_agc_power),
      .front_agc_clip_count_q    (front_agc_clip_count)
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

  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : g_antenna
    mnr_rx_corr u_corr (
        .clk                (clk),
        .rst_n              (rst_n),
        .cfg                (cfg),
        .reg_corr_code      (regs_rx_code),
        .front_corr_lanes_p0(front_corr_lanes[antenna]),
        .front_corr_label_p0(front_corr_label),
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
  logic ctl_agc_stopped;
  logic [SYMBOL_COUNT_WIDTH-1:0] ctl_seq_frames;
  logic read_ctl_request;
  logic ctl_acq_enable;
  logic ctl_acq_start;
  logic ctl_acq_accept;
  logic [FRAME_WIDTH-1:0] ctl_acq_frame;
  logic acq_ctl_done;
  mnr_acq_result_t acq_ctl_result;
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
      .front_ctl_label         (front_corr_label),
      .front_ctl_sample_valid  (front_corr_lanes[0].valid),
      .agc_ctl_step            (agc_ctl_step),
      .ctl_agc_stopped         (ctl_agc_stopped),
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
      .ctl_delim_enable        (ctl_delim_enable),
      .ctl_delim_start         (ctl_delim_start),
      .ctl_delim_start_frame   (ctl_delim_start_frame),
      .delim_ctl_decision      (delim_ctl_decision),
      .delim_ctl_decision_frame(delim_ctl_decision_frame),
      .delim_ctl_event         (delim_ctl_event)
  );

  // Gain control
  // The controller restarts on every step, so the forced flag is left unread.
  // verilator lint_off UNUSEDSIGNAL
  logic agc_ctl_forced;
  // verilator lint_on UNUSEDSIGNAL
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
  logic receive_stop;

  assign receive_stop = !seq_rx_enable;

  mnr_rx_fp u_fp (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .ctl_fp_start      (delim_ctl_event.confirm),
      .ctl_fp_abort      (receive_stop),
      .ctl_fp_rmarker    (delim_ctl_event.rmarker),
      .fp_eng_read_start (fp_read_start),
      .eng_fp_read_valid (eng_read_valid),
      .eng_fp_read_tap   (eng_read_tap),
      .eng_fp_read_word  (eng_read_word),
      .fp_eng_read_ready (fp_read_ready),
      .fp_hdr_weight_load(fp_hdr_weight_load),
      .fp_hdr_weight     (fp_hdr_weight),
      .fp_ctl_busy       (fp_busy),
      .fp_ctl_result     (fp_result)
  );

  // Header demodulator, followed by the payload periods
  mnr_header_result_t hdr_result;
  logic hdr_pay_soft_valid;
  logic signed [SOFT_WIDTH-1:0] hdr_pay_soft;
  logic hdr_pay_fault;

  mnr_rx_header #(
      .PAYLOAD(1'b1)
  ) u_header (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .ctl_hdr_start     (delim_ctl_event.confirm),
      .ctl_hdr_last_frame(delim_ctl_event.last_frame),
      .ctl_hdr_abort     (receive_stop),
      .front_hdr_lanes_p0(front_corr_lanes),
      .front_hdr_label_p0(front_corr_label),
      .fp_hdr_weight_load(fp_hdr_weight_load),
      .fp_hdr_weight     (fp_hdr_weight),
      .hdr_ctl_busy      (),
      .hdr_ctl_result    (hdr_result),
      .hdr_ctl_fault     (),
      .hdr_ctl_soft_valid(),
      .hdr_ctl_soft      (),
      .hdr_pay_soft_valid(hdr_pay_soft_valid),
      .hdr_pay_soft      (hdr_pay_soft),
      .hdr_pay_fault     (hdr_pay_fault)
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

  mnr_rx_dump u_dump (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .ctl_dump_start     (seq_rx_dump_start),
      .ctl_dump_abort     (seq_rx_abort),
      .dump_ctl_busy      (),
      .dump_ctl_done      (rx_seq_dump_done),
      .dump_eng_read_start(dump_read_start),
      .eng_dump_read_valid(eng_read_valid),
      .eng_dump_read_tap  (eng_read_tap),
      .eng_dump_read_word (eng_read_word),
      .dump_eng_read_ready(dump_read_ready),
      .rx_dma_dump_valid  (rx_dma_dump_valid),
      .rx_dma_dump_word   (rx_dma_dump_word),
      .dma_rx_dump_ready  (dma_rx_dump_ready)
  );

  // Share the engines' read port, first path before dump
  assign read_ctl_request = fp_read_start || dump_read_start;
  assign read_eng_ready   = fp_busy ? fp_read_ready : dump_read_ready;

  // Collect events and results
  logic header_length_ok;
  logic result_valid;

  assign header_length_ok = {1'b0, hdr_result.fields[PAYLOAD_LENGTH_WIDTH-1:0]} <= cfg.rx_buf_len;

  always_comb begin
    rx_seq_event = ctl_seq_event;
    rx_seq_event.header_done = hdr_result.done;
    rx_seq_event.header_ok = hdr_result.done && hdr_result.crc_ok && header_length_ok;
    rx_seq_event.fp_done = result_valid;
  end

  // Hold the early results
  logic enable_q;
  logic [HEADER_FIELD_BITS-1:0] header_q;
  logic header_ok_q;
  logic header_seen_q;
  logic fp_seen_q;
  logic payload_seen_q;
  logic payload_ok_q;
  logic published_q;
  logic [SYMBOL_COUNT_WIDTH-1:0] frames_q;
  logic [RateWidth-1:0] carrier_rate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= seq_rx_enable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_q <= '0;
      header_ok_q <= 1'b0;
      header_seen_q <= 1'b0;
      fp_seen_q <= 1'b0;
      payload_seen_q <= 1'b0;
      payload_ok_q <= 1'b0;
      published_q <= 1'b0;
      frames_q <= '0;
      carrier_rate_q <= '0;
    end else if (seq_rx_enable && !enable_q) begin
      header_q <= '0;
      header_ok_q <= 1'b0;
      header_seen_q <= 1'b0;
      fp_seen_q <= 1'b0;
      payload_seen_q <= 1'b0;
      payload_ok_q <= 1'b0;
      published_q <= 1'b0;
      frames_q <= '0;
      carrier_rate_q <= '0;
    end else begin
      if (payload_done) begin
        payload_seen_q <= 1'b1;
        payload_ok_q   <= payload_ok;
      end
      if (result_valid) begin
        published_q <= 1'b1;
      end
      if (hdr_result.done) begin
        header_q <= hdr_result.fields;
        header_ok_q <= rx_seq_event.header_ok;
        header_seen_q <= 1'b1;
      end
      if (fp_result.done) begin
        fp_seen_q <= 1'b1;
      end
      if (delim_ctl_event.confirm) begin
        frames_q <= ctl_seq_frames;
      end
      if (acq_front_rate_load) begin
        carrier_rate_q <= acq_front_carrier_rate;
      end
    end
  end

  // Publish once the first path, the header and any payload are done
  // The registers take the whole result on the valid pulse, and PAYLOAD_OK must
  // be in it, so a good header waits for the end of its payload. The first path
  // normally ends long before the header.
  logic fp_known;
  logic header_failed;
  logic payload_known;

  assign fp_known = fp_result.done || fp_seen_q;
  assign header_failed = (hdr_result.done && !rx_seq_event.header_ok) ||
      (header_seen_q && !header_ok_q);
  assign payload_known = payload_done || payload_seen_q;
  assign result_valid = !published_q && fp_known && (header_failed || payload_known);

  always_comb begin
    rx_seq_result = '0;
    rx_seq_result.valid = result_valid;
    rx_seq_result.header_ok = hdr_result.done ? rx_seq_event.header_ok : header_ok_q;
    rx_seq_result.header = hdr_result.done ? hdr_result.fields : header_q;
    rx_seq_result.payload_ok = payload_done ? payload_ok : payload_ok_q;
    rx_seq_result.timestamp = fp_result.timestamp;
    rx_seq_result.fp_tap = fp_result.tap;
    rx_seq_result.fp_fraction = fp_result.fraction;
    rx_seq_result.peak_power = fp_result.peak_power;
    rx_seq_result.noise_power = fp_result.noise_power;
    rx_seq_result.frames = frames_q;
    rx_seq_result.angle = fp_result.angle;
    rx_seq_result.carrier_rate = carrier_rate_q;
    rx_seq_result.unverified = agc_seq_unverified;
  end

endmodule
