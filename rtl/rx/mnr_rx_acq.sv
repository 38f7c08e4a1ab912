// Acquisition detector

module mnr_rx_acq
  import mnr_pkg::*;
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

  localparam int SUM_WIDTH = ACQ_D_WIDTH + $clog2(NUM_ANTENNAS);
  localparam int MAG_WIDTH = SUM_WIDTH + 1;
  localparam int TOTAL_WIDTH = MAG_WIDTH + TAP_WIDTH;
  localparam int ALPHA_WIDTH = 16;
  localparam int TOTAL_LOW_WIDTH = TOTAL_WIDTH / 2;
  localparam int TOTAL_HIGH_WIDTH = TOTAL_WIDTH - TOTAL_LOW_WIDTH;
  localparam int ALPHA_FRACTION_BITS = 4;
  localparam int TAPS_SHIFT = $clog2(SAMPLES_PER_ELEMENT);
  localparam int RIGHT_WIDTH = ALPHA_WIDTH + TOTAL_WIDTH;
  localparam int COMPARE_WIDTH = RIGHT_WIDTH + 1;
  localparam int ANGLE_WIDTH = 16;
  localparam int RECIP_WIDTH = 17;
  localparam int RECIP_PRODUCT_WIDTH = ANGLE_WIDTH + RECIP_WIDTH + 1;
  localparam int RATE_SHIFT = 8;
  localparam int RATE_WIDTH = 32;
  localparam int RATE_LOW_WIDTH = 16;
  localparam int RATE_HIGH_WIDTH = RATE_WIDTH - RATE_LOW_WIDTH;
  localparam int RATIO_WIDTH = 16;
  localparam int RATIO_SHIFT = 16;
  localparam int CLOCK_PRODUCT_WIDTH = RATE_WIDTH + RATIO_WIDTH + 1;

  // Pulse grid of the acquired frame, one code element wide
  localparam int GRID_WIDTH = $clog2(SAMPLES_PER_ELEMENT);

  typedef logic signed [ACQ_D_WIDTH-1:0] d_component_t;
  typedef logic signed [SUM_WIDTH-1:0] sum_component_t;
  typedef logic [MAG_WIDTH-1:0] magnitude_t;

  typedef struct packed {
    sum_component_t i;
    sum_component_t q;
  } sum_iq_t;

  typedef struct packed {
    logic [NUM_LANES-1:0][TAP_WIDTH-1:0] tap;
    sum_iq_t [NUM_LANES-1:0] combined;
  } lanes_stage_t;

  typedef struct packed {
    logic [NUM_LANES-1:0][TAP_WIDTH-1:0] tap;
    sum_iq_t [NUM_LANES-1:0] combined;
    logic [NUM_LANES-1:0][SUM_WIDTH-1:0] abs_i;
    logic [NUM_LANES-1:0][SUM_WIDTH-1:0] abs_q;
  } abs_stage_t;

  typedef struct packed {
    logic [NUM_LANES-1:0][TAP_WIDTH-1:0] tap;
    sum_iq_t [NUM_LANES-1:0] combined;
    magnitude_t [NUM_LANES-1:0] magnitude;
  } mag_stage_t;

  typedef struct packed {
    magnitude_t magnitude;
    logic [TAP_WIDTH-1:0] tap;
    sum_iq_t combined;
    logic [MAG_WIDTH+1:0] clock_total;
    logic opens_frame;
  } best_stage_t;

  typedef struct packed {
    logic detect;
    logic [TAP_WIDTH-1:0] tap;
    magnitude_t magnitude;
  } cordic_tag_t;

  // Stream registers
  logic [NUM_LANES-1:0] valid_p1;
  logic [NUM_LANES-1:0][TAP_WIDTH-1:0] tap_p1;
  logic [NUM_ANTENNAS-1:0][NUM_LANES-1:0][2*ACQ_D_WIDTH-1:0] d_p1;
  logic [TAP_WIDTH-1:0] last_tap;
  logic [TAP_WIDTH-1:0] penultimate_tap;
  logic has_last_p1;
  logic has_penultimate_p1;
  logic ended_early_p1;
  logic penultimate_seen_q;
  lanes_stage_t lanes_p2;
  abs_stage_t abs_p3;
  mag_stage_t mag_p4;
  best_stage_t best_p5;
  logic [NUM_LANES-1:0] lanes_valid_p2;
  logic [NUM_LANES-1:0] abs_valid_p3;
  logic [NUM_LANES-1:0] mag_valid_p4;
  logic best_clock_valid;
  logic best_clock_last;
  logic best_valid_p5;
  logic lanes_last_p2;
  logic abs_last_p3;
  logic mag_last_p4;
  logic best_last_p5;

  // Running maximum and total
  logic active_q;
  magnitude_t max_q;
  logic [TAP_WIDTH-1:0] max_tap_q;
  sum_iq_t max_sum_q;
  logic [TOTAL_WIDTH-1:0] total_q;
  logic take_clock;
  logic counted;
  magnitude_t next_max;
  logic [TAP_WIDTH-1:0] next_max_tap;
  sum_iq_t next_max_sum;
  logic [TOTAL_WIDTH-1:0] next_total;

  // Decision pipeline
  logic final_valid_p6;
  magnitude_t final_max_p6;
  logic [TAP_WIDTH-1:0] final_tap_p6;
  sum_iq_t final_sum_p6;
  logic [TOTAL_WIDTH-1:0] final_total_p6;
  logic product_valid_p7;
  logic [CODE_LEN_WIDTH+MAG_WIDTH-1:0] code_product_p7;
  logic [ALPHA_WIDTH+TOTAL_HIGH_WIDTH-1:0] alpha_high_p7;
  logic [ALPHA_WIDTH+TOTAL_LOW_WIDTH-1:0] alpha_low_p7;
  logic threshold_ok_p7;
  magnitude_t max_p7;
  logic [TAP_WIDTH-1:0] tap_p7;
  sum_iq_t sum_p7;
  logic compare_valid_p8;
  logic [COMPARE_WIDTH-1:0] left_p8;
  logic [COMPARE_WIDTH-1:0] right_p8;
  logic threshold_ok_p8;
  magnitude_t max_p8;
  logic [TAP_WIDTH-1:0] tap_p8;
  sum_iq_t sum_p8;
  logic signed [TAP_WIDTH+1:0] tap_distance_p7;
  logic signed [TAP_WIDTH+1:0] wrap_distance;
  logic near_armed_p8;
  logic signed [SUM_WIDTH:0] joint_i;
  logic signed [SUM_WIDTH:0] joint_q;
  logic detect_valid_p9;
  cordic_tag_t tag_p9;
  sum_iq_t sum_p9;

  // Angle to rates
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
  logic signed [RATE_HIGH_WIDTH+RATIO_WIDTH:0] clock_high_r3;
  logic [RATE_LOW_WIDTH+RATIO_WIDTH-1:0] clock_low_r3;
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
  best_stage_t best_clock;
  logic best_found;

  // Clamp the code length
  assign length = (cfg.code_len < CODE_LEN_WIDTH'(CODE_LEN_MIN)) ?
      CODE_LEN_WIDTH'(CODE_LEN_MIN) : cfg.code_len;

  assign taps_per_symbol = {1'b0, length, TAPS_SHIFT'(0)};
  assign last_tap = TAP_WIDTH'(taps_per_symbol - 1'b1);
  assign penultimate_tap = TAP_WIDTH'(taps_per_symbol - 2'd2);

  // Register the stream, antenna 0 carries valid and tap for both
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= '0;
    end else begin
      valid_p1 <= ctl_acq_enable ? eng_acq_valid[0] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (|eng_acq_valid[0]) begin
      tap_p1 <= eng_acq_tap[0];
      d_p1   <= eng_acq_d;
    end
  end

  // Find the end of the streamed frame
  always_comb begin
    has_last_p1 = 1'b0;
    has_penultimate_p1 = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      has_last_p1 = has_last_p1 | (valid_p1[lane] && tap_p1[lane] == last_tap);
      has_penultimate_p1 = has_penultimate_p1 | (valid_p1[lane] && tap_p1[lane] == penultimate_tap);
    end
  end

  // A skip over the last tap leaves the penultimate tap as the end of the frame
  assign ended_early_p1 = penultimate_seen_q && !has_last_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      penultimate_seen_q <= 1'b0;
    end else begin
      penultimate_seen_q <= ctl_acq_enable && has_penultimate_p1 && !has_last_p1;
    end
  end

  // Sum the antennas
  function automatic sum_iq_t antenna_sum(
      input logic [NUM_ANTENNAS-1:0][NUM_LANES-1:0][2*ACQ_D_WIDTH-1:0] words, input int lane);
    sum_iq_t result;
    result.i = '0;
    result.q = '0;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      result.i = result.i + SUM_WIDTH'(d_component_t'(words[antenna][lane][2*ACQ_D_WIDTH-1:ACQ_D_WIDTH]));
      result.q = result.q + SUM_WIDTH'(d_component_t'(words[antenna][lane][ACQ_D_WIDTH-1:0]));
    end
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_valid_p2 <= '0;
      lanes_last_p2  <= 1'b0;
    end else begin
      lanes_valid_p2 <= ended_early_p1 ? '0 : valid_p1;
      lanes_last_p2  <= ctl_acq_enable && (has_last_p1 || ended_early_p1);
    end
  end

  always_ff @(posedge clk) begin
    if (|valid_p1) begin
      lanes_p2.tap <= tap_p1;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lanes_p2.combined[lane] <= antenna_sum(d_p1, lane);
      end
    end
  end

  // Take absolute values
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abs_valid_p3 <= '0;
      abs_last_p3  <= 1'b0;
    end else begin
      abs_valid_p3 <= ctl_acq_enable ? lanes_valid_p2 : '0;
      abs_last_p3  <= ctl_acq_enable && lanes_last_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (|lanes_valid_p2) begin
      abs_p3.tap <= lanes_p2.tap;
      abs_p3.combined <= lanes_p2.combined;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        abs_p3.abs_i[lane] <= lanes_p2.combined[lane].i[SUM_WIDTH-1] ? SUM_WIDTH'(-lanes_p2.combined[lane].i)
                                                                : SUM_WIDTH'(lanes_p2.combined[lane].i);
        abs_p3.abs_q[lane] <= lanes_p2.combined[lane].q[SUM_WIDTH-1] ? SUM_WIDTH'(-lanes_p2.combined[lane].q)
                                                                : SUM_WIDTH'(lanes_p2.combined[lane].q);
      end
    end
  end

  // Approximate the magnitude as max + min / 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_valid_p4 <= '0;
      mag_last_p4  <= 1'b0;
    end else begin
      mag_valid_p4 <= ctl_acq_enable ? abs_valid_p3 : '0;
      mag_last_p4  <= ctl_acq_enable && abs_last_p3;
    end
  end

  always_ff @(posedge clk) begin
    if (|abs_valid_p3) begin
      mag_p4.tap <= abs_p3.tap;
      mag_p4.combined <= abs_p3.combined;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (abs_p3.abs_i[lane] >= abs_p3.abs_q[lane]) begin
          mag_p4.magnitude[lane] <= MAG_WIDTH'(abs_p3.abs_i[lane]) + MAG_WIDTH'(abs_p3.abs_q[lane] >> 1);
        end else begin
          mag_p4.magnitude[lane] <= MAG_WIDTH'(abs_p3.abs_q[lane]) + MAG_WIDTH'(abs_p3.abs_i[lane] >> 1);
        end
      end
    end
  end

  // Reduce the lanes of one clock, the earliest lane wins a tie
  always_comb begin
    best_clock_valid = |mag_valid_p4;
    best_clock_last = mag_last_p4;
    best_clock.magnitude = '0;
    best_clock.tap = mag_p4.tap[0];
    best_clock.combined = mag_p4.combined[0];
    best_clock.clock_total = '0;
    best_clock.opens_frame = 1'b0;
    best_found = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (mag_valid_p4[lane]) begin
        if (!best_found) begin
          best_clock.opens_frame = mag_p4.tap[lane] <= TAP_WIDTH'(1);
        end
        best_clock.clock_total = best_clock.clock_total + (MAG_WIDTH + 2)'(mag_p4.magnitude[lane]);
        if (!best_found || mag_p4.magnitude[lane] > best_clock.magnitude) begin
          best_clock.magnitude = mag_p4.magnitude[lane];
          best_clock.tap = mag_p4.tap[lane];
          best_clock.combined = mag_p4.combined[lane];
        end
        best_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_p5 <= 1'b0;
      best_last_p5  <= 1'b0;
    end else begin
      best_valid_p5 <= ctl_acq_enable && best_clock_valid;
      best_last_p5  <= ctl_acq_enable && best_clock_last;
    end
  end

  always_ff @(posedge clk) begin
    if (best_clock_valid) begin
      best_p5.magnitude   <= best_clock.magnitude;
      best_p5.tap         <= best_clock.tap;
      best_p5.combined    <= best_clock.combined;
      best_p5.clock_total <= best_clock.clock_total;
      best_p5.opens_frame <= best_clock.opens_frame;
    end
  end

  // Update the running maximum and total
  // A stream joined after its first taps is dropped whole, so an enable in mid-frame gives no decision.
  assign counted = best_valid_p5 && (active_q || best_p5.opens_frame);
  assign take_clock = counted && (!active_q || best_p5.magnitude > max_q);
  assign next_max = take_clock ? best_p5.magnitude : max_q;
  assign next_max_tap = take_clock ? best_p5.tap : max_tap_q;
  assign next_max_sum = take_clock ? best_p5.combined : max_sum_q;
  assign next_total = (active_q ? total_q : '0) + (counted ? TOTAL_WIDTH'(best_p5.clock_total) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (!ctl_acq_enable || best_last_p5) begin
      active_q <= 1'b0;
    end else if (counted) begin
      active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (counted) begin
      max_q     <= next_max;
      max_tap_q <= next_max_tap;
      max_sum_q <= next_max_sum;
      total_q   <= next_total;
    end
  end

  // Close the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_p6 <= 1'b0;
    end else begin
      final_valid_p6 <= ctl_acq_enable && best_last_p5 && (active_q || counted);
    end
  end

  always_ff @(posedge clk) begin
    if (best_last_p5) begin
      final_max_p6   <= next_max;
      final_tap_p6   <= next_max_tap;
      final_sum_p6   <= next_max_sum;
      final_total_p6 <= next_total;
    end
  end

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
      alpha_high_p7 <= cfg.acq_alpha * final_total_p6[TOTAL_WIDTH-1:TOTAL_LOW_WIDTH];
      alpha_low_p7 <= cfg.acq_alpha * final_total_p6[TOTAL_LOW_WIDTH-1:0];
      threshold_ok_p7 <= final_max_p6 >= cfg.acq_threshold;
      max_p7 <= final_max_p6;
      tap_p7 <= final_tap_p6;
      sum_p7 <= final_sum_p6;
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
      max_p8 <= max_p7;
      tap_p8 <= tap_p7;
      sum_p8 <= sum_p7;
      near_armed_p8 <= armed_q && (tap_distance_p7 >= -1 && tap_distance_p7 <= 1 ||
          tap_distance_p7 == wrap_distance || tap_distance_p7 == -wrap_distance);
    end
  end

  // Compare the peak with the armed one, modulo the symbol
  assign tap_distance_p7 = $signed({2'b00, tap_p7}) - $signed({2'b00, armed_tap_q});
  assign wrap_distance = $signed({2'b00, last_tap});

  // Add the armed D to a confirming peak on the same path
  // Both decisions then measure the same rotation, and the angle of the sum
  // keeps the arming block's products, which outnumber the confirming ones.
  assign joint_i = (SUM_WIDTH + 1)'(sum_p8.i) + (SUM_WIDTH + 1)'(armed_sum_q.i);
  assign joint_q = (SUM_WIDTH + 1)'(sum_p8.q) + (SUM_WIDTH + 1)'(armed_sum_q.q);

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
      tag_p9.tap <= tap_p8;
      tag_p9.magnitude <= max_p8;
      if (near_armed_p8) begin
        sum_p9.i <= SUM_WIDTH'(joint_i >>> 1);
        sum_p9.q <= SUM_WIDTH'(joint_q >>> 1);
      end else begin
        sum_p9 <= sum_p8;
      end
    end
  end

  // Angle of D at the peak
  mnr_rx_cordic #(
      .IN_WIDTH (SUM_WIDTH),
      .TAG_WIDTH($bits(cordic_tag_t))
  ) u_cordic (
      .clk             (clk),
      .rst_n           (rst_n),
      .acq_cordic_flush(!ctl_acq_enable),
      .acq_cordic_valid(detect_valid_p9),
      .acq_cordic_i    (sum_p9.i),
      .acq_cordic_q    (sum_p9.q),
      .acq_cordic_tag  (tag_p9),
      .cordic_acq_valid(cordic_valid),
      .cordic_acq_angle(cordic_angle),
      .cordic_acq_tag  (cordic_tag)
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
      recip_product_r1 <= $signed(cordic_angle) * $signed({1'b0, recip_value});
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
      clock_high_r3 <= $signed(
          carrier_rate_r2[RATE_WIDTH-1:RATE_LOW_WIDTH]
      ) * $signed(
          {1'b0, cfg.clock_ratio}
      );
      clock_low_r3 <= carrier_rate_r2[RATE_LOW_WIDTH-1:0] * cfg.clock_ratio;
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
  // detection put through P_REF.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (ctl_acq_start || trk_acq_lock_lost) begin
      loaded_q <= 1'b0;
    end else if (rate_load) begin
      loaded_q <= 1'b1;
    end
  end

  assign refused = loaded_q && same_signal_r3;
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
