// Adaptive complex notch

module mnr_rx_notch
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
  import mnr_rx_notch_table_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input mnr_notch_cfg_t cfg,

    input logic                          cond_notch_enable_p0,
    input logic                          cond_notch_freeze_p0,
    input logic          [NUM_LANES-1:0] cond_notch_valid_p0,
    input mnr_notch_iq_t [NUM_LANES-1:0] cond_notch_sample_p0,

    input logic                      search_notch_find_q,
    input logic [NOTCH_FFT_LOG2-1:0] search_notch_bin_q,

    output logic          [NUM_LANES-1:0] notch_cond_valid_p7,
    output mnr_notch_iq_t [NUM_LANES-1:0] notch_cond_sample_p7,

    output logic notch_search_open_p7,
    output logic notch_search_open_q,

    output logic notch_cond_restart_q,

    output logic                             notch_host_found_q,
    output logic [NOTCH_FREQUENCY_WIDTH-1:0] notch_host_frequency_q
);

  localparam int MIX_PRODUCT_WIDTH = NOTCH_DATA_WIDTH + NOTCH_TABLE_WIDTH - 1;
  localparam int SUM_WIDTH = MIX_PRODUCT_WIDTH + 3;
  localparam int UPDATE_WIDTH = NOTCH_ESTIMATE_WIDTH + 3;
  localparam int REMOD_PRODUCT_WIDTH = NOTCH_MANTISSA_WIDTH + NOTCH_TABLE_WIDTH - 1;
  localparam int REMOD_SUM_WIDTH = REMOD_PRODUCT_WIDTH + 1;
  localparam int EXPONENT_WIDTH = 2;
  localparam int EXPONENT_MAX = NOTCH_REMOD_WIDTH - NOTCH_MANTISSA_WIDTH;
  localparam int SCALED_WIDTH = REMOD_SUM_WIDTH + EXPONENT_MAX;
  localparam int REMOD_FRACTION = 8;
  localparam int OUTPUT_SUM_WIDTH = SCALED_WIDTH - REMOD_FRACTION + 1;
  localparam int LENGTH_WIDTH = 4;
  localparam int INDEX_LOW = NOTCH_PHASE_WIDTH - NOTCH_TABLE_INDEX_WIDTH;

  localparam logic [NOTCH_PHASE_WIDTH-1:0] INDEX_ROUND = NOTCH_PHASE_WIDTH'(1) << (INDEX_LOW - 1);
  localparam logic signed [SCALED_WIDTH-1:0] REMOD_ROUND = SCALED_WIDTH'(1) <<< (REMOD_FRACTION - 1);
  localparam logic signed [OUTPUT_SUM_WIDTH-1:0] DATA_MAX = OUTPUT_SUM_WIDTH'(
      2 ** (NOTCH_DATA_WIDTH - 1) - 1);
  localparam logic signed [OUTPUT_SUM_WIDTH-1:0] DATA_MIN = -DATA_MAX;

  typedef struct packed {
    logic signed [MIX_PRODUCT_WIDTH-1:0] i_cos;
    logic signed [MIX_PRODUCT_WIDTH-1:0] q_sin;
    logic signed [MIX_PRODUCT_WIDTH-1:0] q_cos;
    logic signed [MIX_PRODUCT_WIDTH-1:0] i_sin;
  } mix_products_t;

  typedef struct packed {
    logic signed [REMOD_PRODUCT_WIDTH-1:0] i_cos;
    logic signed [REMOD_PRODUCT_WIDTH-1:0] q_sin;
    logic signed [REMOD_PRODUCT_WIDTH-1:0] i_sin;
    logic signed [REMOD_PRODUCT_WIDTH-1:0] q_cos;
  } remod_products_t;

  typedef struct packed {
    logic signed [SUM_WIDTH-1:0] i;
    logic signed [SUM_WIDTH-1:0] q;
  } sum_iq_t;

  typedef struct packed {
    logic signed [NOTCH_ESTIMATE_WIDTH-1:0] i;
    logic signed [NOTCH_ESTIMATE_WIDTH-1:0] q;
  } estimate_iq_t;

  // Enable, valid, freeze and state pipeline
  logic [NOTCH_LATENCY-1:1] enable_p;
  logic [NUM_LANES-1:0] valid_p[NOTCH_LATENCY];
  logic [4:1] freeze_p, track_p, settle_p;
  logic [NOTCH_LATENCY-1:1] open_p;
  logic run_p0;
  logic track_q, settle_q;
  mnr_notch_state_t state_q;

  assign run_p0 = cond_notch_enable_p0 && cfg.enable;
  assign valid_p[0] = cond_notch_valid_p0;
  assign track_q = state_q == NOTCH_TRACK;
  assign notch_search_open_q = cfg.enable && state_q == NOTCH_SEARCH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_p <= '0;
      freeze_p <= '0;
      track_p  <= '0;
      settle_p <= '0;
      open_p   <= '0;
      for (int stage = 1; stage < NOTCH_LATENCY; stage++) begin
        valid_p[stage] <= '0;
      end
    end else begin
      enable_p   <= {enable_p[NOTCH_LATENCY-2:1], cond_notch_enable_p0};
      freeze_p   <= {freeze_p[3:1], cond_notch_freeze_p0};
      track_p    <= {track_p[3:1], run_p0 && track_q};
      settle_p   <= {settle_p[3:1], run_p0 && settle_q};
      open_p     <= {open_p[NOTCH_LATENCY-2:1], run_p0 && state_q == NOTCH_SEARCH};
      valid_p[1] <= cond_notch_enable_p0 ? cond_notch_valid_p0 : '0;
      for (int stage = 2; stage < NOTCH_LATENCY; stage++) begin
        valid_p[stage] <= valid_p[stage-1];
      end
    end
  end

  // Input delay line
  mnr_notch_iq_t [NUM_LANES-1:0] input_p[NOTCH_LATENCY];

  assign input_p[0] = cond_notch_sample_p0;

  always_ff @(posedge clk) begin
    for (int stage = 1; stage < NOTCH_LATENCY; stage++) begin
      if (stage == 1 ? cond_notch_enable_p0 : enable_p[stage-1]) begin
        input_p[stage] <= input_p[stage-1];
      end
    end
  end

  // Adaptation
  logic [NOTCH_PHASE_WIDTH-1:0] frequency_q;
  sum_iq_t sum_p4;
  estimate_iq_t estimate_q;

  mnr_rx_notch_adapt u_adapt (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .notch_adapt_run_p0      (run_p0),
      .notch_adapt_freeze_p0   (cond_notch_freeze_p0),
      .notch_adapt_enable_p2   (enable_p[2]),
      .notch_adapt_valid_p2    (&valid_p[2]),
      .notch_adapt_track_p2    (track_p[2]),
      .notch_adapt_sample_p2   (input_p[2]),
      .notch_adapt_steer_p4    (track_p[4] && &valid_p[4] && (!freeze_p[4] || settle_p[4])),
      .notch_adapt_sum_i_p4    (sum_p4.i),
      .notch_adapt_sum_q_p4    (sum_p4.q),
      .notch_adapt_estimate_i_q(estimate_q.i),
      .notch_adapt_estimate_q_q(estimate_q.q),
      .search_adapt_find_q     (search_notch_find_q),
      .search_adapt_bin_q      (search_notch_bin_q),
      .adapt_notch_state_q     (state_q),
      .adapt_notch_settle_q    (settle_q),
      .adapt_notch_restart_q   (notch_cond_restart_q),
      .adapt_notch_frequency_q (frequency_q),
      .adapt_host_frequency_q  (notch_host_frequency_q)
  );

  assign notch_host_found_q = track_q;

  // Phase accumulator and lane phases
  logic [NOTCH_PHASE_WIDTH-1:0] phase_q;
  logic [NOTCH_TABLE_INDEX_WIDTH-1:0] index_p1[NUM_LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (!run_p0) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + frequency_q + (frequency_q << 1);
    end
  end

  function automatic logic [NOTCH_TABLE_INDEX_WIDTH-1:0] table_index(
      input logic [NOTCH_PHASE_WIDTH-1:0] phase);
    // verilator lint_off UNUSEDSIGNAL
    logic [NOTCH_PHASE_WIDTH-1:0] rounded;
    // verilator lint_on UNUSEDSIGNAL
    rounded = phase + INDEX_ROUND;
    return rounded[NOTCH_PHASE_WIDTH-1:INDEX_LOW];
  endfunction

  always_ff @(posedge clk) begin
    if (cond_notch_enable_p0) begin
      index_p1[0] <= table_index(phase_q);
      index_p1[1] <= table_index(phase_q + frequency_q);
      index_p1[2] <= table_index(phase_q + (frequency_q << 1));
    end
  end

  // Look up the phasors
  mnr_notch_phasor_t phasor_p[2:5][NUM_LANES];

  always_ff @(posedge clk) begin
    if (enable_p[1]) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        phasor_p[2][lane] <= notch_phasor(index_p1[lane]);
      end
    end
    for (int stage = 3; stage <= 5; stage++) begin
      if (enable_p[stage-1]) begin
        phasor_p[stage] <= phasor_p[stage-1];
      end
    end
  end

  // Mix each lane down by its phasor
  // The product registers load in every clock, which saves an enable multiplexer per bit. They
  // are read only in the clock after, under the enable of their record.
  mix_products_t mix_p3[NUM_LANES];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      mix_p3[lane].i_cos <= input_p[2][lane].i * phasor_p[2][lane].cos;
      mix_p3[lane].q_sin <= input_p[2][lane].q * phasor_p[2][lane].sin;
      mix_p3[lane].q_cos <= input_p[2][lane].q * phasor_p[2][lane].cos;
      mix_p3[lane].i_sin <= input_p[2][lane].i * phasor_p[2][lane].sin;
    end
  end

  // Sum the lanes
  always_ff @(posedge clk) begin
    if (enable_p[3]) begin
      sum_p4.i <= SUM_WIDTH'(mix_p3[0].i_cos) + SUM_WIDTH'(mix_p3[0].q_sin) +
          SUM_WIDTH'(mix_p3[1].i_cos) + SUM_WIDTH'(mix_p3[1].q_sin) +
          SUM_WIDTH'(mix_p3[2].i_cos) + SUM_WIDTH'(mix_p3[2].q_sin);
      sum_p4.q <= SUM_WIDTH'(mix_p3[0].q_cos) - SUM_WIDTH'(mix_p3[0].i_sin) +
          SUM_WIDTH'(mix_p3[1].q_cos) - SUM_WIDTH'(mix_p3[1].i_sin) +
          SUM_WIDTH'(mix_p3[2].q_cos) - SUM_WIDTH'(mix_p3[2].i_sin);
    end
  end

  // Low-pass the amplitude once a clock
  // Like the DC loop, the update closes in one clock over the triple, the shift and a
  // three-input add.
  function automatic logic signed [NOTCH_ESTIMATE_WIDTH-1:0] estimate_update(
      input logic signed [NOTCH_ESTIMATE_WIDTH-1:0] estimate,
      input logic signed [SUM_WIDTH-1:0] sum, input logic [3:0] shift);
    logic signed [UPDATE_WIDTH-1:0] wide, triple, lifted;
    // The estimate stays inside its width, so the guard bits of the sum are dropped.
    // verilator lint_off UNUSEDSIGNAL
    logic signed [UPDATE_WIDTH-1:0] next;
    // verilator lint_on UNUSEDSIGNAL
    wide   = UPDATE_WIDTH'(estimate);
    triple = wide + (wide <<< 1);
    lifted = UPDATE_WIDTH'(sum) <<< NOTCH_ESTIMATE_LIFT;
    next   = wide + (lifted >>> shift) - (triple >>> shift);
    return next[NOTCH_ESTIMATE_WIDTH-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_q <= '0;
    end else if (!enable_p[4] || !track_p[4]) begin
      estimate_q <= '0;
    end else begin
      estimate_q.i <= estimate_update(estimate_q.i, sum_p4.i, cfg.mu_shift);
      estimate_q.q <= estimate_update(estimate_q.q, sum_p4.q, cfg.mu_shift);
    end
  end

  // Reduce the estimate to a mantissa and an exponent
  // The remodulation products need only the leading bits of the estimate, so both components
  // share one exponent and keep NOTCH_MANTISSA_WIDTH bits.
  logic signed [NOTCH_REMOD_WIDTH-1:0] remod_i_p5, remod_q_p5;
  logic [NOTCH_REMOD_WIDTH-1:0] remod_ones_p5;
  logic [LENGTH_WIDTH-1:0] remod_length_p5;
  logic [EXPONENT_WIDTH-1:0] exponent_p5;
  logic signed [NOTCH_MANTISSA_WIDTH-1:0] mantissa_i_p5, mantissa_q_p5;

  always_comb begin
    remod_i_p5 = NOTCH_REMOD_WIDTH'(estimate_q.i >>> NOTCH_REMOD_SHIFT);
    remod_q_p5 = NOTCH_REMOD_WIDTH'(estimate_q.q >>> NOTCH_REMOD_SHIFT);
    remod_ones_p5 = (remod_i_p5 ^ (remod_i_p5 >>> (NOTCH_REMOD_WIDTH - 1))) |
        (remod_q_p5 ^ (remod_q_p5 >>> (NOTCH_REMOD_WIDTH - 1)));
    remod_length_p5 = '0;
    for (int bit_index = 0; bit_index < NOTCH_REMOD_WIDTH; bit_index++) begin
      if (remod_ones_p5[bit_index]) begin
        remod_length_p5 = LENGTH_WIDTH'(bit_index + 1);
      end
    end
    if (remod_length_p5 > LENGTH_WIDTH'(NOTCH_MANTISSA_WIDTH - 1)) begin
      exponent_p5 = EXPONENT_WIDTH'(remod_length_p5 - LENGTH_WIDTH'(NOTCH_MANTISSA_WIDTH - 1));
    end else begin
      exponent_p5 = '0;
    end
    mantissa_i_p5 = NOTCH_MANTISSA_WIDTH'(remod_i_p5 >>> exponent_p5);
    mantissa_q_p5 = NOTCH_MANTISSA_WIDTH'(remod_q_p5 >>> exponent_p5);
  end

  // Remodulate the estimate on each lane
  remod_products_t remod_p6[NUM_LANES];
  logic [EXPONENT_WIDTH-1:0] exponent_p6;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      remod_p6[lane].i_cos <= mantissa_i_p5 * phasor_p[5][lane].cos;
      remod_p6[lane].q_sin <= mantissa_q_p5 * phasor_p[5][lane].sin;
      remod_p6[lane].i_sin <= mantissa_i_p5 * phasor_p[5][lane].sin;
      remod_p6[lane].q_cos <= mantissa_q_p5 * phasor_p[5][lane].cos;
    end
    exponent_p6 <= exponent_p5;
  end

  // Report whether each record was taken while searching
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notch_search_open_p7 <= 1'b0;
    end else begin
      notch_search_open_p7 <= enable_p[6] && open_p[6];
    end
  end

  // Subtract, round and saturate
  function automatic logic signed [NOTCH_DATA_WIDTH-1:0] subtract(
      input logic signed [NOTCH_DATA_WIDTH-1:0] sample,
      input logic signed [REMOD_PRODUCT_WIDTH-1:0] first,
      input logic signed [REMOD_PRODUCT_WIDTH-1:0] second,
      input logic [EXPONENT_WIDTH-1:0] exponent);
    logic signed [SCALED_WIDTH-1:0] scaled;
    logic signed [OUTPUT_SUM_WIDTH-1:0] rounded;
    scaled  = ((SCALED_WIDTH'(first) + SCALED_WIDTH'(second)) <<< exponent) + REMOD_ROUND;
    rounded = OUTPUT_SUM_WIDTH'(sample) - OUTPUT_SUM_WIDTH'(scaled >>> REMOD_FRACTION);
    if (rounded > DATA_MAX) begin
      return DATA_MAX[NOTCH_DATA_WIDTH-1:0];
    end else if (rounded < DATA_MIN) begin
      return DATA_MIN[NOTCH_DATA_WIDTH-1:0];
    end
    return rounded[NOTCH_DATA_WIDTH-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notch_cond_valid_p7  <= '0;
      notch_cond_sample_p7 <= '0;
    end else if (!enable_p[6]) begin
      notch_cond_valid_p7  <= '0;
      notch_cond_sample_p7 <= '0;
    end else begin
      notch_cond_valid_p7 <= valid_p[6];
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        notch_cond_sample_p7[lane].i <= subtract(
            input_p[6][lane].i, remod_p6[lane].i_cos, -remod_p6[lane].q_sin, exponent_p6
        );
        notch_cond_sample_p7[lane].q <= subtract(
            input_p[6][lane].q, remod_p6[lane].i_sin, remod_p6[lane].q_cos, exponent_p6
        );
      end
    end
  end

endmodule
