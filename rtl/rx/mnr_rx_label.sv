// Clock NCO and sample labels

module mnr_rx_label
  import mnr_pkg::*;
#(
    parameter  int PORT_CLOCKS = 2,
    parameter  int LOAD_CLOCKS = 3,
    localparam int RATE_WIDTH  = 32,
    localparam int TAU_WIDTH   = 32
) (
    input logic clk,
    input logic rst_n,

    // Each unit reads only its own fields of the configuration.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    input logic [TIME_WIDTH-1:0] seq_label_time_p0,

    input logic front_label_enable_p0,
    input logic front_label_valid_p0,

    input logic                  trk_label_rate_load_p0,
    input logic [RATE_WIDTH-1:0] trk_label_rate_p0,
    input logic                  trk_label_jump_p0,
    input logic [ TAP_WIDTH-1:0] trk_label_jump_offset_p0,

    input  logic [FRAME_WIDTH-1:0] dlm_label_frame_p0,
    output logic                   label_dlm_boundary_hit_p1,
    output logic [ TIME_WIDTH-1:0] label_dlm_boundary_time_p1,

    output mnr_label_bundle_t                 label_corr_bundle_p2,
    output logic              [TAU_WIDTH-1:0] label_trk_phase_p2
);

  localparam int LATENCY = 2;
  localparam int RATE_DELAY = LOAD_CLOCKS - LATENCY - 1;
  localparam int JUMP_DELAY = LOAD_CLOCKS - 1;

  localparam int TRIPLE_WIDTH = RATE_WIDTH + 2;
  localparam int TAU_SUM_WIDTH = TRIPLE_WIDTH + 1;
  localparam int STEPS = NUM_LANES + 2;
  localparam int HISTORY_DEPTH = 16;
  localparam int HISTORY_INDEX_WIDTH = $clog2(HISTORY_DEPTH);
  localparam int TAG_WIDTH = FRAME_WIDTH - HISTORY_INDEX_WIDTH;

  localparam logic signed [TAU_SUM_WIDTH-1:0] TAU_MAX = TAU_SUM_WIDTH'(2 ** (TAU_WIDTH - 1) - 1);
  localparam logic signed [TAU_SUM_WIDTH-1:0] TAU_MIN = -TAU_SUM_WIDTH'(2 ** (TAU_WIDTH - 1));
  localparam logic [TIME_WIDTH-1:0] PORT_UNITS = TIME_WIDTH'(PORT_CLOCKS * UNITS_PER_CLOCK);

  typedef struct packed {
    logic [FRAME_WIDTH-1:0] frame;
    logic [TAP_WIDTH-1:0]   tap;
  } position_t;

  typedef struct packed {
    logic [TAP_WIDTH-1:0] offset;
    logic [TAP_WIDTH-1:0] offset_plus_one;
    logic [TAP_WIDTH-1:0] offset_plus_two;
  } jump_offsets_t;

  localparam int ELEMENT_SHIFT = $clog2(SAMPLES_PER_ELEMENT);

  logic [CODE_LEN_WIDTH-1:0] length;
  logic [TAP_WIDTH-1:0] frame_taps;

  // Clamp the code length
  assign length = (cfg.code_len < CODE_LEN_WIDTH'(CODE_LEN_MIN)) ?
      CODE_LEN_WIDTH'(CODE_LEN_MIN) : cfg.code_len;
  assign frame_taps = TAP_WIDTH'({length, ELEMENT_SHIFT'(0)});

  // Enable and valid pipeline
  logic enable_p1, enable_p2, valid_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_p1 <= 1'b0;
      enable_p2 <= 1'b0;
      valid_p1  <= 1'b0;
    end else begin
      enable_p1 <= front_label_enable_p0;
      enable_p2 <= enable_p1;
      valid_p1  <= front_label_enable_p0 && front_label_valid_p0;
    end
  end

  // Delay rate loads and jumps to their stage
  logic rate_load_pipe[RATE_DELAY+1];
  logic [RATE_WIDTH-1:0] rate_pipe[RATE_DELAY+1];
  logic jump_pipe[JUMP_DELAY];
  logic [TAP_WIDTH-1:0] jump_offset_pipe[JUMP_DELAY];

  assign rate_load_pipe[0] = trk_label_rate_load_p0;
  assign rate_pipe[0] = trk_label_rate_p0;
  assign jump_pipe[0] = trk_label_jump_p0;
  assign jump_offset_pipe[0] = trk_label_jump_offset_p0;

  for (genvar stage = 1; stage <= RATE_DELAY; stage++) begin : g_rate_delay
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rate_load_pipe[stage] <= 1'b0;
      end else begin
        rate_load_pipe[stage] <= front_label_enable_p0 && rate_load_pipe[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      if (rate_load_pipe[stage-1]) begin
        rate_pipe[stage] <= rate_pipe[stage-1];
      end
    end
  end

  for (genvar stage = 1; stage < JUMP_DELAY; stage++) begin : g_jump_delay
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        jump_pipe[stage] <= 1'b0;
      end else begin
        jump_pipe[stage] <= front_label_enable_p0 && jump_pipe[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      if (jump_pipe[stage-1]) begin
        jump_offset_pipe[stage] <= jump_offset_pipe[stage-1];
      end
    end
  end

  // Precompute the lane 1 and lane 2 offsets of a jump
  function automatic logic [TAP_WIDTH-1:0] next_tap(input logic [TAP_WIDTH-1:0] tap,
                                                    input logic [TAP_WIDTH-1:0] taps);
    return tap == taps - 1'b1 ? '0 : tap + 1'b1;
  endfunction

  logic jump_p1;
  jump_offsets_t jump_offsets_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jump_p1 <= 1'b0;
    end else begin
      jump_p1 <= front_label_enable_p0 && jump_pipe[JUMP_DELAY-1];
    end
  end

  always_ff @(posedge clk) begin
    if (jump_pipe[JUMP_DELAY-1]) begin
      jump_offsets_p1.offset <= jump_offset_pipe[JUMP_DELAY-1];
      jump_offsets_p1.offset_plus_one <= next_tap(jump_offset_pipe[JUMP_DELAY-1], frame_taps);
      jump_offsets_p1.offset_plus_two <= next_tap(
          next_tap(jump_offset_pipe[JUMP_DELAY-1], frame_taps), frame_taps
      );
    end
  end

  // Clock NCO
  logic signed [TAU_WIDTH-1:0] tau_q;
  logic signed [TRIPLE_WIDTH-1:0] rate_triple_q;
  logic signed [TAU_SUM_WIDTH-1:0] tau_sum_p0;
  logic skip_p0, repeat_p0;
  logic skip_p1, repeat_p1;

  function automatic logic signed [TRIPLE_WIDTH-1:0] triple(input logic [RATE_WIDTH-1:0] rate);
    logic signed [TRIPLE_WIDTH-1:0] wide;
    wide = TRIPLE_WIDTH'($signed(rate));
    return wide + (wide <<< 1);
  endfunction

  always_comb begin
    tau_sum_p0 = TAU_SUM_WIDTH'(tau_q) + TAU_SUM_WIDTH'(rate_triple_q);
    skip_p0 = tau_sum_p0 > TAU_MAX;
    repeat_p0 = tau_sum_p0 < TAU_MIN;
  end

  // The reduced phase always lies in [-2^31, 2^31) for a rate below 2^32 / 3 in magnitude, so it
  // is the low 32 bits of the sum and needs no explicit correction by 2^32.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tau_q <= '0;
      rate_triple_q <= '0;
      skip_p1 <= 1'b0;
      repeat_p1 <= 1'b0;
    end else if (!front_label_enable_p0) begin
      tau_q <= '0;
      rate_triple_q <= triple(cfg.clock_rate);
      skip_p1 <= 1'b0;
      repeat_p1 <= 1'b0;
    end else begin
      if (enable_p1) begin
        tau_q <= tau_sum_p0[TAU_WIDTH-1:0];
      end
      if (rate_load_pipe[RATE_DELAY]) begin
        rate_triple_q <= triple(rate_pipe[RATE_DELAY]);
      end
      skip_p1   <= enable_p1 && skip_p0;
      repeat_p1 <= enable_p1 && repeat_p0;
    end
  end

  // Candidate positions after the last label
  position_t last_q;
  position_t step_p1[STEPS];

  always_comb begin
    for (int step = 0; step < STEPS; step++) begin
      if ({1'b0, last_q.tap} + (TAP_WIDTH + 1)'(step) >= {1'b0, frame_taps}) begin
        step_p1[step].tap   = last_q.tap + TAP_WIDTH'(step) - frame_taps;
        step_p1[step].frame = last_q.frame + 1'b1;
      end else begin
        step_p1[step].tap   = last_q.tap + TAP_WIDTH'(step);
        step_p1[step].frame = last_q.frame;
      end
    end
  end

  // Apply the slip to lane 0
  position_t lane_p1[NUM_LANES];

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (skip_p1) begin
        lane_p1[lane] = step_p1[lane+2];
      end else if (repeat_p1) begin
        lane_p1[lane] = step_p1[lane];
      end else begin
        lane_p1[lane] = step_p1[lane+1];
      end
    end
  end

  // Add the jump offset to the lane 0 tap
  function automatic logic [TAP_WIDTH-1:0] add_taps(input logic [TAP_WIDTH-1:0] tap,
                                                    input logic [TAP_WIDTH-1:0] offset,
                                                    input logic [TAP_WIDTH-1:0] taps);
    logic [TAP_WIDTH:0] sum;
    sum = {1'b0, tap} + {1'b0, offset};
    return sum >= {1'b0, taps} ? TAP_WIDTH'(sum - {1'b0, taps}) : sum[TAP_WIDTH-1:0];
  endfunction

  position_t jumped_p1[NUM_LANES];

  always_comb begin
    jumped_p1[0].tap   = add_taps(lane_p1[0].tap, jump_offsets_p1.offset, frame_taps);
    jumped_p1[1].tap   = add_taps(lane_p1[0].tap, jump_offsets_p1.offset_plus_one, frame_taps);
    jumped_p1[2].tap   = add_taps(lane_p1[0].tap, jump_offsets_p1.offset_plus_two, frame_taps);
    jumped_p1[0].frame = lane_p1[0].frame;
    jumped_p1[1].frame = jumped_p1[0].frame + FRAME_WIDTH'(jumped_p1[1].tap == '0);
    jumped_p1[2].frame = jumped_p1[1].frame + FRAME_WIDTH'(jumped_p1[2].tap == '0);
  end

  // Register the labels
  logic first_p1;
  assign first_p1 = !enable_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
      label_corr_bundle_p2 <= '0;
      label_trk_phase_p2 <= '0;
    end else if (!enable_p1) begin
      last_q <= '0;
      label_corr_bundle_p2 <= '0;
      label_trk_phase_p2 <= '0;
    end else if (first_p1) begin
      label_trk_phase_p2 <= tau_q;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        label_corr_bundle_p2.lane[lane] <= '{
            valid: valid_p1,
            repeat_tap: 1'b0,
            frame: '0,
            tap: TAP_WIDTH'(lane)
        };
      end
      label_corr_bundle_p2.skip <= 1'b0;
      label_corr_bundle_p2.skip_frame <= '0;
      label_corr_bundle_p2.skip_tap <= '0;
      label_corr_bundle_p2.jump <= 1'b0;
      last_q <= '{frame: '0, tap: TAP_WIDTH'(NUM_LANES - 1)};
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        label_corr_bundle_p2.lane[lane].valid <= valid_p1;
        label_corr_bundle_p2.lane[lane].repeat_tap <= lane == 0 && repeat_p1;
        label_corr_bundle_p2.lane[lane].frame <= jump_p1 ? jumped_p1[lane].frame : lane_p1[lane].frame;
        label_corr_bundle_p2.lane[lane].tap <= jump_p1 ? jumped_p1[lane].tap : lane_p1[lane].tap;
      end
      label_corr_bundle_p2.skip <= skip_p1;
      label_corr_bundle_p2.skip_frame <= skip_p1 ? step_p1[1].frame : '0;
      label_corr_bundle_p2.skip_tap <= skip_p1 ? step_p1[1].tap : '0;
      label_corr_bundle_p2.jump <= jump_p1;
      label_trk_phase_p2 <= tau_q;
      last_q <= jump_p1 ? jumped_p1[NUM_LANES-1] : lane_p1[NUM_LANES-1];
    end
  end

  // Find the frame boundary in the label output
  logic boundary_write_p2;
  logic [FRAME_WIDTH-1:0] boundary_frame_p2;
  logic [TIME_WIDTH-1:0] boundary_back_p2, boundary_time_p2;

  always_comb begin
    boundary_write_p2 = 1'b0;
    boundary_frame_p2 = label_corr_bundle_p2.skip_frame;
    boundary_back_p2  = PORT_UNITS + TIME_WIDTH'(UNITS_PER_SAMPLE);
    if (label_corr_bundle_p2.skip && label_corr_bundle_p2.skip_tap == '0) begin
      boundary_write_p2 = 1'b1;
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (label_corr_bundle_p2.lane[lane].tap == '0 && !label_corr_bundle_p2.lane[lane].repeat_tap) begin
        boundary_write_p2 = 1'b1;
        boundary_frame_p2 = label_corr_bundle_p2.lane[lane].frame;
        boundary_back_p2  = PORT_UNITS - TIME_WIDTH'(lane * UNITS_PER_SAMPLE);
      end
    end
    boundary_write_p2 = boundary_write_p2 && enable_p2;
    boundary_time_p2  = seq_label_time_p0 - boundary_back_p2;
  end

  // Boundary history
  logic [TIME_WIDTH-1:0] history_time_q[HISTORY_DEPTH];
  logic [TAG_WIDTH-1:0] history_tag_q[HISTORY_DEPTH];
  logic [HISTORY_DEPTH-1:0] history_valid_q;
  logic [HISTORY_INDEX_WIDTH-1:0] write_index_p2, read_index_p0;

  assign write_index_p2 = boundary_frame_p2[HISTORY_INDEX_WIDTH-1:0];
  assign read_index_p0  = dlm_label_frame_p0[HISTORY_INDEX_WIDTH-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= '0;
    end else if (!enable_p2) begin
      history_valid_q <= '0;
    end else if (boundary_write_p2) begin
      history_valid_q[write_index_p2] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (boundary_write_p2) begin
      history_time_q[write_index_p2] <= boundary_time_p2;
      history_tag_q[write_index_p2]  <= boundary_frame_p2[FRAME_WIDTH-1:HISTORY_INDEX_WIDTH];
    end
  end

  // Look up a boundary time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      label_dlm_boundary_hit_p1  <= 1'b0;
      label_dlm_boundary_time_p1 <= '0;
    end else begin
      label_dlm_boundary_hit_p1 <= history_valid_q[read_index_p0] &&
          history_tag_q[read_index_p0] == dlm_label_frame_p0[FRAME_WIDTH-1:HISTORY_INDEX_WIDTH];
      label_dlm_boundary_time_p1 <= history_time_q[read_index_p0];
    end
  end

endmodule
