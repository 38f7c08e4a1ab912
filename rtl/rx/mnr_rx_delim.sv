// Delimiter detector

module mnr_rx_delim
  import mnr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The unit reads only its own fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input mnr_cfg_t cfg,

    // Reference taps of the engines, antenna 0 gives valid and frame for both
    input mnr_ref_taps_t [NUM_ANTENNAS-1:0] eng_delim_ref,
    /* verilator lint_on UNUSEDSIGNAL */

    // Receive controller
    input  logic                               ctl_delim_enable,
    input  logic                               ctl_delim_start,
    input  logic             [FRAME_WIDTH-1:0] ctl_delim_start_frame,
    output logic                               delim_ctl_decision,
    output logic             [FRAME_WIDTH-1:0] delim_ctl_decision_frame,
    output mnr_delim_event_t                   delim_ctl_event,

    // Boundary-time history of the front end
    output logic [FRAME_WIDTH-1:0] delim_front_lookup_frame,
    input  logic [ TIME_WIDTH-1:0] front_delim_boundary_time
);

  localparam int REF_TAPS = 3;
  localparam int TERMS = NUM_ANTENNAS * REF_TAPS;
  localparam int WEIGHT_WIDTH = EST_WIDTH;
  localparam int WEIGHT_LOW_WIDTH = WEIGHT_WIDTH / 2;
  localparam int WEIGHT_HIGH_WIDTH = WEIGHT_WIDTH - WEIGHT_LOW_WIDTH;
  localparam int PARTIAL_WIDTH = CORR_WIDTH + WEIGHT_HIGH_WIDTH + 1;
  localparam int PARTIAL_SUM_WIDTH = PARTIAL_WIDTH + 1;
  localparam int PRODUCT_WIDTH = CORR_WIDTH + WEIGHT_WIDTH;
  localparam int TAP_SUM_WIDTH = PRODUCT_WIDTH + 1;
  localparam int PAIR_SUM_WIDTH = TAP_SUM_WIDTH + 1;
  localparam int DECISION_WIDTH = TAP_SUM_WIDTH + $clog2(TERMS) + 1;
  localparam int HALF_METRIC_WIDTH = DECISION_WIDTH + 2;
  localparam int METRIC_WIDTH = DECISION_WIDTH + 3;
  localparam int REFERENCE_WIDTH = DECISION_WIDTH + 3;
  localparam int REFERENCE_LOW_WIDTH = REFERENCE_WIDTH / 2;
  localparam int REFERENCE_HIGH_WIDTH = REFERENCE_WIDTH - REFERENCE_LOW_WIDTH;
  localparam int BETA_WIDTH = 8;
  localparam int BETA_FRACTION_BITS = 8;
  localparam int SCALED_WIDTH = REFERENCE_WIDTH + BETA_WIDTH;
  localparam int COMPARE_WIDTH = SCALED_WIDTH + 1;
  localparam int COUNT_WIDTH = $clog2(DELIM_SYMBOLS + 1);

  typedef logic signed [WEIGHT_WIDTH-1:0] weight_t;
  typedef logic signed [PARTIAL_WIDTH-1:0] partial_t;
  typedef logic signed [PARTIAL_SUM_WIDTH-1:0] partial_sum_t;
  typedef logic signed [TAP_SUM_WIDTH-1:0] tap_sum_t;
  typedef logic signed [PAIR_SUM_WIDTH-1:0] pair_sum_t;
  typedef logic signed [DECISION_WIDTH:0] metric_pair_t;
  typedef logic signed [DECISION_WIDTH-1:0] decision_t;
  typedef logic [DECISION_WIDTH-1:0] magnitude_t;
  typedef logic [DECISION_WIDTH:0] magnitude_pair_t;
  typedef logic signed [METRIC_WIDTH-1:0] metric_t;
  typedef logic [REFERENCE_WIDTH-1:0] reference_t;

  typedef struct packed {
    weight_t i;
    weight_t q;
  } weight_iq_t;

  typedef struct packed {
    partial_t high_i;
    partial_t high_q;
    partial_t low_i;
    partial_t low_q;
  } partials_t;

  // Record intake
  logic                                                                record_accept;
  logic            [                    FRAME_WIDTH-1:0]               record_offset;
  logic                                                                valid_p1;
  logic            [                    FRAME_WIDTH-1:0]               frame_p1;
  mnr_iq15_t       [                   NUM_ANTENNAS-1:0][REF_TAPS-1:0] y_p1;
  weight_iq_t      [                   NUM_ANTENNAS-1:0][REF_TAPS-1:0] fresh_weight_p1;
  logic                                                                valid_p2;
  logic            [                    FRAME_WIDTH-1:0]               frame_p2;
  mnr_iq15_t       [                   NUM_ANTENNAS-1:0][REF_TAPS-1:0] y_p2;
  weight_iq_t      [                   NUM_ANTENNAS-1:0][REF_TAPS-1:0] weight_p2;
  weight_iq_t      [                   NUM_ANTENNAS-1:0][REF_TAPS-1:0] held_weight_q;

  // Decision sum
  logic                                                                valid_p3;
  logic            [                    FRAME_WIDTH-1:0]               frame_p3;
  partials_t       [                          TERMS-1:0]               partials_p3;
  logic                                                                valid_p4;
  logic            [                    FRAME_WIDTH-1:0]               frame_p4;
  tap_sum_t        [                          TERMS-1:0]               tap_sum_p4;
  logic                                                                valid_p5;
  logic            [                    FRAME_WIDTH-1:0]               frame_p5;
  pair_sum_t       [                        TERMS/2-1:0]               pair_sum_p5;
  logic                                                                valid_p6;
  logic            [                    FRAME_WIDTH-1:0]               frame_p6;
  decision_t                                                           decision_p6;
  magnitude_t                                                          magnitude_p6;

  // Window of the last eight decisions
  decision_t       [                  DELIM_SYMBOLS-1:0]               history_q;
  magnitude_t      [                  DELIM_SYMBOLS-1:0]               magnitude_history_q;
  logic            [                    COUNT_WIDTH-1:0]               count_q;
  logic                                                                valid_p7;
  logic            [                    FRAME_WIDTH-1:0]               frame_p7;
  metric_pair_t    [                DELIM_SYMBOLS/2-1:0]               metric_pair_p7;
  magnitude_pair_t [                DELIM_SYMBOLS/2-1:0]               magnitude_pair_p7;
  logic signed     [              HALF_METRIC_WIDTH-1:0]               metric_low_half;
  logic signed     [              HALF_METRIC_WIDTH-1:0]               metric_high_half;
  logic            [              HALF_METRIC_WIDTH-1:0]               reference_low_half;
  logic            [              HALF_METRIC_WIDTH-1:0]               reference_high_half;
  logic                                                                valid_p8;
  logic            [                    FRAME_WIDTH-1:0]               frame_p8;
  metric_t                                                             metric_p8;
  reference_t                                                          reference_p8;

  // Threshold scaled by DELIM_BETA
  logic                                                                valid_p9;
  logic            [                    FRAME_WIDTH-1:0]               frame_p9;
  metric_t                                                             metric_p9;
  logic            [BETA_WIDTH+REFERENCE_HIGH_WIDTH-1:0]               beta_high_p9;
  logic            [ BETA_WIDTH+REFERENCE_LOW_WIDTH-1:0]               beta_low_p9;
  logic                                                                valid_p10;
  logic            [                    FRAME_WIDTH-1:0]               frame_p10;
  metric_t                                                             metric_p10;
  logic            [                   SCALED_WIDTH-1:0]               scaled_reference_p10;

  // Candidate state
  logic                                                                pending_q;
  logic            [                    FRAME_WIDTH-1:0]               candidate_frame_q;
  metric_t                                                             candidate_metric_q;
  logic                                                                finished_q;
  logic                                                                is_candidate;
  logic                                                                confirms;

  // Report stage
  logic                                                                report_valid_q;
  logic                                                                lookup_valid_q;
  logic            [                    FRAME_WIDTH-1:0]               report_frame_q;
  logic                                                                report_candidate_q;
  logic                                                                report_confirm_q;
  logic                                                                report_reject_q;
  logic            [                    FRAME_WIDTH-1:0]               report_last_frame_q;
  logic                                                                event_candidate_q;
  logic                                                                event_confirm_q;
  logic                                                                event_reject_q;
  logic            [                    FRAME_WIDTH-1:0]               event_last_frame_q;
  logic            [                     TIME_WIDTH-1:0]               event_rmarker_q;

  // Take records of this accumulation only
  assign record_offset = eng_delim_ref[0].frame - ctl_delim_start_frame;
  assign record_accept = ctl_delim_enable && !ctl_delim_start && !finished_q &&
      eng_delim_ref[0].valid && !record_offset[FRAME_WIDTH-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
    end else begin
      valid_p1 <= record_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (record_accept) begin
      frame_p1 <= eng_delim_ref[0].frame;
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        y_p1[antenna] <= eng_delim_ref[antenna].y;
        for (int tap = 0; tap < REF_TAPS; tap++) begin
          fresh_weight_p1[antenna][tap].i <= eng_delim_ref[antenna].h[tap].i;
          fresh_weight_p1[antenna][tap].q <= eng_delim_ref[antenna].h[tap].q;
        end
      end
    end
  end

  // Hold the weights while the estimator is stopped on a candidate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2 <= 1'b0;
    end else begin
      valid_p2 <= valid_p1 && !ctl_delim_start;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p1) begin
      frame_p2 <= frame_p1;
      y_p2 <= y_p1;
      weight_p2 <= pending_q ? held_weight_q : fresh_weight_p1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p1 && !pending_q) begin
      held_weight_q <= fresh_weight_p1;
    end
  end

  // Multiply y by the weights in two parts
  // The weights are the whole estimate H. A shifted 16-bit weight rounds to
  // zero or one early in a short preamble, and a window of such decisions
  // can pass the threshold on a few noise values.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p3 <= 1'b0;
    end else begin
      valid_p3 <= valid_p2 && !ctl_delim_start;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p2) begin
      frame_p3 <= frame_p2;
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        for (int tap = 0; tap < REF_TAPS; tap++) begin
          partials_p3[antenna*REF_TAPS+tap] <=
              multiply_parts(y_p2[antenna][tap], weight_p2[antenna][tap]);
        end
      end
    end
  end

  function automatic partials_t multiply_parts(input mnr_iq15_t y, input weight_iq_t weight);
    partials_t parts;
    parts.high_i = y.i * $signed(weight.i[WEIGHT_WIDTH-1:WEIGHT_LOW_WIDTH]);
    parts.high_q = y.q * $signed(weight.q[WEIGHT_WIDTH-1:WEIGHT_LOW_WIDTH]);
    parts.low_i  = y.i * $signed({1'b0, weight.i[WEIGHT_LOW_WIDTH-1:0]});
    parts.low_q  = y.q * $signed({1'b0, weight.q[WEIGHT_LOW_WIDTH-1:0]});
    return parts;
  endfunction

  // Add the products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p4 <= 1'b0;
      valid_p5 <= 1'b0;
      valid_p6 <= 1'b0;
    end else begin
      valid_p4 <= valid_p3 && !ctl_delim_start;
      valid_p5 <= valid_p4 && !ctl_delim_start;
      valid_p6 <= valid_p5 && !ctl_delim_start;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p3) begin
      frame_p4 <= frame_p3;
      for (int term = 0; term < TERMS; term++) begin
        tap_sum_p4[term] <= combine_parts(partials_p3[term]);
      end
    end
  end

  function automatic tap_sum_t combine_parts(input partials_t parts);
    partial_sum_t high_sum;
    partial_sum_t low_sum;
    high_sum = PARTIAL_SUM_WIDTH'(parts.high_i) + PARTIAL_SUM_WIDTH'(parts.high_q);
    low_sum  = PARTIAL_SUM_WIDTH'(parts.low_i) + PARTIAL_SUM_WIDTH'(parts.low_q);
    return (TAP_SUM_WIDTH'(high_sum) <<< WEIGHT_LOW_WIDTH) + TAP_SUM_WIDTH'(low_sum);
  endfunction

  always_ff @(posedge clk) begin
    if (valid_p4) begin
      frame_p5 <= frame_p4;
      for (int pair = 0; pair < TERMS / 2; pair++) begin
        pair_sum_p5[pair] <= PAIR_SUM_WIDTH'(tap_sum_p4[2*pair]) +
            PAIR_SUM_WIDTH'(tap_sum_p4[2*pair+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p5) begin
      frame_p6 <= frame_p5;
      decision_p6 <= DECISION_WIDTH'(pair_sum_p5[0]) + DECISION_WIDTH'(pair_sum_p5[1]) +
          DECISION_WIDTH'(pair_sum_p5[2]);
    end
  end

  assign magnitude_p6 = decision_p6[DECISION_WIDTH-1] ? magnitude_t'(-decision_p6) :
      magnitude_t'(decision_p6);

  // Shift the decision and its magnitude into the window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
      magnitude_history_q <= '0;
      count_q <= '0;
    end else if (ctl_delim_start) begin
      history_q <= '0;
      magnitude_history_q <= '0;
      count_q <= '0;
    end else if (valid_p6) begin
      history_q <= {decision_p6, history_q[DELIM_SYMBOLS-1:1]};
      magnitude_history_q <= {magnitude_p6, magnitude_history_q[DELIM_SYMBOLS-1:1]};
      if (count_q != COUNT_WIDTH'(DELIM_SYMBOLS)) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // Weigh the window by the pattern and sum its magnitudes in pairs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p7 <= 1'b0;
    end else begin
      valid_p7 <= valid_p6 && !ctl_delim_start;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p6) begin
      frame_p7 <= frame_p6;
      for (int pair = 0; pair < DELIM_SYMBOLS / 2; pair++) begin
        metric_pair_p7[pair] <= signed_term(
            window_entry(history_q, decision_p6, 2 * pair), DELIM_NEGATIVE[2*pair]
        ) + signed_term(
            window_entry(history_q, decision_p6, 2 * pair + 1), DELIM_NEGATIVE[2*pair+1]
        );
        magnitude_pair_p7[pair] <= magnitude_pair_t'(magnitude_entry(
            magnitude_history_q, magnitude_p6, 2 * pair
        )) + magnitude_pair_t'(magnitude_entry(
            magnitude_history_q, magnitude_p6, 2 * pair + 1
        ));
      end
    end
  end

  // Entry i of the window ending with the new decision, i = 7 being the newest
  function automatic decision_t window_entry(input decision_t [DELIM_SYMBOLS-1:0] history,
                                             input decision_t newest, input int index);
    if (index == DELIM_SYMBOLS - 1) return newest;
    return history[index+1];
  endfunction

  function automatic magnitude_t magnitude_entry(input magnitude_t [DELIM_SYMBOLS-1:0] history,
                                                 input magnitude_t newest, input int index);
    if (index == DELIM_SYMBOLS - 1) return newest;
    return history[index+1];
  endfunction

  function automatic metric_pair_t signed_term(input decision_t value, input logic negative);
    return negative ? -(DECISION_WIDTH + 1)'(value) : (DECISION_WIDTH + 1)'(value);
  endfunction

  // Finish the metric M and the reference Q
  assign metric_low_half = HALF_METRIC_WIDTH'(metric_pair_p7[0]) +
      HALF_METRIC_WIDTH'(metric_pair_p7[1]);
  assign metric_high_half = HALF_METRIC_WIDTH'(metric_pair_p7[2]) +
      HALF_METRIC_WIDTH'(metric_pair_p7[3]);
  assign reference_low_half = HALF_METRIC_WIDTH'(magnitude_pair_p7[0]) +
      HALF_METRIC_WIDTH'(magnitude_pair_p7[1]);
  assign reference_high_half = HALF_METRIC_WIDTH'(magnitude_pair_p7[2]) +
      HALF_METRIC_WIDTH'(magnitude_pair_p7[3]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p8 <= 1'b0;
    end else begin
      valid_p8 <= valid_p7 && !ctl_delim_start;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p7) begin
      frame_p8 <= frame_p7;
      metric_p8 <= METRIC_WIDTH'(metric_low_half) + METRIC_WIDTH'(metric_high_half);
      reference_p8 <= REFERENCE_WIDTH'(reference_low_half) + REFERENCE_WIDTH'(reference_high_half);
    end
  end

  // Scale Q by DELIM_BETA in two halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p9  <= 1'b0;
      valid_p10 <= 1'b0;
    end else begin
      valid_p9  <= valid_p8 && !ctl_delim_start;
      valid_p10 <= valid_p9 && !ctl_delim_start;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p8) begin
      frame_p9 <= frame_p8;
      metric_p9 <= metric_p8;
      beta_high_p9 <= cfg.delim_beta * reference_p8[REFERENCE_WIDTH-1:REFERENCE_LOW_WIDTH];
      beta_low_p9 <= cfg.delim_beta * reference_p8[REFERENCE_LOW_WIDTH-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p9) begin
      frame_p10 <= frame_p9;
      metric_p10 <= metric_p9;
      scaled_reference_p10 <= (SCALED_WIDTH'(beta_high_p9) << REFERENCE_LOW_WIDTH) +
          SCALED_WIDTH'(beta_low_p9);
    end
  end

  // Test the candidate and the confirmation
  assign is_candidate = count_q == COUNT_WIDTH'(DELIM_SYMBOLS) && metric_p10 > 0 &&
      (COMPARE_WIDTH'(metric_p10) <<< BETA_FRACTION_BITS) >=
      $signed(
      {1'b0, scaled_reference_p10}
  );
  assign confirms = pending_q && metric_p10 < candidate_metric_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q  <= 1'b0;
      finished_q <= 1'b0;
    end else if (ctl_delim_start) begin
      pending_q  <= 1'b0;
      finished_q <= 1'b0;
    end else if (valid_p10) begin
      pending_q  <= !confirms && is_candidate;
      finished_q <= confirms;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p10 && !confirms && is_candidate) begin
      candidate_frame_q  <= frame_p10;
      candidate_metric_q <= metric_p10;
    end
  end

  // Look up RMARKER for the frame after the last delimiter symbol
  // The history answers one clock after the frame number, so the report waits a clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid_q <= 1'b0;
      lookup_valid_q <= 1'b0;
    end else begin
      report_valid_q <= valid_p10 && !ctl_delim_start;
      lookup_valid_q <= report_valid_q && !ctl_delim_start;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p10) begin
      report_frame_q <= frame_p10;
      report_confirm_q <= confirms;
      report_reject_q <= pending_q && !confirms;
      report_candidate_q <= !confirms && is_candidate;
      report_last_frame_q <= (confirms || !is_candidate) ? candidate_frame_q : frame_p10;
      delim_front_lookup_frame <= candidate_frame_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delim_ctl_decision <= 1'b0;
      event_candidate_q  <= 1'b0;
      event_confirm_q    <= 1'b0;
      event_reject_q     <= 1'b0;
    end else begin
      delim_ctl_decision <= lookup_valid_q && !ctl_delim_start;
      event_candidate_q  <= lookup_valid_q && !ctl_delim_start && report_candidate_q;
      event_confirm_q    <= lookup_valid_q && !ctl_delim_start && report_confirm_q;
      event_reject_q     <= lookup_valid_q && !ctl_delim_start && report_reject_q;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_q) begin
      delim_ctl_decision_frame <= report_frame_q;
      event_last_frame_q <= report_last_frame_q;
      event_rmarker_q <= front_delim_boundary_time;
    end
  end

  always_comb begin
    delim_ctl_event.candidate = event_candidate_q;
    delim_ctl_event.confirm = event_confirm_q;
    delim_ctl_event.reject = event_reject_q;
    delim_ctl_event.last_frame = event_last_frame_q;
    delim_ctl_event.rmarker = event_rmarker_q;
  end

endmodule
