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
  localparam int WEIGHT_WIDTH = EST_WIDTH;
  localparam int WEIGHT_LOW_WIDTH = WEIGHT_WIDTH / 2;
  localparam int WEIGHT_HIGH_WIDTH = WEIGHT_WIDTH - WEIGHT_LOW_WIDTH;
  localparam int FACTOR_A_WIDTH = 16;
  localparam int FACTOR_B_WIDTH = WEIGHT_HIGH_WIDTH;
  localparam int PRODUCT_WIDTH = FACTOR_A_WIDTH + FACTOR_B_WIDTH;
  localparam int PART_SUM_WIDTH = PRODUCT_WIDTH + $clog2(2 * TAPS) + 1;
  localparam int DECISION_WIDTH = 47;
  localparam int METRIC_WIDTH = DECISION_WIDTH + 3;
  localparam int REFERENCE_WIDTH = DECISION_WIDTH + 3;
  localparam int BETA_WIDTH = 8;
  localparam int BETA_FRACTION_BITS = 8;
  localparam int CHUNK_WIDTH = 15;
  localparam int CHUNK_SUM_WIDTH = REFERENCE_WIDTH + BETA_WIDTH + 2;
  localparam int MARGIN_WIDTH = CHUNK_SUM_WIDTH + 1;
  localparam int COUNT_WIDTH = $clog2(DELIM_SYMBOLS + 1);

  // Steps of one record, counted from the clock after it is taken
  localparam int STEP_WIDTH = 4;
  localparam int STEP_LAST_PRODUCT = TAPS;
  localparam int STEP_SUM_FIRST = 2;
  localparam int STEP_SUM_LAST = TAPS + 1;
  localparam int STEP_DECISION_VALUE = TAPS + 2;
  localparam int STEP_METRIC = TAPS + 3;
  localparam int STEP_SCALED = TAPS + 4;
  localparam int STEP_COMPARE = TAPS + 5;
  localparam int STEP_REPORT = TAPS + 6;

  // Steps of the window sum, which runs after the decision enters the history
  localparam int WINDOW_STEP_WIDTH = 4;
  localparam int WINDOW_STEP_LAST = DELIM_SYMBOLS + 1;

  typedef logic signed [WEIGHT_WIDTH-1:0] weight_t;
  typedef logic signed [FACTOR_A_WIDTH-1:0] factor_a_t;
  typedef logic signed [FACTOR_B_WIDTH-1:0] factor_b_t;
  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic signed [PART_SUM_WIDTH-1:0] part_sum_t;
  typedef logic signed [DECISION_WIDTH-1:0] decision_t;
  typedef logic signed [METRIC_WIDTH-1:0] metric_t;
  typedef logic [REFERENCE_WIDTH-1:0] reference_t;
  typedef logic signed [CHUNK_SUM_WIDTH-1:0] chunk_sum_t;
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
  logic                               multiply;
  product_t   [      MULTIPLIERS-1:0] product_q;
  chunk_sum_t                         chunk_sum;

  // Decision z and the window terms
  part_sum_t                          high_sum_q;
  part_sum_t                          low_sum_q;
  decision_t                          decision_q;
  decision_t  [    DELIM_SYMBOLS-1:0] history_q;
  logic       [      COUNT_WIDTH-1:0] count_q;
  metric_t                            metric_q;
  margin_t                            margin_base_q;
  reference_t                         reference_q;
  reference_t                         older_reference_q;
  chunk_sum_t                         scaled_decision_q;
  chunk_sum_t                         older_scaled_reference_q;
  metric_t                            older_metric_q;
  margin_t                            older_margin_q;
  logic       [WINDOW_STEP_WIDTH-1:0] window_step_q;
  margin_t                            margin;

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
  // Steps 1 to 6 multiply y by the high and low halves of the weights. The
  // decision step multiplies z by DELIM_BETA, and the compare step the
  // window reference of the next decision, both in 15-bit chunks.
  function automatic factor_a_t chunk_of(input logic [REFERENCE_WIDTH-1:0] value, input int index);
    return factor_a_t'({1'b0, CHUNK_WIDTH'(value >> (CHUNK_WIDTH * index))});
  endfunction

  always_comb begin
    for (int multiplier = 0; multiplier < MULTIPLIERS; multiplier++) begin
      factor_b[multiplier] = factor_b_t'({1'b0, cfg.delim_beta});
      if (step_q == STEP_WIDTH'(STEP_METRIC)) begin
        factor_a[multiplier] = chunk_of(REFERENCE_WIDTH'(unsigned'(decision_q)), multiplier);
      end else begin
        factor_a[multiplier] = chunk_of(older_reference_q, multiplier);
      end
    end

    // Keep the sign of z in its top chunk
    if (step_q == STEP_WIDTH'(STEP_METRIC)) begin
      factor_a[MULTIPLIERS-1] = factor_a_t'(decision_q >>> (CHUNK_WIDTH * (MULTIPLIERS - 1)));
    end

    if (step_q <= STEP_WIDTH'(STEP_LAST_PRODUCT)) begin
      factor_a[0] = factor_a_t'(y_q[0].i);
      factor_a[1] = factor_a_t'(y_q[0].q);
      factor_a[2] = factor_a_t'(y_q[0].i);
      factor_a[3] = factor_a_t'(y_q[0].q);
      factor_b[0] = factor_b_t'(weight_q[0].i[WEIGHT_WIDTH-1:WEIGHT_LOW_WIDTH]);
      factor_b[1] = factor_b_t'(weight_q[0].q[WEIGHT_WIDTH-1:WEIGHT_LOW_WIDTH]);
      factor_b[2] = factor_b_t'({1'b0, weight_q[0].i[WEIGHT_LOW_WIDTH-1:0]});
      factor_b[3] = factor_b_t'({1'b0, weight_q[0].q[WEIGHT_LOW_WIDTH-1:0]});
    end
  end

  assign multiply = (step_q != '0 && step_q <= STEP_WIDTH'(STEP_LAST_PRODUCT)) ||
      step_q == STEP_WIDTH'(STEP_METRIC) || step_q == STEP_WIDTH'(STEP_COMPARE);

  always_ff @(posedge clk) begin
    if (multiply) begin
      for (int multiplier = 0; multiplier < MULTIPLIERS; multiplier++) begin
        product_q[multiplier] <= factor_a[multiplier] * factor_b[multiplier];
      end
    end
  end

  // Add the chunk products of DELIM_BETA
  // Only the top chunk of z can be negative, so every product is read as signed.
  always_comb begin
    chunk_sum_t low_pair;
    chunk_sum_t high_pair;
    low_pair  = chunk_sum_t'(product_q[0]) + (chunk_sum_t'(product_q[1]) <<< CHUNK_WIDTH);
    high_pair = chunk_sum_t'(product_q[2]) + (chunk_sum_t'(product_q[3]) <<< CHUNK_WIDTH);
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
    if (step_q == STEP_WIDTH'(STEP_DECISION_VALUE)) begin
      decision_q <= (DECISION_WIDTH'(high_sum_q) <<< WEIGHT_LOW_WIDTH) + DECISION_WIDTH'(low_sum_q);
    end
  end

  // Enter z into the window
  // M and the compare margin come from sums over the seven older entries,
  // prepared after the previous decision, plus the term of z itself.
  function automatic reference_t magnitude(input decision_t value);
    return value[DECISION_WIDTH-1] ? reference_t'(-metric_t'(value)) : reference_t'(metric_t'(value));
  endfunction

  function automatic metric_t signed_term(input decision_t value, input logic negative);
    return negative ? -metric_t'(value) : metric_t'(value);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
      count_q   <= '0;
    end else if (ctl_delim_start) begin
      history_q <= '0;
      count_q   <= '0;
    end else if (step_q == STEP_WIDTH'(STEP_METRIC)) begin
      history_q <= {decision_q, history_q[DELIM_SYMBOLS-1:1]};
      if (count_q != COUNT_WIDTH'(DELIM_SYMBOLS)) begin
        count_q <= count_q + 1'b1;
      end
    end else if (window_step_q != '0 && window_step_q < WINDOW_STEP_WIDTH'(WINDOW_STEP_LAST)) begin
      history_q <= {history_q[0], history_q[DELIM_SYMBOLS-1:1]};
    end
  end

  always_ff @(posedge clk) begin
    if (step_q == STEP_WIDTH'(STEP_METRIC)) begin
      metric_q <= older_metric_q + signed_term(decision_q, DELIM_NEGATIVE[DELIM_SYMBOLS-1]);
      margin_base_q <= older_margin_q + (margin_t'(signed_term(
          decision_q, DELIM_NEGATIVE[DELIM_SYMBOLS-1]
      )) <<< BETA_FRACTION_BITS);
      reference_q <= older_reference_q + magnitude(decision_q);
    end
  end

  always_ff @(posedge clk) begin
    if (step_q == STEP_WIDTH'(STEP_SCALED)) begin
      scaled_decision_q <= chunk_sum;
    end
  end

  // Slide the reference of the older entries
  // After the shift, entry 0 is the one that just left the window.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_reference_q <= '0;
      older_scaled_reference_q <= '0;
    end else if (ctl_delim_start) begin
      older_reference_q <= '0;
      older_scaled_reference_q <= '0;
    end else if (step_q == STEP_WIDTH'(STEP_SCALED)) begin
      older_reference_q <= reference_q - magnitude(history_q[0]);
    end else if (step_q == STEP_WIDTH'(STEP_REPORT)) begin
      older_scaled_reference_q <= chunk_sum;
    end
  end

  // Sum the older entries by the pattern
  // The history turns once round, so entry k of the next window passes
  // position 0 at window step k + 1 and the order is restored at the end.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_step_q <= '0;
    end else if (ctl_delim_start) begin
      window_step_q <= '0;
    end else if (step_q == STEP_WIDTH'(STEP_METRIC)) begin
      window_step_q <= WINDOW_STEP_WIDTH'(1);
    end else if (window_step_q == WINDOW_STEP_WIDTH'(WINDOW_STEP_LAST)) begin
      window_step_q <= '0;
    end else if (window_step_q != '0) begin
      window_step_q <= window_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_metric_q <= '0;
      older_margin_q <= '0;
    end else if (ctl_delim_start) begin
      older_metric_q <= '0;
      older_margin_q <= '0;
    end else if (window_step_q == WINDOW_STEP_WIDTH'(1)) begin
      older_metric_q <= '0;
    end else if (window_step_q != '0 && window_step_q < WINDOW_STEP_WIDTH'(WINDOW_STEP_LAST)) begin
      older_metric_q <= older_metric_q +
          signed_term(history_q[0],
                      DELIM_NEGATIVE[$clog2(DELIM_SYMBOLS)'(window_step_q-WINDOW_STEP_WIDTH'(2))]);
    end else if (window_step_q == WINDOW_STEP_WIDTH'(WINDOW_STEP_LAST)) begin
      older_margin_q <= (margin_t'(older_metric_q) <<< BETA_FRACTION_BITS) -
          margin_t'(older_scaled_reference_q);
    end
  end

  // Test the candidate and the confirmation
  // The margin is 256 M - DELIM_BETA Q, with DELIM_BETA |z| taken as the
  // magnitude of DELIM_BETA z.
  assign margin = margin_base_q - (scaled_decision_q[CHUNK_SUM_WIDTH-1] ?
      -margin_t'(scaled_decision_q) : margin_t'(scaled_decision_q));

  assign is_candidate = count_q == COUNT_WIDTH'(DELIM_SYMBOLS) && metric_q > 0 && !margin[MARGIN_WIDTH-1];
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
