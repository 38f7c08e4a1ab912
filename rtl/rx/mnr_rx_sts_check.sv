// Sequence first path and consistency check

module mnr_rx_sts_check
  import mnr_pkg::*;
  import mnr_rx_sts_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The unit reads only its own fields of the configuration
    // verilator lint_off UNUSEDSIGNAL
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic [2*CODE_LEN_MAX-1:0] regs_chk_code,

    input logic                          ctl_chk_start,
    input logic                          ctl_chk_abort,
    input logic [SYMBOL_COUNT_WIDTH-1:0] ctl_chk_frames,

    input logic                       fp_chk_known,
    input logic [      TAP_WIDTH-1:0] fp_chk_tap,
    input logic [      TAP_WIDTH-1:0] fp_chk_early_tap,
    input logic [STS_POWER_WIDTH-1:0] fp_chk_power,

    input logic acc_chk_done,

    // Read streams of both antennas, one ready for both
    output logic                                            chk_acc_read_start,
    input  logic      [NUM_ANTENNAS-1:0]                    acc_chk_read_valid,
    // Antenna 0 carries the tap, the checker compares the other
    // verilator lint_off UNUSEDSIGNAL
    input  logic      [NUM_ANTENNAS-1:0][STS_TAP_WIDTH-1:0] acc_chk_read_tap,
    // verilator lint_on UNUSEDSIGNAL
    input  mnr_iq23_t [NUM_ANTENNAS-1:0]                    acc_chk_read_word,
    output logic                                            chk_acc_read_ready,

    output logic                       chk_ctl_busy,
    output logic                       chk_ctl_done,
    output logic                       chk_ctl_late,
    output logic                       chk_ctl_early,
    output logic                       chk_ctl_weak,
    output logic [      TAP_WIDTH-1:0] chk_ctl_tap,
    output logic [STS_POWER_WIDTH-1:0] chk_ctl_power
);

  localparam int ELEMENT_SHIFT = $clog2(SAMPLES_PER_ELEMENT);
  localparam int PLACE_WIDTH = TAP_WIDTH + 3;
  localparam int SUM_WIDTH = STS_POWER_WIDTH + STS_TAP_WIDTH;
  localparam int FACTOR_WIDTH = 8;
  localparam int LEVEL_WIDTH = STS_POWER_WIDTH + FACTOR_WIDTH;
  localparam int COUNT_WIDTH = STS_TAP_WIDTH + 1;
  localparam logic [FACTOR_WIDTH-1:0] EARLY_NOISE_FACTOR = 8'd192;
  localparam logic [4:0] POWER_SHIFT = 5'(STS_POWER_SHIFT);

  typedef enum logic [3:0] {
    CHK_IDLE,
    CHK_WAIT,
    CHK_PEAK,
    CHK_FLOOR,
    CHK_PRODUCTS,
    CHK_LEVELS,
    CHK_EDGE,
    CHK_PLACE,
    CHK_DISTANCE,
    CHK_DECIDE
  } chk_state_t;

  typedef enum logic [1:0] {
    LEVEL_NOISE,
    LEVEL_EARLY_NOISE,
    LEVEL_PEAK,
    LEVEL_EARLY
  } level_t;

  chk_state_t state_q;
  logic [CODE_LEN_WIDTH-1:0] length;
  logic start;
  logic flush;
  logic launch_q;
  logic receiving_q;
  logic accept_p0;
  logic last_p0;
  logic pass_end;

  // Frame constants
  logic [TAP_WIDTH-1:0] taps_q;
  logic [TAP_WIDTH-1:0] half_taps_q;
  logic [TAP_WIDTH-1:0] p_ref_q;
  logic [TAP_WIDTH-1:0] offset_q;
  logic [COUNT_WIDTH-1:0] noise_count_q;

  // Preamble first path on the sequence taps
  logic acc_done_q;
  logic target_loaded_q;
  logic signed [PLACE_WIDTH-1:0] target_q;
  logic target_reduced;
  logic signed [PLACE_WIDTH-1:0] early_target_q;
  logic early_target_reduced;

  // Power stream
  mnr_iq27_t [NUM_ANTENNAS-1:0] h_p0;
  logic power_valid_p5;
  logic power_last_p5;
  // Sequence taps use only the low bits of the pipeline's tap field
  // verilator lint_off UNUSEDSIGNAL
  logic [TAP_WIDTH-1:0] power_tap_p5;
  // verilator lint_on UNUSEDSIGNAL
  logic [STS_POWER_WIDTH-1:0] power_p5;
  logic [STS_TAP_WIDTH-1:0] u_p5;

  // Search state
  logic [STS_POWER_WIDTH-1:0] peak_q;
  logic [STS_TAP_WIDTH-1:0] peak_tap_q;
  logic [SUM_WIDTH-1:0] sum_q;
  logic [STS_POWER_WIDTH-1:0] floor_q;
  logic [STS_POWER_WIDTH-1:0] target_power_q;
  logic target_power_valid;
  logic [STS_TAP_WIDTH-1:0] window_start_q;
  logic window_empty_q;
  logic in_window_p5;
  logic found_q;
  logic [STS_TAP_WIDTH-1:0] first_q;
  logic early_found_q;
  logic [STS_TAP_WIDTH-1:0] early_first_q;

  // Levels, formed one after another on one multiplier
  logic [LEVEL_WIDTH-1:0] noise_level_q;
  logic [LEVEL_WIDTH-1:0] early_noise_level_q;
  logic [LEVEL_WIDTH-1:0] peak_level_q;
  logic [LEVEL_WIDTH-1:0] early_level_q;
  level_t level_q;
  level_t operand_level;
  logic products_start_q;
  logic level_start;
  logic [FACTOR_WIDTH-1:0] level_factor;
  logic [STS_POWER_WIDTH-1:0] level_value;
  logic level_done;
  logic [LEVEL_WIDTH-1:0] level_product;

  // Result
  logic signed [PLACE_WIDTH-1:0] frame_tap_q;
  logic frame_tap_reduced;
  logic signed [PLACE_WIDTH-1:0] distance_q;
  logic signed [PLACE_WIDTH-1:0] early_distance_q;
  logic scale_done;
  logic scale_seen_q;
  logic scale_weak;
  logic placed_q;

  assign length = (cfg.code_len < CODE_LEN_WIDTH'(CODE_LEN_MIN)) ?
      CODE_LEN_WIDTH'(CODE_LEN_MIN) : cfg.code_len;

  assign start = ctl_chk_start && (cfg.sts_pulses != '0);
  assign flush = ctl_chk_abort || start;

  // Capture the frame constants
  always_ff @(posedge clk) begin
    if (start) begin
      taps_q <= TAP_WIDTH'({length, ELEMENT_SHIFT'(0)});
      half_taps_q <= TAP_WIDTH'({length, 2'b00});
      p_ref_q <= cfg.p_ref;
      offset_q <= cfg.sts_offset;
      noise_count_q <= COUNT_WIDTH'(1) << cfg.fp_noise_log2;
    end
  end

  // Note the end of the accumulation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_done_q <= 1'b0;
    end else if (flush) begin
      acc_done_q <= 1'b0;
    end else if (acc_chk_done) begin
      acc_done_q <= 1'b1;
    end
  end

  // Place the preamble first path on the sequence taps
  // The tap is reduced below 8L by one step a clock, at most nine steps.
  assign target_reduced = !target_q[PLACE_WIDTH-1] && (target_q < PLACE_WIDTH'(taps_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_loaded_q <= 1'b0;
      target_q <= '0;
    end else if (flush) begin
      target_loaded_q <= 1'b0;
    end else if (state_q == CHK_WAIT && fp_chk_known && !target_loaded_q) begin
      target_loaded_q <= 1'b1;
      target_q <= PLACE_WIDTH'(fp_chk_tap) - PLACE_WIDTH'(p_ref_q) + PLACE_WIDTH'(offset_q);
    end else if (target_loaded_q && !target_reduced) begin
      target_q <= target_q[PLACE_WIDTH-1] ? target_q + PLACE_WIDTH'(taps_q) :
          target_q - PLACE_WIDTH'(taps_q);
    end
  end

  // Place the preamble early tap the same way
  assign early_target_reduced = !early_target_q[PLACE_WIDTH-1]
      && (early_target_q < PLACE_WIDTH'(taps_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_target_q <= '0;
    end else if (state_q == CHK_WAIT && fp_chk_known && !target_loaded_q) begin
      early_target_q <= PLACE_WIDTH'(fp_chk_early_tap) - PLACE_WIDTH'(p_ref_q)
          + PLACE_WIDTH'(offset_q);
    end else if (target_loaded_q && !early_target_reduced) begin
      early_target_q <= early_target_q[PLACE_WIDTH-1] ? early_target_q + PLACE_WIDTH'(taps_q) :
          early_target_q - PLACE_WIDTH'(taps_q);
    end
  end

  // Accept a word only when both antennas offer it
  assign accept_p0 = receiving_q && (&acc_chk_read_valid);
  assign chk_acc_read_ready = accept_p0;
  assign chk_acc_read_start = launch_q;
  assign last_p0 = acc_chk_read_tap[0] == STS_TAP_WIDTH'(STS_TAPS - 1);

  always_comb begin
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      h_p0[a].i = EST_WIDTH'(acc_chk_read_word[a].i);
      h_p0[a].q = EST_WIDTH'(acc_chk_read_word[a].q);
    end
  end

  // Form q[u] with the power pipeline of the first-path unit
  // Only its power output is used here, so the estimate output stays open.
  // verilator lint_off PINCONNECTEMPTY
  mnr_rx_fp_power #(
      .POWER_WIDTH(STS_POWER_WIDTH)
  ) u_power (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_power_shift  (POWER_SHIFT),
      .fp_power_flush   (flush),
      .fp_power_valid_p0(accept_p0),
      .fp_power_last_p0 (last_p0),
      .fp_power_tap_p0  (TAP_WIDTH'(acc_chk_read_tap[0])),
      .fp_power_h_p0    (h_p0),
      .power_fp_valid_p5(power_valid_p5),
      .power_fp_last_p5 (power_last_p5),
      .power_fp_tap_p5  (power_tap_p5),
      .power_fp_h_p5    (),
      .power_fp_power_p5(power_p5)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign u_p5 = power_tap_p5[STS_TAP_WIDTH-1:0];
  assign pass_end = power_valid_p5 && power_last_p5;

  // Keep the peak, earliest on a tie
  always_ff @(posedge clk) begin
    if (power_valid_p5 && state_q == CHK_PEAK && (u_p5 == '0 || power_p5 > peak_q)) begin
      peak_q <= power_p5;
      peak_tap_q <= u_p5;
    end
  end

  // Sum the first taps for the floor
  always_ff @(posedge clk) begin
    if (state_q == CHK_WAIT) begin
      sum_q <= '0;
    end else if (power_valid_p5 && state_q == CHK_PEAK
                 && (COUNT_WIDTH'(u_p5) < noise_count_q)) begin
      sum_q <= sum_q + SUM_WIDTH'(power_p5);
    end
  end

  // Take the sequence power at the preamble first path
  assign target_power_valid = power_valid_p5 && state_q == CHK_PEAK
      && (target_q < PLACE_WIDTH'(STS_TAPS)) && (u_p5 == STS_TAP_WIDTH'(target_q));

  always_ff @(posedge clk) begin
    if (state_q == CHK_WAIT) begin
      target_power_q <= '0;
    end else if (target_power_valid) begin
      target_power_q <= power_p5;
    end
  end

  // Form the floor and the window
  always_ff @(posedge clk) begin
    if (state_q == CHK_FLOOR) begin
      floor_q <= STS_POWER_WIDTH'(sum_q >> cfg.fp_noise_log2);
      window_empty_q <= (cfg.fp_window == '0);
      if (cfg.fp_window > TAP_WIDTH'(peak_tap_q)) begin
        window_start_q <= '0;
      end else begin
        window_start_q <= STS_TAP_WIDTH'(TAP_WIDTH'(peak_tap_q) + 1'b1 - cfg.fp_window);
      end
    end
  end

  // Form the four levels on one multiplier
  // The early search needs q above both FP_NOISE_FACTOR and 12 floors (192
  // sixteenths), which is the larger factor times the floor, so its two noise
  // compares become one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      products_start_q <= 1'b0;
      level_q <= LEVEL_NOISE;
    end else begin
      products_start_q <= (state_q == CHK_FLOOR) && !flush;
      if (state_q == CHK_FLOOR) begin
        level_q <= LEVEL_NOISE;
      end else if (state_q == CHK_PRODUCTS && level_done) begin
        level_q <= level_t'(level_q + 1'b1);
      end
    end
  end

  assign level_start = products_start_q
      || (state_q == CHK_PRODUCTS && level_done && level_q != LEVEL_EARLY);

  // Take the next level's operands in the clock that starts its product
  assign operand_level = (state_q == CHK_PRODUCTS && level_done) ? level_t'(level_q + 1'b1) : level_q;

  always_comb begin
    unique case (operand_level)
      LEVEL_NOISE: begin
        level_factor = cfg.fp_noise_factor;
        level_value  = floor_q;
      end
      LEVEL_EARLY_NOISE: begin
        level_factor = (cfg.fp_noise_factor > EARLY_NOISE_FACTOR) ? cfg.fp_noise_factor :
            EARLY_NOISE_FACTOR;
        level_value = floor_q;
      end
      LEVEL_PEAK: begin
        level_factor = cfg.fp_peak_fraction;
        level_value  = peak_q;
      end
      default: begin
        level_factor = cfg.tamper_early_fraction;
        level_value  = peak_q;
      end
    endcase
  end

  mnr_rx_sts_multiply #(
      .A_WIDTH(STS_POWER_WIDTH),
      .B_WIDTH(FACTOR_WIDTH)
  ) u_level_multiply (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (level_start),
      .mul_abort  (flush),
      .mul_a      (level_value),
      .mul_b      (level_factor),
      .mul_done   (level_done),
      .mul_product(level_product)
  );

  always_ff @(posedge clk) begin
    if (state_q == CHK_PRODUCTS && level_done) begin
      unique case (level_q)
        LEVEL_NOISE: noise_level_q <= level_product;
        LEVEL_EARLY_NOISE: early_noise_level_q <= level_product;
        LEVEL_PEAK: peak_level_q <= level_product;
        default: early_level_q <= level_product;
      endcase
    end
  end

  // Search both edges in the same window
  // The early level sits well below the peak fraction, so a copy a few dB
  // under the true path still counts, whatever its sub-sample position.
  assign in_window_p5 = !window_empty_q && (u_p5 >= window_start_q) && (u_p5 <= peak_tap_q);

  mnr_rx_sts_edge #(
      .TAP_WIDTH  (STS_TAP_WIDTH),
      .POWER_WIDTH(STS_POWER_WIDTH)
  ) u_first_edge (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .chk_edge_clear         (flush || state_q == CHK_LEVELS),
      .chk_edge_valid_p5      (power_valid_p5 && state_q == CHK_EDGE),
      .chk_edge_in_window_p5  (in_window_p5),
      .chk_edge_tap_p5        (u_p5),
      .chk_edge_power_p5      (power_p5),
      .chk_edge_noise_level   (noise_level_q),
      .chk_edge_fraction_level(peak_level_q),
      .edge_chk_found         (found_q),
      .edge_chk_first         (first_q)
  );

  mnr_rx_sts_edge #(
      .TAP_WIDTH  (STS_TAP_WIDTH),
      .POWER_WIDTH(STS_POWER_WIDTH)
  ) u_early_edge (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .chk_edge_clear         (flush || state_q == CHK_LEVELS),
      .chk_edge_valid_p5      (power_valid_p5 && state_q == CHK_EDGE),
      .chk_edge_in_window_p5  (in_window_p5),
      .chk_edge_tap_p5        (u_p5),
      .chk_edge_power_p5      (power_p5),
      .chk_edge_noise_level   (early_noise_level_q),
      .chk_edge_fraction_level(early_level_q),
      .edge_chk_found         (early_found_q),
      .edge_chk_first         (early_first_q)
  );

  // Measure the early tap from the preamble early tap on the sequence taps
  // Both lie on the sequence taps, so one step of 8L brings the difference
  // into -4L to 4L - 1.
  always_ff @(posedge clk) begin
    if (state_q == CHK_EDGE && pass_end) begin
      early_distance_q <= PLACE_WIDTH'(early_found_q ? early_first_q : peak_tap_q) - early_target_q;
    end else if (state_q == CHK_PLACE && early_distance_q < -$signed(
            PLACE_WIDTH'(half_taps_q)
        )) begin
      early_distance_q <= early_distance_q + PLACE_WIDTH'(taps_q);
    end else if (state_q == CHK_PLACE && early_distance_q >= $signed(
            PLACE_WIDTH'(half_taps_q)
        )) begin
      early_distance_q <= early_distance_q - PLACE_WIDTH'(taps_q);
    end
  end

  // Turn the sequence tap into a frame tap and a signed distance
  // The distance is first moved to 0 to 8L - 1 and then to -4L to 4L - 1.
  assign frame_tap_reduced = !frame_tap_q[PLACE_WIDTH-1] && (frame_tap_q < PLACE_WIDTH'(taps_q));

  always_ff @(posedge clk) begin
    if (state_q == CHK_EDGE && pass_end) begin
      frame_tap_q <= PLACE_WIDTH'(p_ref_q) - PLACE_WIDTH'(offset_q)
          + PLACE_WIDTH'(found_q ? first_q : peak_tap_q);
    end else if (state_q == CHK_PLACE && !frame_tap_reduced) begin
      frame_tap_q <= frame_tap_q[PLACE_WIDTH-1] ? frame_tap_q + PLACE_WIDTH'(taps_q) :
          frame_tap_q - PLACE_WIDTH'(taps_q);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CHK_PLACE && frame_tap_reduced) begin
      distance_q <= frame_tap_q - PLACE_WIDTH'(fp_chk_tap);
    end else if (state_q == CHK_DISTANCE && !placed_q && distance_q < 0) begin
      distance_q <= distance_q + PLACE_WIDTH'(taps_q);
    end else if (state_q == CHK_DISTANCE && placed_q && distance_q >= $signed(
            PLACE_WIDTH'(half_taps_q)
        )) begin
      distance_q <= distance_q - PLACE_WIDTH'(taps_q);
    end
  end

  // Compare the powers alongside the search
  mnr_rx_sts_scale u_scale (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .regs_scale_code      (regs_chk_code),
      .chk_scale_start      (start),
      .chk_scale_abort      (ctl_chk_abort),
      .ctl_scale_frames     (ctl_chk_frames),
      .fp_scale_known       (fp_chk_known),
      .fp_scale_power       (fp_chk_power),
      .chk_scale_power_valid(state_q == CHK_PEAK && pass_end),
      .chk_scale_power      (target_power_valid ? power_p5 : target_power_q),
      .scale_chk_done       (scale_done),
      .scale_chk_weak       (scale_weak)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_seen_q <= 1'b0;
      chk_ctl_weak <= 1'b0;
    end else if (flush) begin
      scale_seen_q <= 1'b0;
    end else if (scale_done) begin
      scale_seen_q <= 1'b1;
      chk_ctl_weak <= scale_weak;
    end
  end

  // Pass sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CHK_IDLE;
      launch_q <= 1'b0;
      receiving_q <= 1'b0;
      placed_q <= 1'b0;
      chk_ctl_done <= 1'b0;
      chk_ctl_late <= 1'b0;
      chk_ctl_early <= 1'b0;
      chk_ctl_tap <= '0;
      chk_ctl_power <= '0;
    end else if (flush) begin
      state_q <= start ? CHK_WAIT : CHK_IDLE;
      launch_q <= 1'b0;
      receiving_q <= 1'b0;
      placed_q <= 1'b0;
      chk_ctl_done <= 1'b0;
    end else begin
      launch_q <= 1'b0;
      chk_ctl_done <= 1'b0;
      if (accept_p0 && last_p0) begin
        receiving_q <= 1'b0;
      end
      unique case (state_q)
        CHK_IDLE:  ;
        CHK_WAIT: begin
          if (acc_done_q && target_loaded_q && target_reduced && early_target_reduced) begin
            state_q <= CHK_PEAK;
            launch_q <= 1'b1;
            receiving_q <= 1'b1;
          end
        end
        CHK_PEAK: begin
          if (pass_end) begin
            state_q <= CHK_FLOOR;
          end
        end
        CHK_FLOOR: state_q <= CHK_PRODUCTS;
        CHK_PRODUCTS: begin
          if (level_done && level_q == LEVEL_EARLY) begin
            state_q <= CHK_LEVELS;
          end
        end
        CHK_LEVELS: begin
          state_q <= CHK_EDGE;
          launch_q <= 1'b1;
          receiving_q <= 1'b1;
        end
        CHK_EDGE: begin
          if (pass_end) begin
            state_q <= CHK_PLACE;
          end
        end
        CHK_PLACE: begin
          if (frame_tap_reduced) begin
            state_q <= CHK_DISTANCE;
            chk_ctl_tap <= TAP_WIDTH'(frame_tap_q);
          end
        end
        CHK_DISTANCE: begin
          if (!placed_q) begin
            placed_q <= 1'b1;
          end else begin
            state_q <= CHK_DECIDE;
          end
        end
        CHK_DECIDE: begin
          if (scale_seen_q) begin
            state_q <= CHK_IDLE;
            chk_ctl_done <= 1'b1;
            chk_ctl_late <= distance_q > $signed(PLACE_WIDTH'(cfg.tamper_late_taps));
            chk_ctl_early <= -early_distance_q > $signed(PLACE_WIDTH'(cfg.tamper_early_taps));
            chk_ctl_power <= target_power_q;
          end
        end
        default:   state_q <= CHK_IDLE;
      endcase
    end
  end

  assign chk_ctl_busy = state_q != CHK_IDLE;

endmodule
