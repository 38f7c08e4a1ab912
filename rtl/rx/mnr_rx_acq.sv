// Acquisition detector

module mnr_rx_acq
  import mnr_pkg::*;
  import mnr_rx_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The unit reads only its own fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input mnr_cfg_t cfg,

    // Acquisition streams, antenna 0 gives valid and tap for the engines in lockstep
    input logic [NUM_ANTENNAS-1:0][NUM_LANES-1:0]                    eng_acq_valid,
    input logic [NUM_ANTENNAS-1:0][NUM_LANES-1:0][    TAP_WIDTH-1:0] eng_acq_tap,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_ANTENNAS-1:0][NUM_LANES-1:0][2*ACQ_D_WIDTH-1:0] eng_acq_d,

    // Receive controller
    input  logic                              ctl_acq_start,
    input  logic                              ctl_acq_enable,
    input  logic                              ctl_acq_accept,
    input  logic            [FRAME_WIDTH-1:0] ctl_acq_frame,
    output logic                              acq_ctl_done,
    output mnr_acq_result_t                   acq_ctl_result,
    output logic                              acq_ctl_armed,

    // Carrier rate loads seen by the derotator, and loss of lock
    input logic        trk_acq_carrier_load,
    input logic [31:0] trk_acq_carrier_rate,
    input logic        trk_acq_lock_lost,

    // Rate and jump loads
    output logic                 acq_front_rate_load,
    output logic [         31:0] acq_front_carrier_rate,
    output logic [         31:0] acq_front_clock_rate,
    output logic                 acq_front_jump,
    output logic [TAP_WIDTH-1:0] acq_front_jump_offset
);

  localparam int SUM_WIDTH = ACQ_SUM_WIDTH;
  localparam int MAG_WIDTH = ACQ_MAG_WIDTH;
  localparam int TOTAL_WIDTH = ACQ_TOTAL_WIDTH;
  localparam int ALPHA_WIDTH = 16;
  localparam int TOTAL_LOW_WIDTH = TOTAL_WIDTH / 2;
  localparam int TOTAL_HIGH_WIDTH = TOTAL_WIDTH - TOTAL_LOW_WIDTH;
  localparam int ALPHA_FRACTION_BITS = 4;
  localparam int TAPS_SHIFT = $clog2(SAMPLES_PER_ELEMENT);
  localparam int RIGHT_WIDTH = ALPHA_WIDTH + TOTAL_WIDTH;
  localparam int COMPARE_WIDTH = RIGHT_WIDTH + 1;
  localparam int ANGLE_WIDTH = 16;
  // Keep the angle 20 clocks after D, three more than the CORDIC needs, so that
  // the detector latency stays at 33 clocks.
  localparam int CORDIC_LATENCY = 20;
  localparam int RECIP_WIDTH = 17;
  localparam int RECIP_PRODUCT_WIDTH = ANGLE_WIDTH + RECIP_WIDTH + 1;
  localparam int RATE_SHIFT = 8;
  localparam int RATE_WIDTH = 32;
  localparam int RATE_LOW_WIDTH = 16;
  localparam int RATE_HIGH_WIDTH = RATE_WIDTH - RATE_LOW_WIDTH;
  localparam int RATIO_WIDTH = 16;
  localparam int RATIO_SHIFT = 16;
  localparam int CLOCK_PRODUCT_WIDTH = RATE_WIDTH + RATIO_WIDTH + 1;
  localparam int CLOCK_HIGH_WIDTH = RATE_HIGH_WIDTH + RATIO_WIDTH + 1;
  localparam int CLOCK_LOW_WIDTH = RATE_LOW_WIDTH + RATIO_WIDTH;

  // Shared multipliers of the decision and rate stages
  localparam int SHARED_A_X_WIDTH = ALPHA_WIDTH + 1;
  localparam int SHARED_A_Y_WIDTH = TOTAL_HIGH_WIDTH + 1;
  localparam int SHARED_A_WIDTH = SHARED_A_X_WIDTH + SHARED_A_Y_WIDTH;
  localparam int SHARED_B_X_WIDTH = ALPHA_WIDTH;
  localparam int SHARED_B_Y_WIDTH = TOTAL_LOW_WIDTH;
  localparam int SHARED_B_WIDTH = SHARED_B_X_WIDTH + SHARED_B_Y_WIDTH;

  // Farthest confirming peak, in taps, that is paired with the armed tap
  localparam int PAIR_TAPS = 4;

  localparam int GRID_WIDTH = ACQ_GRID_WIDTH;

  typedef acq_magnitude_t magnitude_t;
  typedef acq_sum_iq_t sum_iq_t;

  typedef struct packed {
    logic detect;
    logic grid_empty;
    logic [TAP_WIDTH-1:0] tap;
    magnitude_t magnitude;
  } cordic_tag_t;

  // Peak of the closed frame
  logic final_valid_p6;
  magnitude_t final_max_p6;
  logic [TAP_WIDTH-1:0] final_tap_p6;
  sum_iq_t final_sum_p6;
  logic [TOTAL_WIDTH-1:0] final_total_p6;
  logic [TOTAL_WIDTH-1:0] final_grid_total_p6;
  magnitude_t final_armed_magnitude_p6;
  sum_iq_t final_armed_sum_p6;

  // Shared multipliers
  logic signed [SHARED_A_X_WIDTH-1:0] shared_a_x;
  logic signed [SHARED_A_Y_WIDTH-1:0] shared_a_y;
  // Each use reads only the bits its own operands can reach
  // verilator lint_off UNUSEDSIGNAL
  logic signed [SHARED_A_WIDTH-1:0] shared_a_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [SHARED_B_X_WIDTH-1:0] shared_b_x;
  logic [SHARED_B_Y_WIDTH-1:0] shared_b_y;
  logic [SHARED_B_WIDTH-1:0] shared_b_q;
  logic shared_load;

  // Decision pipeline
  logic product_valid_p7;
  logic [CODE_LEN_WIDTH+MAG_WIDTH-1:0] code_product_p7;
  logic [ALPHA_WIDTH+TOTAL_HIGH_WIDTH-1:0] alpha_high_p7;
  logic [ALPHA_WIDTH+TOTAL_LOW_WIDTH-1:0] alpha_low_p7;
  logic threshold_ok_p7;
  logic grid_empty_p7;
  magnitude_t max_p7;
  logic [TAP_WIDTH-1:0] tap_p7;
  sum_iq_t sum_p7;
  logic compare_valid_p8;
  logic [COMPARE_WIDTH-1:0] left_p8;
  logic [COMPARE_WIDTH-1:0] right_p8;
  logic threshold_ok_p8;
  logic grid_empty_p8;
  magnitude_t max_p8;
  logic [TAP_WIDTH-1:0] tap_p8;
  sum_iq_t sum_p8;
  logic signed [TAP_WIDTH+1:0] tap_distance_p7;
  logic signed [TAP_WIDTH+1:0] wrap_distance;
  logic near_armed_p7;
  logic paired_armed_p7;
  logic signed [TAP_WIDTH+1:0] pair_wrap_distance;
  magnitude_t armed_magnitude_p7;
  sum_iq_t armed_tap_sum_p7;
  logic near_armed_p8;
  logic other_path_p8;
  sum_iq_t armed_tap_sum_p8;
  sum_iq_t paired_sum_p8;
  logic signed [SUM_WIDTH:0] joint_i;
  logic signed [SUM_WIDTH:0] joint_q;
  logic detect_valid_p9;
  cordic_tag_t tag_p9;
  sum_iq_t sum_p9;

  // Angle to rates
  // The busy flag is kept for the checker
  // verilator lint_off UNUSEDSIGNAL
  logic cordic_busy;
  // verilator lint_on UNUSEDSIGNAL
  logic cordic_valid;
  logic [ANGLE_WIDTH-1:0] cordic_angle;
  cordic_tag_t cordic_tag;
  logic [RECIP_WIDTH-1:0] recip_value;
  logic rate_valid_r1;
  logic signed [RECIP_PRODUCT_WIDTH-1:0] recip_product_r1;
  logic signed [TAP_WIDTH+1:0] jump_difference_r1;
  logic [ANGLE_WIDTH-1:0] angle_r1;
  cordic_tag_t tag_r1;
  logic signed [RATE_WIDTH-1:0] rate_in_use_q;
  logic rate_load;
  logic rate_valid_r2;
  logic signed [RATE_WIDTH-1:0] carrier_rate_r2;
  logic [TAP_WIDTH-1:0] jump_offset_r2;
  logic [ANGLE_WIDTH-1:0] angle_r2;
  cordic_tag_t tag_r2;
  logic rate_valid_r3;
  logic signed [CLOCK_HIGH_WIDTH-1:0] clock_high_r3;
  logic [CLOCK_LOW_WIDTH-1:0] clock_low_r3;
  logic signed [RATE_WIDTH-1:0] carrier_rate_r3;
  logic [TAP_WIDTH-1:0] jump_offset_r3;
  logic [ANGLE_WIDTH-1:0] angle_r3;
  cordic_tag_t tag_r3;
  logic signed [CLOCK_PRODUCT_WIDTH-1:0] clock_product;
  logic same_signal_r3;
  logic loaded_q;
  logic refused;
  logic decision;
  logic own_detect;
  logic take_own;
  logic armed_q;
  logic [TAP_WIDTH-1:0] armed_tap_q;
  logic [ANGLE_WIDTH-1:0] armed_angle_q;
  magnitude_t armed_magnitude_q;
  logic [RATE_WIDTH-1:0] armed_carrier_rate_q;
  logic [RATE_WIDTH-1:0] armed_clock_rate_q;
  logic [TAP_WIDTH-1:0] armed_jump_offset_q;
  sum_iq_t armed_sum_q;
  logic [RATE_WIDTH-1:0] clock_rate_r3;
  logic [CODE_LEN_WIDTH-1:0] length;
  logic [TAP_WIDTH:0] taps_per_symbol;
  logic [TAP_WIDTH-1:0] last_tap;
  logic [TAP_WIDTH-1:0] penultimate_tap;

  // Clamp the code length
  assign length = (cfg.code_len < CODE_LEN_WIDTH'(CODE_LEN_MIN)) ?
      CODE_LEN_WIDTH'(CODE_LEN_MIN) : cfg.code_len;

  assign taps_per_symbol = {1'b0, length, TAPS_SHIFT'(0)};
  assign last_tap = TAP_WIDTH'(taps_per_symbol - 1'b1);
  assign penultimate_tap = TAP_WIDTH'(taps_per_symbol - 2'd2);

  // Find the peak and the sum of the streamed frame
  mnr_rx_acq_peak u_peak (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ctl_acq_enable             (ctl_acq_enable),
      .eng_acq_valid              (eng_acq_valid[0]),
      .eng_acq_tap                (eng_acq_tap[0]),
      .eng_acq_d                  (eng_acq_d),
      .acq_peak_last_tap          (last_tap),
      .acq_peak_penultimate_tap   (penultimate_tap),
      .acq_peak_armed_tap         (armed_tap_q),
      .acq_peak_grid_phase        (cfg.p_ref[GRID_WIDTH-1:0]),
      .peak_acq_valid_p6          (final_valid_p6),
      .peak_acq_max_p6            (final_max_p6),
      .peak_acq_tap_p6            (final_tap_p6),
      .peak_acq_sum_p6            (final_sum_p6),
      .peak_acq_total_p6          (final_total_p6),
      .peak_acq_grid_total_p6     (final_grid_total_p6),
      .peak_acq_armed_magnitude_p6(final_armed_magnitude_p6),
      .peak_acq_armed_sum_p6      (final_armed_sum_p6)
  );

  // Share two multipliers between the CFAR and rate stages
  // A decision passes p7, r1 and r3 at different clocks, and decisions are a
  // frame apart, so no two of these loads meet.
  always_comb begin
    if (final_valid_p6) begin
      shared_a_x = SHARED_A_X_WIDTH'({1'b0, cfg.acq_alpha});
      shared_a_y = SHARED_A_Y_WIDTH'({1'b0, final_total_p6[TOTAL_WIDTH-1:TOTAL_LOW_WIDTH]});
      shared_b_x = cfg.acq_alpha;
      shared_b_y = final_total_p6[TOTAL_LOW_WIDTH-1:0];
    end else if (cordic_valid) begin
      shared_a_x = SHARED_A_X_WIDTH'($signed(cordic_angle));
      shared_a_y = SHARED_A_Y_WIDTH'({1'b0, recip_value});
      shared_b_x = '0;
      shared_b_y = '0;
    end else begin
      shared_a_x = SHARED_A_X_WIDTH'($signed(carrier_rate_r2[RATE_WIDTH-1:RATE_LOW_WIDTH]));
      shared_a_y = SHARED_A_Y_WIDTH'({1'b0, cfg.clock_ratio});
      shared_b_x = carrier_rate_r2[RATE_LOW_WIDTH-1:0];
      shared_b_y = SHARED_B_Y_WIDTH'(cfg.clock_ratio);
    end
  end

  assign shared_load = final_valid_p6 || cordic_valid || rate_valid_r2;

  always_ff @(posedge clk) begin
    if (shared_load) begin
      shared_a_q <= shared_a_x * shared_a_y;
      shared_b_q <= shared_b_x * shared_b_y;
    end
  end

  assign alpha_high_p7 = (ALPHA_WIDTH + TOTAL_HIGH_WIDTH)'(shared_a_q);
  assign alpha_low_p7 = (ALPHA_WIDTH + TOTAL_LOW_WIDTH)'(shared_b_q);
  assign recip_product_r1 = RECIP_PRODUCT_WIDTH'(shared_a_q);
  assign clock_high_r3 = CLOCK_HIGH_WIDTH'(shared_a_q);
  assign clock_low_r3 = CLOCK_LOW_WIDTH'(shared_b_q);

  // Form the partial products of both sides
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_p7 <= 1'b0;
    end else begin
      product_valid_p7 <= ctl_acq_enable && final_valid_p6;
    end
  end

  always_ff @(posedge clk) begin
    if (final_valid_p6) begin
      code_product_p7 <= length * final_max_p6;
      threshold_ok_p7 <= final_max_p6 >= cfg.acq_threshold;
      grid_empty_p7 <= {final_grid_total_p6, 1'b0} < {1'b0, final_total_p6};
      max_p7 <= final_max_p6;
      tap_p7 <= final_tap_p6;
      sum_p7 <= final_sum_p6;
      armed_magnitude_p7 <= final_armed_magnitude_p6;
      armed_tap_sum_p7 <= final_armed_sum_p6;
    end
  end

  // Scale both sides of the CFAR compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_p8 <= 1'b0;
    end else begin
      compare_valid_p8 <= ctl_acq_enable && product_valid_p7;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid_p7) begin
      left_p8 <= COMPARE_WIDTH'(code_product_p7) << (TAPS_SHIFT + ALPHA_FRACTION_BITS);
      right_p8 <= (COMPARE_WIDTH'(alpha_high_p7) << TOTAL_LOW_WIDTH) + COMPARE_WIDTH'(alpha_low_p7);
      threshold_ok_p8 <= threshold_ok_p7;
      grid_empty_p8 <= grid_empty_p7;
      max_p8 <= max_p7;
      tap_p8 <= tap_p7;
      sum_p8 <= sum_p7;
      near_armed_p8 <= near_armed_p7;
      other_path_p8 <= paired_armed_p7 && !near_armed_p7 &&
          {armed_magnitude_p7, 2'b00} >= {2'b00, max_p7};
      armed_tap_sum_p8 <= armed_tap_sum_p7;
    end
  end

  // Compare the peak with the armed one, modulo the symbol
  assign tap_distance_p7 = $signed({2'b00, tap_p7}) - $signed({2'b00, armed_tap_q});
  assign wrap_distance = $signed({2'b00, last_tap});
  assign near_armed_p7 = armed_q && (tap_distance_p7 >= -1 && tap_distance_p7 <= 1 ||
      tap_distance_p7 == wrap_distance || tap_distance_p7 == -wrap_distance);
  assign pair_wrap_distance = $signed({1'b0, taps_per_symbol}) - (TAP_WIDTH + 2)'(PAIR_TAPS);
  assign paired_armed_p7 = armed_q && (tap_distance_p7 >= -(TAP_WIDTH + 2)'(PAIR_TAPS) &&
      tap_distance_p7 <= (TAP_WIDTH + 2)'(PAIR_TAPS) || tap_distance_p7 >= pair_wrap_distance ||
      tap_distance_p7 <= -pair_wrap_distance);

  // Pair the armed D with the confirming frame's D on the same path
  // Both then measure the same rotation, and the sum keeps the arming block's
  // products. Two paths of nearly equal power can trade the peak between
  // blocks, so a peak up to four taps away takes the confirming frame's D at
  // the armed tap while that tap holds a quarter of the peak.
  assign paired_sum_p8 = near_armed_p8 ? sum_p8 : armed_tap_sum_p8;
  assign joint_i = (SUM_WIDTH + 1)'(paired_sum_p8.i) + (SUM_WIDTH + 1)'(armed_sum_q.i);
  assign joint_q = (SUM_WIDTH + 1)'(paired_sum_p8.q) + (SUM_WIDTH + 1)'(armed_sum_q.q);

  // Decide detection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detect_valid_p9 <= 1'b0;
    end else begin
      detect_valid_p9 <= ctl_acq_enable && compare_valid_p8;
    end
  end

  always_ff @(posedge clk) begin
    if (compare_valid_p8) begin
      tag_p9.detect <= threshold_ok_p8 && (!cfg.cfar_enable || left_p8 >= right_p8);
      tag_p9.grid_empty <= grid_empty_p8;
      tag_p9.tap <= tap_p8;
      tag_p9.magnitude <= max_p8;
      if (near_armed_p8 || other_path_p8) begin
        sum_p9.i <= SUM_WIDTH'(joint_i >>> 1);
        sum_p9.q <= SUM_WIDTH'(joint_q >>> 1);
      end else begin
        sum_p9 <= sum_p8;
      end
    end
  end

  // Angle of D at the peak
  mnr_cordic #(
      .IN_WIDTH (SUM_WIDTH),
      .TAG_WIDTH($bits(cordic_tag_t)),
      .LATENCY  (CORDIC_LATENCY)
  ) u_cordic (
      .clk                (clk),
      .rst_n              (rst_n),
      .client_cordic_flush(!ctl_acq_enable),
      .client_cordic_valid(detect_valid_p9),
      .client_cordic_i    (sum_p9.i),
      .client_cordic_q    (sum_p9.q),
      .client_cordic_tag  (tag_p9),
      .cordic_client_busy (cordic_busy),
      .cordic_client_valid(cordic_valid),
      .cordic_client_angle(cordic_angle),
      .cordic_client_tag  (cordic_tag)
  );

  mnr_rx_acq_recip u_recip (
      .cfg_recip_code_len(length),
      .recip_acq_value   (recip_value)
  );

  // Scale the angle by the symbol length
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_valid_r1 <= 1'b0;
    end else begin
      rate_valid_r1 <= ctl_acq_enable && cordic_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cordic_valid) begin
      jump_difference_r1 <= $signed({2'b00, cfg.p_ref}) - $signed({2'b00, cordic_tag.tap});
      angle_r1 <= cordic_angle;
      tag_r1 <= cordic_tag;
    end
  end

  // Add the correction to the rate in use and wrap the jump
  // The sum wraps modulo 2^32 like the NCO rate register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_valid_r2 <= 1'b0;
    end else begin
      rate_valid_r2 <= ctl_acq_enable && rate_valid_r1;
    end
  end

  always_ff @(posedge clk) begin
    if (rate_valid_r1) begin
      carrier_rate_r2 <= rate_in_use_q + RATE_WIDTH'(recip_product_r1 >>> RATE_SHIFT);
      if (jump_difference_r1 < 0) begin
        jump_offset_r2 <= TAP_WIDTH'(jump_difference_r1 + $signed({1'b0, taps_per_symbol}));
      end else begin
        jump_offset_r2 <= TAP_WIDTH'(jump_difference_r1);
      end
      angle_r2 <= angle_r1;
      tag_r2   <= tag_r1;
    end
  end

  // Multiply the carrier rate by the clock ratio in two halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_valid_r3 <= 1'b0;
    end else begin
      rate_valid_r3 <= ctl_acq_enable && rate_valid_r2;
    end
  end

  always_ff @(posedge clk) begin
    if (rate_valid_r2) begin
      carrier_rate_r3 <= carrier_rate_r2;
      jump_offset_r3 <= jump_offset_r2;
      same_signal_r3 <= jump_offset_r2[GRID_WIDTH-1:0] == '0 ||
          jump_offset_r2[GRID_WIDTH-1:0] == GRID_WIDTH'(1) || jump_offset_r2[GRID_WIDTH-1:0] == '1;
      angle_r3 <= angle_r2;
      tag_r3 <= tag_r2;
    end
  end

  assign clock_product = (CLOCK_PRODUCT_WIDTH'(clock_high_r3) <<< RATE_LOW_WIDTH) + $signed(
      CLOCK_PRODUCT_WIDTH'(clock_low_r3)
  );

  // Refuse the acquired frame's own later pulses after a return to acquisition
  // Preamble, delimiter, sequence and data pulses all sit on chips 4k, so a
  // later peak of that frame falls within a tap of the grid that the first
  // detection put through P_REF. The refusal ends at a decision whose grid
  // taps hold less than half of Z, because the frame's data would fill them
  // while it is still on the air.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (ctl_acq_start || trk_acq_lock_lost) begin
      loaded_q <= 1'b0;
    end else if (rate_load) begin
      loaded_q <= 1'b1;
    end else if (decision && tag_r3.grid_empty) begin
      loaded_q <= 1'b0;
    end
  end

  assign refused = loaded_q && same_signal_r3 && !tag_r3.grid_empty;
  assign clock_rate_r3 = RATE_WIDTH'(clock_product >>> RATIO_SHIFT);

  // Arm on a detection and load on the next decision
  // A block that the preamble enters in its last frames can peak up to a
  // symbol early, so the decision after it, on two whole preamble frames,
  // supplies the tap and angle when it detects.
  assign decision = ctl_acq_enable && rate_valid_r3;
  assign own_detect = tag_r3.detect && ctl_acq_accept && !refused;
  assign take_own = !armed_q || own_detect;
  assign rate_load = decision && armed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (ctl_acq_start || !ctl_acq_enable) begin
      armed_q <= 1'b0;
    end else if (decision) begin
      armed_q <= !armed_q && own_detect;
    end
  end

  always_ff @(posedge clk) begin
    if (decision && !armed_q) begin
      armed_tap_q          <= tag_r3.tap;
      armed_angle_q        <= angle_r3;
      armed_magnitude_q    <= tag_r3.magnitude;
      armed_carrier_rate_q <= carrier_rate_r3;
      armed_clock_rate_q   <= clock_rate_r3;
      armed_jump_offset_q  <= jump_offset_r3;
      armed_sum_q          <= sum_p9;
    end
  end

  assign acq_ctl_armed = armed_q;

  // Report and load the front end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_ctl_done        <= 1'b0;
      acq_front_rate_load <= 1'b0;
      acq_front_jump      <= 1'b0;
    end else begin
      acq_ctl_done        <= ctl_acq_enable && rate_valid_r3;
      acq_front_rate_load <= rate_load;
      acq_front_jump      <= rate_load;
    end
  end

  // Follow the carrier rate of the derotator
  // After a return to acquisition the derotator still runs at the carrier
  // loop's last rate, and the angle is measured against that rate.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_in_use_q <= '0;
    end else if (ctl_acq_start) begin
      rate_in_use_q <= cfg.carrier_rate;
    end else if (rate_load) begin
      rate_in_use_q <= take_own ? carrier_rate_r3 : armed_carrier_rate_q;
    end else if (trk_acq_carrier_load) begin
      rate_in_use_q <= trk_acq_carrier_rate;
    end
  end

  always_ff @(posedge clk) begin
    if (rate_valid_r3) begin
      acq_ctl_result.detect <= rate_load;
      acq_ctl_result.peak_tap <= take_own ? tag_r3.tap : armed_tap_q;
      acq_ctl_result.frame <= ctl_acq_frame;
      acq_ctl_result.angle <= take_own ? angle_r3 : armed_angle_q;
      acq_ctl_result.peak_magnitude <= take_own ? tag_r3.magnitude : armed_magnitude_q;
      acq_front_carrier_rate <= take_own ? carrier_rate_r3 : armed_carrier_rate_q;
      acq_front_clock_rate <= take_own ? clock_rate_r3 : armed_clock_rate_q;
      acq_front_jump_offset <= take_own ? jump_offset_r3 : armed_jump_offset_q;
    end
  end

endmodule
