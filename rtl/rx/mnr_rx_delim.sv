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
  localparam int TAPS = NUM_ANTENNAS * REF_TAPS;
  localparam int MULTIPLIERS = 4;
  localparam int WINDOW = DELIM_SYMBOLS - 1;
  localparam int WEIGHT_WIDTH = EST_WIDTH;
  localparam int WEIGHT_LOW_WIDTH = WEIGHT_WIDTH / 2;
  localparam int WEIGHT_HIGH_WIDTH = WEIGHT_WIDTH - WEIGHT_LOW_WIDTH;
  localparam int CHUNK_WIDTH = 14;
  localparam int FACTOR_A_WIDTH = CORR_WIDTH;
  localparam int FACTOR_B_WIDTH = WEIGHT_HIGH_WIDTH;
  localparam int PRODUCT_WIDTH = FACTOR_A_WIDTH + FACTOR_B_WIDTH;

  // Twelve products of a 15-bit y and a 27-bit H stay below 2^44, so z fits
  // 45 bits and each sum of half products 32 bits, with no overflow.
  localparam int PART_SUM_WIDTH = 32;
  localparam int DECISION_WIDTH = 45;
  localparam int METRIC_WIDTH = DECISION_WIDTH + 3;
  localparam int REFERENCE_WIDTH = DECISION_WIDTH + 3;
  localparam int BETA_FRACTION_BITS = 8;
  localparam int MARGIN_WIDTH = METRIC_WIDTH + BETA_FRACTION_BITS + 2;
  localparam int COUNT_WIDTH = $clog2(DELIM_SYMBOLS + 1);
  localparam int INDEX_WIDTH = $clog2(DELIM_SYMBOLS);

  // Steps of one record, counted from the clock after it is taken
  localparam int STEP_WIDTH = 4;
  localparam int STEP_LAST_PRODUCT = TAPS;
  localparam int STEP_SUM_FIRST = 2;
  localparam int STEP_SUM_LAST = TAPS + 1;
  localparam int STEP_DECISION = TAPS + 2;
  localparam int STEP_ENTER = TAPS + 3;
  localparam int STEP_SCALED = TAPS + 4;
  localparam int STEP_COMPARE = TAPS + 5;
  localparam int STEP_REPORT = TAPS + 6;

  // Steps of the window sums, which run after z enters the history
  localparam int WINDOW_STEP_WIDTH = 4;
  localparam int WINDOW_STEP_MARGIN = WINDOW + 1;

  typedef logic signed [WEIGHT_WIDTH-1:0] weight_t;
  typedef logic signed [FACTOR_A_WIDTH-1:0] factor_a_t;
  typedef logic signed [FACTOR_B_WIDTH-1:0] factor_b_t;
  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic signed [PART_SUM_WIDTH-1:0] part_sum_t;
  typedef logic signed [DECISION_WIDTH-1:0] decision_t;
  typedef logic signed [METRIC_WIDTH-1:0] metric_t;
  typedef logic [REFERENCE_WIDTH-1:0] reference_t;
  typedef logic signed [MARGIN_WIDTH-1:0] margin_t;

  typedef struct packed {
    weight_t i;
    weight_t q;
  } weight_iq_t;

  // Record operands
  logic                               record_accept;
  logic       [      FRAME_WIDTH-1:0] record_offset;
  logic       [       STEP_WIDTH-1:0] step_q;
  logic       [      FRAME_WIDTH-1:0] frame_q;
  mnr_iq15_t  [             TAPS-1:0] y_q;
  weight_iq_t [             TAPS-1:0] weight_q;

  // Shared multipliers
  factor_a_t  [      MULTIPLIERS-1:0] factor_a;
  factor_b_t  [      MULTIPLIERS-1:0] factor_b;
  factor_b_t                          decision_scale;
  logic                               multiply;
  product_t   [      MULTIPLIERS-1:0] product_q;
  margin_t                            chunk_sum;

  // Decision z and the window of the older decisions
  part_sum_t                          high_sum_q;
  part_sum_t                          low_sum_q;
  decision_t                          decision_q;
  decision_t  [           WINDOW-1:0] history_q;
  logic       [      COUNT_WIDTH-1:0] count_q;
  logic       [WINDOW_STEP_WIDTH-1:0] window_step_q;
  logic                               window_active;
  metric_t                            metric_q;
  metric_t                            older_metric_q;
  reference_t                         older_reference_q;
  margin_t                            older_margin_q;
  margin_t                            scaled_decision_q;
  decision_t                          metric_value;
  logic                               metric_negative;
  decision_t                          metric_flipped;
  metric_t                            metric_sum;
  decision_t                          reference_value;
  logic                               reference_flip;
  decision_t                          reference_flipped;
  margin_t                            margin_addend;
  margin_t                            margin_sum;

  // Candidate state
  logic                               pending_q;
  logic       [      FRAME_WIDTH-1:0] candidate_frame_q;
  metric_t                            candidate_metric_q;
  logic                               finished_q;
  logic                               is_candidate;
  logic                               confirms;

  // Report stage
  logic                               report_valid_q;
  logic                               report_candidate_q;
  logic                               report_confirm_q;
  logic                               report_reject_q;
  logic       [      FRAME_WIDTH-1:0] report_last_frame_q;
  logic                               event_candidate_q;
  logic                               event_confirm_q;
  logic                               event_reject_q;
  logic       [      FRAME_WIDTH-1:0] event_last_frame_q;
  logic       [       TIME_WIDTH-1:0] event_rmarker_q;

  // Take records of this accumulation only
  assign record_offset = eng_delim_ref[0].frame - ctl_delim_start_frame;
  assign record_accept = ctl_delim_enable && !ctl_delim_start && !finished_q &&
      eng_delim_ref[0].valid && !record_offset[FRAME_WIDTH-1];

  // Count the steps of a record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (ctl_delim_start) begin
      step_q <= '0;
    end else if (record_accept) begin
      step_q <= STEP_WIDTH'(1);
    end else if (step_q == STEP_WIDTH'(STEP_REPORT)) begin
      step_q <= '0;
    end else if (step_q != '0) begin
      step_q <= step_q + 1'b1;
    end
  end

  // Load the record, then rotate one tap down per product step
  // The weights go round exactly once, so while a candidate is pending they
  // still hold the candidate record's weights for the frames after it.
  always_ff @(posedge clk) begin
    if (record_accept) begin
      frame_q <= eng_delim_ref[0].frame;
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        for (int tap = 0; tap < REF_TAPS; tap++) begin
          y_q[antenna*REF_TAPS+tap] <= eng_delim_ref[antenna].y[tap];
        end
      end
    end else if (step_q != '0 && step_q <= STEP_WIDTH'(STEP_LAST_PRODUCT)) begin
      y_q <= {y_q[0], y_q[TAPS-1:1]};
    end
  end

  always_ff @(posedge clk) begin
    if (record_accept && !pending_q) begin
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        for (int tap = 0; tap < REF_TAPS; tap++) begin
          weight_q[antenna*REF_TAPS+tap].i <= eng_delim_ref[antenna].h[tap].i;
          weight_q[antenna*REF_TAPS+tap].q <= eng_delim_ref[antenna].h[tap].q;
        end
      end
    end else if (step_q != '0 && step_q <= STEP_WIDTH'(STEP_LAST_PRODUCT)) begin
      weight_q <= {weight_q[0], weight_q[TAPS-1:1]};
    end
  end

  // Pick the factors of each step
  // The product steps multiply y by the high and low halves of the weights.
  // The enter step multiplies z by 256 d[7] - DELIM_BETA sign(z), which gives
  // the whole term of z in 256 M - DELIM_BETA Q. The compare step multiplies
  // the reference of the next window by -DELIM_BETA. Both use 14-bit chunks.
  function automatic factor_a_t chunk_of(input logic [REFERENCE_WIDTH-1:0] value, input int index);
    return factor_a_t'({1'b0, CHUNK_WIDTH'(value >> (CHUNK_WIDTH * index))});
  endfunction

  assign decision_scale = (DELIM_NEGATIVE[DELIM_SYMBOLS-1] ? -factor_b_t'(256) : factor_b_t'(256))
      - (decision_q[DECISION_WIDTH-1] ? -factor_b_t'(cfg.delim_beta) : factor_b_t'(cfg.delim_beta));

  always_comb begin
    for (int multiplier = 0; multiplier < MULTIPLIERS; multiplier++) begin
      if (step_q == STEP_WIDTH'(STEP_ENTER)) begin
        factor_a[multiplier] = chunk_of(REFERENCE_WIDTH'(unsigned'(decision_q)), multiplier);
        factor_b[multiplier] = decision_scale;
      end else begin
        factor_a[multiplier] = chunk_of(older_reference_q, multiplier);
        factor_b[multiplier] = -factor_b_t'(cfg.delim_beta);
      end
    end

    // Keep the sign of z in its top chunk
    if (step_q == STEP_WIDTH'(STEP_ENTER)) begin
      factor_a[MULTIPLIERS-1] = factor_a_t'(decision_q >>> (CHUNK_WIDTH * (MULTIPLIERS - 1)));
    end

    if (step_q <= STEP_WIDTH'(STEP_LAST_PRODUCT)) begin
      factor_a[0] = y_q[0].i;
      factor_a[1] = y_q[0].q;
      factor_a[2] = y_q[0].i;
      factor_a[3] = y_q[0].q;
      factor_b[0] = factor_b_t'(weight_q[0].i[WEIGHT_WIDTH-1:WEIGHT_LOW_WIDTH]);
      factor_b[1] = factor_b_t'(weight_q[0].q[WEIGHT_WIDTH-1:WEIGHT_LOW_WIDTH]);
      factor_b[2] = factor_b_t'({1'b0, weight_q[0].i[WEIGHT_LOW_WIDTH-1:0]});
      factor_b[3] = factor_b_t'({1'b0, weight_q[0].q[WEIGHT_LOW_WIDTH-1:0]});
    end
  end

  assign multiply = (step_q != '0 && step_q <= STEP_WIDTH'(STEP_LAST_PRODUCT)) ||
      step_q == STEP_WIDTH'(STEP_ENTER) || step_q == STEP_WIDTH'(STEP_COMPARE);

  always_ff @(posedge clk) begin
    if (multiply) begin
      for (int multiplier = 0; multiplier < MULTIPLIERS; multiplier++) begin
        product_q[multiplier] <= factor_a[multiplier] * factor_b[multiplier];
      end
    end
  end

  // Add the chunk products
  always_comb begin
    margin_t low_pair;
    margin_t high_pair;
    low_pair  = margin_t'(product_q[0]) + (margin_t'(product_q[1]) <<< CHUNK_WIDTH);
    high_pair = margin_t'(product_q[2]) + (margin_t'(product_q[3]) <<< CHUNK_WIDTH);
    chunk_sum = low_pair + (high_pair <<< (2 * CHUNK_WIDTH));
  end

  // Sum the high and low halves of the twelve products
  always_ff @(posedge clk) begin
    if (step_q >= STEP_WIDTH'(STEP_SUM_FIRST) && step_q <= STEP_WIDTH'(STEP_SUM_LAST)) begin
      high_sum_q <= (step_q == STEP_WIDTH'(STEP_SUM_FIRST) ? '0 : high_sum_q) +
          part_sum_t'(product_q[0]) + part_sum_t'(product_q[1]);
      low_sum_q <= (step_q == STEP_WIDTH'(STEP_SUM_FIRST) ? '0 : low_sum_q) +
          part_sum_t'(product_q[2]) + part_sum_t'(product_q[3]);
    end
  end

  always_ff @(posedge clk) begin
    if (step_q == STEP_WIDTH'(STEP_DECISION)) begin
      decision_q <= (DECISION_WIDTH'(high_sum_q) <<< WEIGHT_LOW_WIDTH) + DECISION_WIDTH'(low_sum_q);
    end
  end

  // Enter z into the history and turn the history once round
  // Entry k of the next window passes position 0 at window step k + 1, and
  // the order is back in place after the last step.
  assign window_active = window_step_q != '0 && window_step_q <= WINDOW_STEP_WIDTH'(WINDOW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
      count_q   <= '0;
    end else if (ctl_delim_start) begin
      history_q <= '0;
      count_q   <= '0;
    end else if (step_q == STEP_WIDTH'(STEP_ENTER)) begin
      history_q <= {decision_q, history_q[WINDOW-1:1]};
      if (count_q != COUNT_WIDTH'(DELIM_SYMBOLS)) begin
        count_q <= count_q + 1'b1;
      end
    end else if (window_active) begin
      history_q <= {history_q[0], history_q[WINDOW-1:1]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_step_q <= '0;
    end else if (ctl_delim_start) begin
      window_step_q <= '0;
    end else if (step_q == STEP_WIDTH'(STEP_ENTER)) begin
      window_step_q <= WINDOW_STEP_WIDTH'(1);
    end else if (window_step_q == WINDOW_STEP_WIDTH'(WINDOW_STEP_MARGIN)) begin
      window_step_q <= '0;
    end else if (window_step_q != '0) begin
      window_step_q <= window_step_q + 1'b1;
    end
  end

  // Add a signed decision for M, or an older one for the next window
  assign metric_value = window_active ? history_q[0] : decision_q;
  assign metric_negative = window_active ?
      DELIM_NEGATIVE[INDEX_WIDTH'(window_step_q-1'b1)] : DELIM_NEGATIVE[DELIM_SYMBOLS-1];
  assign metric_flipped = metric_value ^ {DECISION_WIDTH{metric_negative}};
  assign metric_sum = (window_step_q == WINDOW_STEP_WIDTH'(1) ? '0 : older_metric_q) +
      metric_t'(metric_flipped) + METRIC_WIDTH'(metric_negative);

  always_ff @(posedge clk) begin
    if (step_q == STEP_WIDTH'(STEP_ENTER)) begin
      metric_q <= metric_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_metric_q <= '0;
    end else if (ctl_delim_start) begin
      older_metric_q <= '0;
    end else if (window_active) begin
      older_metric_q <= metric_sum;
    end
  end

  // Slide the reference of the older decisions
  // The oldest entry leaves before z enters, so one adder serves both.
  assign reference_value = (step_q == STEP_WIDTH'(STEP_DECISION)) ? history_q[0] : decision_q;
  assign reference_flip = reference_value[DECISION_WIDTH-1] ^ (step_q == STEP_WIDTH'(STEP_DECISION));

  assign reference_flipped = reference_value ^ {DECISION_WIDTH{reference_flip}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_reference_q <= '0;
    end else if (ctl_delim_start) begin
      older_reference_q <= '0;
    end else if (step_q == STEP_WIDTH'(STEP_DECISION) || step_q == STEP_WIDTH'(STEP_ENTER)) begin
      older_reference_q <= older_reference_q +
          reference_t'(metric_t'(reference_flipped)) +
          REFERENCE_WIDTH'(reference_flip);
    end
  end

  // Hold the scaled term of z
  always_ff @(posedge clk) begin
    if (step_q == STEP_WIDTH'(STEP_SCALED)) begin
      scaled_decision_q <= chunk_sum;
    end
  end

  // Form the margin 256 M - DELIM_BETA Q, or the margin of the older entries
  // The report step loads -DELIM_BETA Q of the next window, and the last
  // window step adds 256 M of the next window to it.
  assign margin_addend = (window_step_q == WINDOW_STEP_WIDTH'(WINDOW_STEP_MARGIN)) ?
      margin_t'(older_metric_q) <<< BETA_FRACTION_BITS : scaled_decision_q;
  assign margin_sum = older_margin_q + margin_addend;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_margin_q <= '0;
    end else if (ctl_delim_start) begin
      older_margin_q <= '0;
    end else if (step_q == STEP_WIDTH'(STEP_REPORT)) begin
      older_margin_q <= chunk_sum;
    end else if (window_step_q == WINDOW_STEP_WIDTH'(WINDOW_STEP_MARGIN)) begin
      older_margin_q <= margin_sum;
    end
  end

  // Test the candidate and the confirmation
  assign is_candidate = count_q == COUNT_WIDTH'(DELIM_SYMBOLS) && metric_q > 0 &&
      !margin_sum[MARGIN_WIDTH-1];
  assign confirms = pending_q && metric_q < candidate_metric_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q  <= 1'b0;
      finished_q <= 1'b0;
    end else if (ctl_delim_start) begin
      pending_q  <= 1'b0;
      finished_q <= 1'b0;
    end else if (step_q == STEP_WIDTH'(STEP_COMPARE)) begin
      pending_q  <= !confirms && is_candidate;
      finished_q <= confirms;
    end
  end

  always_ff @(posedge clk) begin
    if (step_q == STEP_WIDTH'(STEP_COMPARE) && !confirms && is_candidate) begin
      candidate_frame_q  <= frame_q;
      candidate_metric_q <= metric_q;
    end
  end

  // Look up RMARKER for the frame after the last delimiter symbol
  // The history answers one clock after the frame number. The candidate is
  // set at least a record earlier, so its lookup is always ready.
  assign delim_front_lookup_frame = candidate_frame_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid_q <= 1'b0;
    end else begin
      report_valid_q <= step_q == STEP_WIDTH'(STEP_COMPARE) && !ctl_delim_start;
    end
  end

  always_ff @(posedge clk) begin
    if (step_q == STEP_WIDTH'(STEP_COMPARE)) begin
      report_confirm_q <= confirms;
      report_reject_q <= pending_q && !confirms;
      report_candidate_q <= !confirms && is_candidate;
      report_last_frame_q <= (confirms || !is_candidate) ? candidate_frame_q : frame_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delim_ctl_decision <= 1'b0;
      event_candidate_q  <= 1'b0;
      event_confirm_q    <= 1'b0;
      event_reject_q     <= 1'b0;
    end else begin
      delim_ctl_decision <= report_valid_q && !ctl_delim_start;
      event_candidate_q  <= report_valid_q && !ctl_delim_start && report_candidate_q;
      event_confirm_q    <= report_valid_q && !ctl_delim_start && report_confirm_q;
      event_reject_q     <= report_valid_q && !ctl_delim_start && report_reject_q;
    end
  end

  always_ff @(posedge clk) begin
    if (report_valid_q) begin
      delim_ctl_decision_frame <= frame_q;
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
