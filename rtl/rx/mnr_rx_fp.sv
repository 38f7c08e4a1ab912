// First-path search

module mnr_rx_fp
  import mnr_pkg::*;
  import mnr_rx_engine_pkg::*;
  import mnr_rx_header_pkg::*;
  import mnr_rx_fp_fit_table_pkg::*;
#(
    parameter int ESTIMATE_WIDTH = EST_WIDTH,
    parameter int OPERAND_WIDTH  = 16
) (
    input logic clk,
    input logic rst_n,

    // The unit reads only its own fields of the configuration
    // verilator lint_off UNUSEDSIGNAL
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    input logic                         ctl_fp_start,
    input logic                         ctl_fp_abort,
    input logic        [TIME_WIDTH-1:0] ctl_fp_rmarker,
    input logic signed [          15:0] track_fp_correction,

    // Engine read ports of both antennas, one ready for both
    output logic                                           fp_eng_read_start,
    input  logic [NUM_ANTENNAS-1:0]                        eng_fp_read_valid,
    // Antenna 0 carries the tap, the lockstep checker compares the other
    // verilator lint_off UNUSEDSIGNAL
    input  logic [NUM_ANTENNAS-1:0][        TAP_WIDTH-1:0] eng_fp_read_tap,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [NUM_ANTENNAS-1:0][ENGINE_WORD_WIDTH-1:0] eng_fp_read_word,
    output logic                                           fp_eng_read_ready,

    output logic                             fp_hdr_weight_load,
    output rake_weights_t [NUM_ANTENNAS-1:0] fp_hdr_weight,

    output logic           fp_ctl_busy,
    output mnr_fp_result_t fp_ctl_result
);

  localparam int RESULT_POWER_WIDTH = $bits(fp_ctl_result.peak_power);
  localparam int POWER_WIDTH = 2 * OPERAND_WIDTH;
  localparam int ELEMENT_SHIFT = $clog2(SAMPLES_PER_ELEMENT);
  localparam int SUM_WIDTH = POWER_WIDTH + 7;
  localparam int NOISE_FACTOR_FRACTION_BITS = 4;
  localparam int PEAK_FRACTION_BITS = 8;
  localparam int LEVEL_WIDTH = POWER_WIDTH + PEAK_FRACTION_BITS;
  localparam int PLACE_WIDTH = TAP_WIDTH + 2;
  localparam int COUNT_WIDTH = 8;
  localparam int POINT_WIDTH = $clog2(FIT_POINTS);
  localparam int FIT_OFFSET_WIDTH = 4;

  typedef struct packed {
    logic signed [ESTIMATE_WIDTH-1:0] i;
    logic signed [ESTIMATE_WIDTH-1:0] q;
  } estimate_t;

  typedef enum logic [3:0] {
    FP_IDLE,
    FP_PEAK,
    FP_PLACE,
    FP_NOISE,
    FP_LEVEL,
    FP_EDGE,
    FP_CAPTURE,
    FP_FIT,
    FP_STAMP
  } fp_state_t;

  typedef struct packed {
    logic last;
    logic [TAP_WIDTH-1:0] tap;
    logic [POWER_WIDTH-1:0] power;
    logic member;
    logic [TAP_WIDTH-1:0] key;
    logic in_window;
    logic is_peak;
  } tap_record_t;

  typedef struct packed {
    logic last;
    logic [TAP_WIDTH-1:0] tap;
    logic [TAP_WIDTH-1:0] key;
    logic in_window;
    logic is_peak;
  } edge_record_t;

  fp_state_t state_q;
  logic [CODE_LEN_WIDTH-1:0] length;
  logic [TAP_WIDTH-1:0] taps_q;
  logic [TAP_WIDTH-1:0] weight_base_q;
  logic [TIME_WIDTH-1:0] rmarker_q;
  logic launch_q;
  logic receiving_q;
  logic accept_p0;
  logic last_p0;
  estimate_t [NUM_ANTENNAS-1:0] h_p0;
  logic power_valid_p0;
  logic power_last_p0;
  estimate_t [NUM_ANTENNAS-1:0] power_h_p0;
  logic flush;
  logic pass_end;
  logic start;

  logic signed [PLACE_WIDTH-1:0] weight_offset_p5;
  logic weight_tap_p5;
  logic power_valid_p5;
  logic power_last_p5;
  logic [TAP_WIDTH-1:0] power_tap_p5;
  estimate_t [NUM_ANTENNAS-1:0] power_h_p5;
  logic [POWER_WIDTH-1:0] power_p5;

  logic signed [PLACE_WIDTH-1:0] noise_distance_p5;
  logic signed [PLACE_WIDTH-1:0] window_distance_p5;
  tap_record_t record_p5;
  logic valid_p6;
  tap_record_t record_p6;
  logic valid_p7;
  edge_record_t record_p7;
  logic above_p7;
  logic above_early_p7;

  logic [POWER_WIDTH-1:0] peak_q;
  logic [TAP_WIDTH-1:0] peak_tap_q;
  logic signed [PLACE_WIDTH-1:0] noise_start_q;
  logic signed [PLACE_WIDTH-1:0] window_start_q;
  logic [TAP_WIDTH-1:0] window_taps_q;
  logic [COUNT_WIDTH-1:0] noise_count_q;
  logic [POWER_WIDTH-1:0] floor_q;
  logic level_ready;
  logic [LEVEL_WIDTH-1:0] noise_level_q;
  logic [LEVEL_WIDTH-1:0] peak_level_q;
  logic [LEVEL_WIDTH-1:0] early_level_q;

  logic found_q;
  logic [TAP_WIDTH-1:0] best_key_q;
  logic [TAP_WIDTH-1:0] best_tap_q;
  logic candidate_p7;
  logic early_found_q;
  logic [TAP_WIDTH-1:0] early_key_q;
  logic [TAP_WIDTH-1:0] early_tap_q;
  logic candidate_early_p7;

  estimate_t [FIT_WINDOW_TAPS-1:0][NUM_ANTENNAS-1:0] window_h;

  logic fit_start_q;
  logic fit_done;
  logic [POINT_WIDTH-1:0] fit_point;
  logic signed [FIT_OFFSET_WIDTH-1:0] fit_offset;
  // The path count is kept for the checker and for debug
  // verilator lint_off UNUSEDSIGNAL
  logic fit_two_paths;
  // verilator lint_on UNUSEDSIGNAL
  logic [POWER_WIDTH-1:0] fit_residual;
  logic stamp_start_q;
  logic [TAP_WIDTH-1:0] fp_tap_q;
  logic [UNIT_FRACTION_WIDTH-1:0] fp_fraction_q;
  logic [POWER_WIDTH-1:0] fp_power_q;
  logic [POWER_WIDTH-1:0] fit_residual_q;
  estimate_t [NUM_ANTENNAS-1:0] fp_h_q;
  logic stamp_done;
  logic [$bits(fp_ctl_result.angle)-1:0] stamp_angle;
  logic [TIME_WIDTH-1:0] stamp_timestamp;

  // Derive the estimate length
  assign length = (cfg.code_len < CODE_LEN_WIDTH'(CODE_LEN_MIN)) ? CODE_LEN_WIDTH'(CODE_LEN_MIN) : cfg.code_len;

  assign start = ctl_fp_start && (state_q == FP_IDLE);
  assign flush = ctl_fp_abort || start;

  // Accept a word only when both antennas offer it
  assign accept_p0 = receiving_q && (&eng_fp_read_valid);
  assign fp_eng_read_ready = accept_p0;
  assign last_p0 = (eng_fp_read_tap[0] == taps_q - 1'b1);
  assign fp_eng_read_start = launch_q;

  always_comb begin
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      h_p0[a].i = eng_fp_read_word[a][2*EST_WIDTH-1-:ESTIMATE_WIDTH];
      h_p0[a].q = eng_fp_read_word[a][EST_WIDTH-1-:ESTIMATE_WIDTH];
    end
  end

  // Feed the stream, or the first-path tap once more for its power
  // The window keeps no powers, so the stamp step sends H at the first path
  // through the idle power pipeline. Its power arrives long before the angle.
  assign power_valid_p0 = accept_p0 || stamp_start_q;
  assign power_last_p0 = accept_p0 && last_p0;
  assign power_h_p0 = stamp_start_q ? fp_h_q : h_p0;

  mnr_rx_fp_power #(
      .estimate_t (estimate_t),
      .POWER_WIDTH(POWER_WIDTH)
  ) u_power (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_power_shift  (cfg.fp_shift),
      .fp_power_flush   (flush),
      .fp_power_valid_p0(power_valid_p0),
      .fp_power_last_p0 (power_last_p0),
      .fp_power_tap_p0  (eng_fp_read_tap[0]),
      .fp_power_h_p0    (power_h_p0),
      .power_fp_valid_p5(power_valid_p5),
      .power_fp_last_p5 (power_last_p5),
      .power_fp_tap_p5  (power_tap_p5),
      .power_fp_h_p5    (power_h_p5),
      .power_fp_power_p5(power_p5)
  );

  // Scale the RAKE weights from the taps of the peak pass
  always_comb begin
    weight_offset_p5 = PLACE_WIDTH'(power_tap_p5) - PLACE_WIDTH'(weight_base_q);
    if (weight_offset_p5 < 0) begin
      weight_offset_p5 = weight_offset_p5 + PLACE_WIDTH'(taps_q);
    end
    weight_tap_p5 = power_valid_p5 && (state_q == FP_PEAK)
        && (weight_offset_p5 < PLACE_WIDTH'(RAKE_TAPS));
  end

  mnr_rx_fp_weight #(
      .estimate_t(estimate_t)
  ) u_weight (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_weight_rake_shift(cfg.rake_shift),
      .fp_weight_clear      (start),
      .fp_weight_abort      (ctl_fp_abort),
      .fp_weight_valid_p0   (weight_tap_p5),
      .fp_weight_index_p0   (weight_offset_p5[RAKE_INDEX_WIDTH-1:0]),
      .fp_weight_h_p0       (power_h_p5),
      .fp_weight_scale      ((state_q == FP_PEAK) && pass_end && !ctl_fp_abort),
      .weight_hdr_load      (fp_hdr_weight_load),
      .weight_hdr_weight    (fp_hdr_weight)
  );

  // Place each tap against the noise span and the search window
  always_comb begin
    noise_distance_p5 = PLACE_WIDTH'(power_tap_p5) - noise_start_q;
    if (noise_distance_p5 < 0) begin
      noise_distance_p5 = noise_distance_p5 + PLACE_WIDTH'(taps_q);
    end
    window_distance_p5 = PLACE_WIDTH'(power_tap_p5) - window_start_q;
    if (window_distance_p5 < 0) begin
      window_distance_p5 = window_distance_p5 + PLACE_WIDTH'(taps_q);
    end
    record_p5.last = power_last_p5;
    record_p5.tap = power_tap_p5;
    record_p5.power = power_p5;
    record_p5.member = noise_distance_p5 < PLACE_WIDTH'(noise_count_q);
    record_p5.key = window_distance_p5[TAP_WIDTH-1:0];
    record_p5.in_window = window_distance_p5 < PLACE_WIDTH'(window_taps_q);
    record_p5.is_peak = (power_tap_p5 == peak_tap_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p6 <= 1'b0;
      valid_p7 <= 1'b0;
    end else if (flush) begin
      valid_p6 <= 1'b0;
      valid_p7 <= 1'b0;
    end else begin
      valid_p6 <= power_valid_p5;
      valid_p7 <= valid_p6;
    end
  end

  always_ff @(posedge clk) begin
    if (power_valid_p5) begin
      record_p6 <= record_p5;
    end
  end

  // Compare against both levels
  always_ff @(posedge clk) begin
    if (valid_p6) begin
      record_p7.last <= record_p6.last;
      record_p7.tap <= record_p6.tap;
      record_p7.key <= record_p6.key;
      record_p7.in_window <= record_p6.in_window;
      record_p7.is_peak <= record_p6.is_peak;
      above_p7 <= (LEVEL_WIDTH'({record_p6.power, NOISE_FACTOR_FRACTION_BITS'(0)}) > noise_level_q)
          && ({record_p6.power, PEAK_FRACTION_BITS'(0)} > peak_level_q);
      above_early_p7 <= (LEVEL_WIDTH'({record_p6.power, NOISE_FACTOR_FRACTION_BITS'(0)}) > noise_level_q)
          && ({record_p6.power, PEAK_FRACTION_BITS'(0)} > early_level_q);
    end
  end

  assign pass_end = valid_p7 && record_p7.last;

  // Keep the peak, earliest on a tie
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q <= '0;
      peak_tap_q <= '0;
    end else if (valid_p6 && (state_q == FP_PEAK) && ((record_p6.tap == '0) || (record_p6.power > peak_q))) begin
      peak_q <= record_p6.power;
      peak_tap_q <= record_p6.tap;
    end
  end

  // Track the earliest candidate
  // The peak tap is always a candidate and is the last tap of the window, so
  // any tap above both levels inside the window wins over it.
  assign candidate_p7 = (record_p7.in_window && above_p7) || record_p7.is_peak;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q <= 1'b0;
    end else if (flush || (state_q == FP_LEVEL)) begin
      found_q <= 1'b0;
    end else if (valid_p7 && (state_q == FP_EDGE) && candidate_p7) begin
      found_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p7 && (state_q == FP_EDGE) && candidate_p7 && (!found_q || (record_p7.key < best_key_q))) begin
      best_key_q <= record_p7.key;
      best_tap_q <= record_p7.tap;
    end
  end

  // Track the earliest tap above the early level for the sequence check
  assign candidate_early_p7 = (record_p7.in_window && above_early_p7) || record_p7.is_peak;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_found_q <= 1'b0;
    end else if (flush || (state_q == FP_LEVEL)) begin
      early_found_q <= 1'b0;
    end else if (valid_p7 && (state_q == FP_EDGE) && candidate_early_p7) begin
      early_found_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p7 && (state_q == FP_EDGE) && candidate_early_p7
        && (!early_found_q || (record_p7.key < early_key_q))) begin
      early_key_q <= record_p7.key;
      early_tap_q <= record_p7.tap;
    end
  end

  // Capture the fit window around the leading edge
  mnr_rx_fp_window #(
      .estimate_t(estimate_t)
  ) u_window (
      .clk                 (clk),
      .fp_window_taps      (taps_q),
      .fp_window_edge_tap  (best_tap_q),
      .fp_window_locate    ((state_q == FP_CAPTURE) && launch_q),
      .fp_window_valid_p5  (power_valid_p5),
      .fp_window_tap_p5    (power_tap_p5),
      .fp_window_h_p5      (power_h_p5),
      .fp_window_write_p6  (valid_p6 && (state_q == FP_CAPTURE)),
      .fp_window_fit_done  (fit_done),
      .fp_window_fit_point (fit_point),
      .fp_window_fit_offset(fit_offset),
      .window_fit_taps     (window_h),
      .window_fp_tap       (fp_tap_q),
      .window_fp_fraction  (fp_fraction_q),
      .window_fp_h         (fp_h_q)
  );

  // Pass sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FP_IDLE;
      launch_q <= 1'b0;
      receiving_q <= 1'b0;
      fit_start_q <= 1'b0;
      stamp_start_q <= 1'b0;
    end else if (ctl_fp_abort) begin
      state_q <= FP_IDLE;
      launch_q <= 1'b0;
      receiving_q <= 1'b0;
      fit_start_q <= 1'b0;
      stamp_start_q <= 1'b0;
    end else begin
      launch_q <= 1'b0;
      fit_start_q <= 1'b0;
      stamp_start_q <= 1'b0;
      if (accept_p0 && last_p0) begin
        receiving_q <= 1'b0;
      end
      case (state_q)
        FP_IDLE: begin
          if (start) begin
            state_q <= FP_PEAK;
            launch_q <= 1'b1;
            receiving_q <= 1'b1;
          end
        end
        FP_PEAK: begin
          if (pass_end) begin
            state_q <= FP_PLACE;
          end
        end
        FP_PLACE: begin
          if ((noise_start_q < PLACE_WIDTH'(taps_q)) && (window_start_q >= 0)
              && (window_start_q < PLACE_WIDTH'(taps_q))) begin
            state_q <= FP_NOISE;
            launch_q <= 1'b1;
            receiving_q <= 1'b1;
          end
        end
        FP_NOISE: begin
          if (pass_end) begin
            state_q <= FP_LEVEL;
          end
        end
        FP_LEVEL: begin
          if (level_ready) begin
            state_q <= FP_EDGE;
            launch_q <= 1'b1;
            receiving_q <= 1'b1;
          end
        end
        FP_EDGE: begin
          if (pass_end) begin
            state_q <= FP_CAPTURE;
            launch_q <= 1'b1;
            receiving_q <= 1'b1;
          end
        end
        FP_CAPTURE: begin
          if (pass_end) begin
            state_q <= FP_FIT;
            fit_start_q <= 1'b1;
          end
        end
        FP_FIT: begin
          if (fit_done) begin
            state_q <= FP_STAMP;
            stamp_start_q <= 1'b1;
          end
        end
        FP_STAMP: begin
          if (stamp_done) begin
            state_q <= FP_IDLE;
          end
        end
        default: state_q <= FP_IDLE;
      endcase
    end
  end

  // Capture the frame constants at the start
  always_ff @(posedge clk) begin
    if (start) begin
      taps_q <= TAP_WIDTH'({length, ELEMENT_SHIFT'(0)});
      rmarker_q <= ctl_fp_rmarker;
      if (cfg.p_ref < TAP_WIDTH'(RAKE_LEAD)) begin
        weight_base_q <= cfg.p_ref + TAP_WIDTH'({length, ELEMENT_SHIFT'(0)}) - TAP_WIDTH'(RAKE_LEAD);
      end else begin
        weight_base_q <= cfg.p_ref - TAP_WIDTH'(RAKE_LEAD);
      end
    end
  end

  // Reduce the noise start and the window start below 8L
  // The noise offset can exceed several estimates, so the start is reduced by
  // one subtraction a clock, at most nine clocks for L = 31.
  always_ff @(posedge clk) begin
    if ((state_q == FP_PEAK) && pass_end) begin
      noise_start_q <= PLACE_WIDTH'(peak_tap_q) + PLACE_WIDTH'(cfg.fp_noise_offset);
      noise_count_q <= COUNT_WIDTH'(1) << cfg.fp_noise_log2;
      if (cfg.fp_window > taps_q) begin
        window_taps_q  <= taps_q;
        window_start_q <= PLACE_WIDTH'(peak_tap_q) + PLACE_WIDTH'(1) - PLACE_WIDTH'(taps_q);
      end else begin
        window_taps_q  <= cfg.fp_window;
        window_start_q <= PLACE_WIDTH'(peak_tap_q) + PLACE_WIDTH'(1) - PLACE_WIDTH'(cfg.fp_window);
      end
    end else if (state_q == FP_PLACE) begin
      if (noise_start_q >= PLACE_WIDTH'(taps_q)) begin
        noise_start_q <= noise_start_q - PLACE_WIDTH'(taps_q);
      end
      if (window_start_q < 0) begin
        window_start_q <= window_start_q + PLACE_WIDTH'(taps_q);
      end else if (window_start_q >= PLACE_WIDTH'(taps_q)) begin
        window_start_q <= window_start_q - PLACE_WIDTH'(taps_q);
      end
    end
  end

  // Form the floor and the three levels
  mnr_rx_fp_level #(
      .POWER_WIDTH(POWER_WIDTH),
      .SUM_WIDTH  (SUM_WIDTH),
      .LEVEL_WIDTH(LEVEL_WIDTH)
  ) u_level (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_level_noise_log2    (cfg.fp_noise_log2),
      .cfg_level_noise_factor  (cfg.fp_noise_factor),
      .cfg_level_peak_fraction (cfg.fp_peak_fraction),
      .cfg_level_early_fraction(cfg.tamper_early_fraction),
      .fp_level_clear          (state_q == FP_PLACE),
      .fp_level_noise          (state_q == FP_NOISE),
      .fp_level_form           (state_q == FP_LEVEL),
      .fp_level_add_p6         (valid_p6 && (state_q == FP_NOISE) && record_p6.member),
      .fp_level_power_p6       (record_p6.power),
      .fp_level_peak           (peak_q),
      .level_fp_ready          (level_ready),
      .level_fp_floor          (floor_q),
      .level_fp_noise          (noise_level_q),
      .level_fp_peak           (peak_level_q),
      .level_fp_early          (early_level_q)
  );

  // Fit the pulse shape
  mnr_rx_fp_fit #(
      .estimate_t  (estimate_t),
      .POWER_WIDTH (POWER_WIDTH),
      .SCALED_WIDTH(OPERAND_WIDTH)
  ) u_fit (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_fit_shift   (cfg.fp_shift),
      .fp_fit_flush    (flush),
      .fp_fit_start    (fit_start_q),
      .fp_fit_window   (window_h),
      .fp_fit_floor    (floor_q),
      .fit_fp_done     (fit_done),
      .fit_fp_point    (fit_point),
      .fit_fp_offset   (fit_offset),
      .fit_fp_two_paths(fit_two_paths),
      .fit_fp_residual (fit_residual)
  );

  always_ff @(posedge clk) begin
    if (fit_done) begin
      fit_residual_q <= fit_residual;
    end
  end

  always_ff @(posedge clk) begin
    if (power_valid_p5 && (state_q == FP_STAMP)) begin
      fp_power_q <= power_p5;
    end
  end

  // Take the angle and stamp the first path
  mnr_rx_fp_stamp #(
      .estimate_t(estimate_t),
      .NORM_WIDTH(OPERAND_WIDTH)
  ) u_stamp (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fp_stamp_flush       (flush),
      .fp_stamp_start       (stamp_start_q),
      .fp_stamp_tap         (fp_tap_q),
      .fp_stamp_p_ref       (cfg.p_ref),
      .fp_stamp_frame_taps  (taps_q),
      .fp_stamp_fraction    (fp_fraction_q),
      .fp_stamp_h           (fp_h_q),
      .fp_stamp_rmarker     (rmarker_q),
      .fp_stamp_correction  (track_fp_correction),
      .fp_stamp_ant_delay   (cfg.rx_ant_delay),
      .fp_stamp_angle_offset(cfg.angle_offset),
      .stamp_fp_done        (stamp_done),
      .stamp_fp_angle       (stamp_angle),
      .stamp_fp_timestamp   (stamp_timestamp)
  );

  // Publish the result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_ctl_result <= '0;
    end else begin
      fp_ctl_result.done <= stamp_done && (state_q == FP_STAMP) && !ctl_fp_abort;
      if (stamp_done && (state_q == FP_STAMP) && !ctl_fp_abort) begin
        fp_ctl_result.tap <= fp_tap_q;
        fp_ctl_result.fraction <= fp_fraction_q;
        fp_ctl_result.edge_tap <= best_tap_q;
        fp_ctl_result.early_tap <= early_tap_q;
        fp_ctl_result.peak_tap <= peak_tap_q;
        fp_ctl_result.peak_power <= RESULT_POWER_WIDTH'(peak_q);
        fp_ctl_result.noise_power <= RESULT_POWER_WIDTH'(floor_q);
        fp_ctl_result.fp_power <= RESULT_POWER_WIDTH'(fp_power_q);
        fp_ctl_result.fit_residual <= RESULT_POWER_WIDTH'(fit_residual_q);
        fp_ctl_result.angle <= stamp_angle;
        fp_ctl_result.timestamp <= stamp_timestamp;
      end
    end
  end

  assign fp_ctl_busy = (state_q != FP_IDLE);

endmodule
