// Viterbi add-compare-select

module mnr_rx_viterbi_acs
  import mnr_pkg::*;
  import mnr_rx_viterbi_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           vit_acs_restart,
    input logic           vit_acs_step_p0,
    input vit_soft_pair_t vit_acs_soft_p0,

    output logic           acs_vit_busy,
    output logic           acs_vit_word_valid,
    output vit_decisions_t acs_vit_word,
    output logic           acs_vit_best_valid,
    output vit_state_t     acs_vit_best_state
);

  localparam int LAST_BUTTERFLY = VIT_BUTTERFLIES - 1;
  localparam int RADIX = 2;

  typedef logic [VIT_BUTTERFLY_WIDTH-1:0] butterfly_t;
  typedef logic [VIT_BRANCH_WIDTH-1:0] branch_t;

  // Branch cost of one coded bit. A soft value of -32 counts as -31, and the
  // cost (0 to 62) is formed modulo 64.
  function automatic logic [VIT_COST_WIDTH-1:0] coded_cost(logic coded,
                                                           logic signed [VIT_SOFT_WIDTH-1:0] value);
    localparam logic signed [VIT_SOFT_WIDTH-1:0] LOWEST = -VIT_SOFT_WIDTH'(VIT_SOFT_LIMIT);
    localparam logic [VIT_COST_WIDTH-1:0] OFFSET = VIT_COST_WIDTH'(VIT_SOFT_LIMIT);
    logic signed [VIT_SOFT_WIDTH-1:0] clamped;
    clamped = (value < LOWEST) ? LOWEST : value;
    return coded ? OFFSET + clamped : OFFSET - clamped;
  endfunction

  // Coded pair {g1, g0} from state {j, p} on input b
  function automatic logic [RADIX-1:0] branch_kind(logic input_bit, butterfly_t butterfly,
                                                   logic predecessor_bit);
    logic [VIT_STATE_BITS:0] window;
    window = {input_bit, butterfly, predecessor_bit};
    return {^(window & CONV_G1), ^(window & CONV_G0)};
  endfunction

  branch_t branch_q[VIT_BRANCH_KINDS];
  logic run_q;
  butterfly_t butterfly_q;
  logic last_issue;

  vit_metric_t metric_q[VIT_STATES];

  logic valid_p2;
  logic last_p2;
  butterfly_t butterfly_p2;
  vit_metric_t candidate_p2[RADIX][RADIX];

  logic [RADIX-1:0] choose_odd;
  vit_metric_t survivor[RADIX];
  logic valid_p3;
  logic last_p3;
  butterfly_t butterfly_p3;
  vit_metric_t next_q[RADIX][VIT_BUTTERFLIES];
  logic [VIT_BUTTERFLIES-1:0] decision_q[RADIX];

  logic upper_wins;
  logic valid_p4;
  logic last_p4;
  logic first_p4;
  vit_metric_t pair_metric_p4;
  vit_state_t pair_state_p4;

  logic take_pair;
  vit_metric_t best_metric_q;

  // Run 32 butterflies a step. A pair in the clock of a restart starts the
  // first step of the new frame.
  assign last_issue = run_q && (butterfly_q == VIT_BUTTERFLY_WIDTH'(LAST_BUTTERFLY));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      butterfly_q <= '0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
      valid_p4 <= 1'b0;
      acs_vit_best_valid <= 1'b0;
    end else if (vit_acs_restart) begin
      run_q <= vit_acs_step_p0;
      butterfly_q <= '0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
      valid_p4 <= 1'b0;
      acs_vit_best_valid <= 1'b0;
    end else begin
      if (vit_acs_step_p0) begin
        run_q <= 1'b1;
        butterfly_q <= '0;
      end else if (run_q) begin
        run_q <= !last_issue;
        butterfly_q <= butterfly_q + 1'b1;
      end
      valid_p2 <= run_q;
      valid_p3 <= valid_p2;
      valid_p4 <= valid_p3;
      acs_vit_best_valid <= valid_p4 && last_p4;
    end
  end

  assign acs_vit_busy = run_q || valid_p2 || valid_p3 || valid_p4 || acs_vit_best_valid;

  // Compute the branch costs
  always_ff @(posedge clk) begin
    if (vit_acs_step_p0) begin
      for (int kind = 0; kind < VIT_BRANCH_KINDS; kind++) begin
        branch_q[kind] <= branch_t'(coded_cost(kind[0], vit_acs_soft_p0.g0)) +
            branch_t'(coded_cost(kind[1], vit_acs_soft_p0.g1));
      end
    end
  end

  // Shift the old metrics two states a butterfly
  always_ff @(posedge clk) begin
    if (vit_acs_restart) begin
      metric_q[0] <= '0;
      for (int state = 1; state < VIT_STATES; state++) begin
        metric_q[state] <= VIT_METRIC_WIDTH'(VIT_START_PENALTY);
      end
    end else if (valid_p3 && last_p3) begin
      for (int state = 0; state < VIT_BUTTERFLIES; state++) begin
        metric_q[state] <= next_q[0][state];
        metric_q[state+VIT_BUTTERFLIES] <= next_q[1][state];
      end
    end else if (run_q) begin
      for (int state = 0; state < VIT_STATES - RADIX; state++) begin
        metric_q[state] <= metric_q[state+RADIX];
      end
    end
  end

  // Add branch costs
  always_ff @(posedge clk) begin
    if (run_q) begin
      last_p2 <= last_issue;
      butterfly_p2 <= butterfly_q;
      for (int input_bit = 0; input_bit < RADIX; input_bit++) begin
        for (int odd = 0; odd < RADIX; odd++) begin
          candidate_p2[input_bit][odd] <= metric_q[odd] +
              VIT_METRIC_WIDTH'(branch_q[branch_kind(input_bit[0], butterfly_q, odd[0])]);
        end
      end
    end
  end

  // Select, ties to the even predecessor
  always_comb begin
    for (int input_bit = 0; input_bit < RADIX; input_bit++) begin
      choose_odd[input_bit] =
          vit_metric_less(candidate_p2[input_bit][1], candidate_p2[input_bit][0]);
      survivor[input_bit] = candidate_p2[input_bit][choose_odd[input_bit]];
    end
  end

  // Collect metrics and decisions in state order
  always_ff @(posedge clk) begin
    if (valid_p2) begin
      last_p3 <= last_p2;
      butterfly_p3 <= butterfly_p2;
      for (int input_bit = 0; input_bit < RADIX; input_bit++) begin
        for (int state = 0; state < VIT_BUTTERFLIES - 1; state++) begin
          next_q[input_bit][state] <= next_q[input_bit][state+1];
        end
        next_q[input_bit][VIT_BUTTERFLIES-1] <= survivor[input_bit];
        decision_q[input_bit] <= {
          choose_odd[input_bit], decision_q[input_bit][VIT_BUTTERFLIES-1:1]
        };
      end
    end
  end

  assign acs_vit_word_valid = valid_p3 && last_p3;
  assign acs_vit_word = {decision_q[1], decision_q[0]};

  // Pick state j or j + 32, ties to j
  assign upper_wins = vit_metric_less(next_q[1][VIT_BUTTERFLIES-1], next_q[0][VIT_BUTTERFLIES-1]);

  always_ff @(posedge clk) begin
    if (valid_p3) begin
      last_p4 <= last_p3;
      first_p4 <= (butterfly_p3 == '0);
      pair_metric_p4 <= next_q[upper_wins][VIT_BUTTERFLIES-1];
      pair_state_p4 <= {upper_wins, butterfly_p3};
    end
  end

  // Keep the best state, ties to the lower index
  assign take_pair = first_p4 || vit_metric_less(
      pair_metric_p4, best_metric_q
  ) || ((pair_metric_p4 == best_metric_q) && (pair_state_p4 < acs_vit_best_state));

  always_ff @(posedge clk) begin
    if (valid_p4 && take_pair) begin
      best_metric_q <= pair_metric_p4;
      acs_vit_best_state <= pair_state_p4;
    end
  end

endmodule
