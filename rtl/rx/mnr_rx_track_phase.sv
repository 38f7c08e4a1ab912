// Tracking phase history and sums

module mnr_rx_track_phase
  import mnr_pkg::*;
#(
    localparam int PHASE_WIDTH = 16,
    localparam int SUM_WIDTH   = 30
) (
    input logic clk,
    input logic rst_n,

    input logic [TAP_WIDTH-1:0] cfg_phase_p_ref,

    // The histories take the upper half of the phase and the low frame bits,
    // and the jump and valid bits play no part.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_label_bundle_t        front_trk_label_p0,
    input logic              [31:0] front_trk_phase_p0,
    // verilator lint_on UNUSEDSIGNAL

    input logic                               eng_trk_frame_start,
    input logic             [FRAME_WIDTH-1:0] eng_trk_frame,
    input mnr_engine_mode_t                   ctl_trk_eng_mode,
    input logic                               ctl_trk_eng_write,

    input logic                   eng_trk_record_valid,
    input logic [FRAME_WIDTH-1:0] eng_trk_record_frame,

    // verilator lint_off UNUSEDSIGNAL
    input logic [FRAME_WIDTH-1:0] trk_phase_boundary_frame,
    // verilator lint_on UNUSEDSIGNAL
    input logic [FRAME_WIDTH-1:0] trk_phase_last_frame,

    output logic                                 phase_trk_estimate,
    output logic signed [       PHASE_WIDTH-1:0] phase_trk_reference,
    output logic signed [         SUM_WIDTH-1:0] phase_trk_sum_q,
    output logic        [SYMBOL_COUNT_WIDTH-1:0] phase_trk_count_q,
    output logic signed [         SUM_WIDTH-1:0] phase_trk_weighted_sum_q,
    output logic signed [SYMBOL_COUNT_WIDTH+1:0] phase_trk_weighted_count_q,
    output logic signed [       PHASE_WIDTH-1:0] phase_trk_boundary
);

  localparam int HISTORY_DEPTH = 8;
  localparam int INDEX_WIDTH = $clog2(HISTORY_DEPTH);

  typedef logic signed [PHASE_WIDTH-1:0] phase_t;
  typedef logic signed [SYMBOL_COUNT_WIDTH+1:0] count_t;

  phase_t phase16;

  assign phase16 = phase_t'(front_trk_phase_p0[31:32-PHASE_WIDTH]);

  // Find the reference and boundary taps among the labels
  logic reference_write, boundary_write;
  // verilator lint_off UNUSEDSIGNAL
  logic [FRAME_WIDTH-1:0] reference_frame, boundary_frame;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    reference_write = 1'b0;
    boundary_write  = 1'b0;
    reference_frame = front_trk_label_p0.skip_frame;
    boundary_frame  = front_trk_label_p0.skip_frame;
    if (front_trk_label_p0.skip) begin
      reference_write = front_trk_label_p0.skip_tap == cfg_phase_p_ref;
      boundary_write  = front_trk_label_p0.skip_tap == '0;
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!front_trk_label_p0.lane[lane].repeat_tap) begin
        if (front_trk_label_p0.lane[lane].tap == cfg_phase_p_ref) begin
          reference_write = 1'b1;
          reference_frame = front_trk_label_p0.lane[lane].frame;
        end
        if (front_trk_label_p0.lane[lane].tap == '0) begin
          boundary_write = 1'b1;
          boundary_frame = front_trk_label_p0.lane[lane].frame;
        end
      end
    end
  end

  // Phase histories by frame number
  phase_t reference_history_q[HISTORY_DEPTH];
  phase_t boundary_history_q [HISTORY_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < HISTORY_DEPTH; entry++) begin
        reference_history_q[entry] <= '0;
        boundary_history_q[entry]  <= '0;
      end
    end else begin
      if (reference_write) begin
        reference_history_q[reference_frame[INDEX_WIDTH-1:0]] <= phase16;
      end
      if (boundary_write) begin
        boundary_history_q[boundary_frame[INDEX_WIDTH-1:0]] <= phase16;
      end
    end
  end

  assign phase_trk_reference = reference_history_q[eng_trk_record_frame[INDEX_WIDTH-1:0]];
  assign phase_trk_boundary  = boundary_history_q[trk_phase_boundary_frame[INDEX_WIDTH-1:0]];

  // Latch the engine policy of the frame that starts
  logic [FRAME_WIDTH-1:0] policy_frame_q;
  logic policy_estimate_q;
  logic policy_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      policy_frame_q <= '0;
      policy_estimate_q <= 1'b0;
      policy_write_q <= 1'b0;
    end else if (eng_trk_frame_start) begin
      policy_frame_q <= eng_trk_frame;
      policy_estimate_q <= ctl_trk_eng_mode == ENGINE_ESTIMATE;
      policy_write_q <= ctl_trk_eng_write;
    end
  end

  assign phase_trk_estimate = eng_trk_record_valid && policy_estimate_q &&
      eng_trk_record_frame == policy_frame_q;

  // Sum the reference phases of the estimator frames
  // The window keeps the frame number of each phase, and a writing frame empties it.
  phase_t window_q[DELIM_SYMBOLS];
  logic [FRAME_WIDTH-1:0] window_frame_q[DELIM_SYMBOLS];
  logic [DELIM_SYMBOLS-1:0] window_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_trk_sum_q   <= '0;
      phase_trk_count_q <= '0;
      window_valid_q    <= '0;
      for (int index = 0; index < DELIM_SYMBOLS; index++) begin
        window_q[index] <= '0;
        window_frame_q[index] <= '0;
      end
    end else if (phase_trk_estimate) begin
      if (policy_write_q) begin
        phase_trk_sum_q   <= SUM_WIDTH'(phase_trk_reference);
        phase_trk_count_q <= SYMBOL_COUNT_WIDTH'(1);
        window_valid_q    <= {1'b1, {(DELIM_SYMBOLS - 1) {1'b0}}};
      end else begin
        phase_trk_sum_q   <= phase_trk_sum_q + SUM_WIDTH'(phase_trk_reference);
        phase_trk_count_q <= phase_trk_count_q + 1'b1;
        window_valid_q    <= {1'b1, window_valid_q[DELIM_SYMBOLS-1:1]};
      end
      for (int index = 0; index < DELIM_SYMBOLS - 1; index++) begin
        window_q[index] <= window_q[index+1];
        window_frame_q[index] <= window_frame_q[index+1];
      end
      window_q[DELIM_SYMBOLS-1] <= phase_trk_reference;
      window_frame_q[DELIM_SYMBOLS-1] <= eng_trk_record_frame;
    end
  end

  // Find the window frames that the delimiter pattern weighs with -1
  localparam int PAIRS = DELIM_SYMBOLS / 2;

  logic [DELIM_SYMBOLS-1:0] negative;

  always_comb begin
    for (int index = 0; index < DELIM_SYMBOLS; index++) begin
      logic [FRAME_WIDTH-1:0] distance;
      distance = trk_phase_last_frame - window_frame_q[index];
      negative[index] = window_valid_q[index] && distance < FRAME_WIDTH'(DELIM_SYMBOLS) &&
          DELIM_NEGATIVE[DELIM_SYMBOLS-1-int'(distance[INDEX_WIDTH-1:0])];
    end
  end

  // Sum them in pairs, then in full
  logic signed [PHASE_WIDTH:0] pair_sum_q[PAIRS];
  logic [1:0] pair_count_q[PAIRS];
  logic signed [SUM_WIDTH-1:0] negative_sum_q;
  logic [INDEX_WIDTH:0] negative_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        pair_sum_q[pair]   <= '0;
        pair_count_q[pair] <= '0;
      end
      negative_sum_q <= '0;
      negative_count_q <= '0;
      phase_trk_weighted_sum_q <= '0;
      phase_trk_weighted_count_q <= '0;
    end else begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        pair_sum_q[pair] <= (negative[2*pair] ? (PHASE_WIDTH + 1)'(window_q[2*pair]) : '0) +
            (negative[2*pair+1] ? (PHASE_WIDTH + 1)'(window_q[2*pair+1]) : '0);
        pair_count_q[pair] <= 2'(negative[2*pair]) + 2'(negative[2*pair+1]);
      end
      negative_sum_q <= SUM_WIDTH'(pair_sum_q[0]) + SUM_WIDTH'(pair_sum_q[1]) +
          SUM_WIDTH'(pair_sum_q[2]) + SUM_WIDTH'(pair_sum_q[3]);
      negative_count_q <= (INDEX_WIDTH + 1)'(pair_count_q[0]) + (INDEX_WIDTH + 1)'(pair_count_q[1]) +
          (INDEX_WIDTH + 1)'(pair_count_q[2]) + (INDEX_WIDTH + 1)'(pair_count_q[3]);
      phase_trk_weighted_sum_q <= phase_trk_sum_q - (negative_sum_q <<< 1);
      phase_trk_weighted_count_q <= count_t'(phase_trk_count_q) - count_t'({negative_count_q, 1'b0});
    end
  end

endmodule
