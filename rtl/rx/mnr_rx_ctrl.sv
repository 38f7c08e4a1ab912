// Receive controller

module mnr_rx_ctrl
  import mnr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The unit reads only its own fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input mnr_cfg_t cfg,

    // Front end and correlators
    output logic                              ctl_front_enable,
    output logic                              ctl_corr_flush,
    input  mnr_label_bundle_t                 front_ctl_label,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [NUM_LANES-1:0] front_ctl_sample_valid,
    input  logic                              agc_ctl_step,
    input  logic                              agc_ctl_forced,
    output logic                              ctl_agc_stopped,

    // Result collection
    output logic ctl_result_unverified,

    // Sequencer
    input  logic                                   seq_rx_enable,
    input  logic                                   seq_rx_reacquire,
    input  logic                                   seq_ctl_read_request,
    output mnr_rx_event_t                          ctl_seq_event,
    output logic          [SYMBOL_COUNT_WIDTH-1:0] ctl_seq_frames,

    // Engines
    input  logic                               eng_ctl_frame_start,
    input  logic             [FRAME_WIDTH-1:0] eng_ctl_frame,
    output mnr_engine_mode_t                   ctl_eng_mode,
    output logic                               ctl_eng_write,
    output logic                               ctl_eng_block_start,
    output logic                               ctl_eng_stream,
    output logic                               ctl_eng_read_start,

    // Acquisition detector
    output logic                              ctl_acq_start,
    output logic                              ctl_acq_enable,
    output logic                              ctl_acq_accept,
    output logic            [FRAME_WIDTH-1:0] ctl_acq_frame,
    input  logic                              acq_ctl_done,
    /* verilator lint_off UNUSEDSIGNAL */
    input  mnr_acq_result_t                   acq_ctl_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              acq_ctl_armed,

    // Tracking loops
    input logic trk_ctl_lock_lost,

    // Delimiter unit
    output logic                               ctl_delim_enable,
    output logic                               ctl_delim_start,
    output logic             [FRAME_WIDTH-1:0] ctl_delim_start_frame,
    input  logic                               delim_ctl_decision,
    input  logic             [FRAME_WIDTH-1:0] delim_ctl_decision_frame,
    /* verilator lint_off UNUSEDSIGNAL */
    input  mnr_delim_event_t                   delim_ctl_event
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int HISTORY_FRAMES = 8;
  localparam int HISTORY_INDEX_WIDTH = $clog2(HISTORY_FRAMES);
  localparam int CLEAR_DISTANCE = HISTORY_FRAMES / 2;
  localparam int PHASE_WIDTH = 6;
  localparam int WINDOW_COUNT_WIDTH = FRAME_WIDTH + 1;
  localparam int ESTIMATE_LEAD_FRAMES = 2;
  localparam int POSITION_WIDTH = TAP_WIDTH;
  localparam int DECISIONS_OPEN = 2;
  localparam int DECISION_COUNT_WIDTH = $clog2(DECISIONS_OPEN + 1);
  localparam int SETTLE_WINDOW_CLOCKS = 1024;
  localparam int SETTLE_COUNT_WIDTH = $clog2(SETTLE_WINDOW_CLOCKS + 2);

  typedef enum logic [2:0] {
    CTL_IDLE,
    CTL_ACQUIRE,
    CTL_SETTLE,
    CTL_ESTIMATE,
    CTL_FINISHED,
    CTL_STOPPED
  } ctl_state_t;

  typedef struct packed {
    logic [NUM_LANES-1:0] valid;
    logic [NUM_LANES-1:0] sample_valid;
    logic [NUM_LANES-1:0][FRAME_WIDTH-1:0] frame;
    logic jump;
    logic step;
  } front_view_t;

  typedef struct packed {
    mnr_engine_mode_t mode;
    logic write;
    logic block_start;
    logic stream;
    logic [PHASE_WIDTH-1:0] phase;
  } policy_t;

  ctl_state_t                                                   state_q;
  logic                                                         enable_q;
  logic                                                         enable_rise;
  logic                                                         enable_fall;

  // Frame bookkeeping
  logic             [         FRAME_WIDTH-1:0]                  target_frame_q;
  logic             [  WINDOW_COUNT_WIDTH-1:0]                  target_count_q;
  logic                                                         window_passed;
  mnr_engine_mode_t                                             applied_mode_q;
  logic                                                         frame_start;
  logic                                                         label_gap;
  logic                                                         gap_seen_q;
  logic                                                         drained_q;

  // Disturbed frames seen at the front end
  front_view_t                                                  front_p1;
  logic             [      CODE_LEN_WIDTH-1:0]                  code_length;
  logic             [      POSITION_WIDTH-1:0]                  window_span;
  logic                                                         position_valid_q;
  logic             [         FRAME_WIDTH-1:0]                  position_frame_q;
  logic             [      POSITION_WIDTH-1:0]                  position_q;
  logic                                                         position_valid_next;
  logic             [         FRAME_WIDTH-1:0]                  position_frame_next;
  logic             [      POSITION_WIDTH-1:0]                  position_next;
  logic             [           NUM_LANES-1:0]                  reaches_back;
  logic             [      HISTORY_FRAMES-1:0]                  disturbed_q;
  logic             [      HISTORY_FRAMES-1:0]                  disturbed_set;
  logic             [      HISTORY_FRAMES-1:0]                  disturbed_clear;
  logic             [ HISTORY_INDEX_WIDTH-1:0]                  previous_index;
  logic                                                         previous_disturbed;

  // Acquisition blocks
  logic             [         PHASE_WIDTH-1:0]                  block_length;
  logic             [         PHASE_WIDTH-1:0]                  phase_q;
  logic                                                         restart_block_q;
  logic             [DECISION_COUNT_WIDTH-1:0]                  decision_count_q;
  logic             [      DECISIONS_OPEN-1:0][FRAME_WIDTH-1:0] decision_frame_q;
  logic                                                         decision_pending;
  logic                                                         decision_push;
  logic                                                         decision_pop;
  logic                                                         detected;

  // Rate update and estimator
  logic                                                         jump_seen_q;
  logic             [         FRAME_WIDTH-1:0]                  estimate_first_q;
  logic             [         FRAME_WIDTH-1:0]                  estimate_offset;
  logic             [         FRAME_WIDTH-1:0]                  detect_frame_q;
  logic                                                         stopped_q;
  logic                                                         step_pending_q;
  logic             [  SYMBOL_COUNT_WIDTH-1:0]                  frames_q;
  logic                                                         read_pending_q;
  logic                                                         late_step_q;
  logic             [  SETTLE_COUNT_WIDTH-1:0]                  settle_count_q;
  logic                                                         settle_window;
  logic                                                         candidate_now;

  // Delimiter limit
  logic             [         FRAME_WIDTH-1:0]                  decision_distance;
  logic             [         FRAME_WIDTH-1:0]                  candidate_distance;
  logic                                                         candidate_allowed;
  logic                                                         limit_reached;
  logic                                                         delim_timeout;
  logic                                                         lock_timeout;

  policy_t                                                      policy;
  policy_t                                                      policy_q;
  mnr_rx_event_t                                                event_next;

  assign enable_rise = seq_rx_enable && !enable_q;
  assign enable_fall = !seq_rx_enable && enable_q;
  assign frame_start = eng_ctl_frame_start && state_q != CTL_IDLE && drained_q;

  // Track the enable level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      ctl_front_enable <= 1'b0;
      ctl_acq_start <= 1'b0;
    end else begin
      enable_q <= seq_rx_enable;
      ctl_front_enable <= seq_rx_enable;
      ctl_acq_start <= enable_rise;
    end
  end

  // Flush the correlator label lines between two enables
  // The front end delays the enable with its samples, so labels of the old
  // enable can still reach the correlators after the new enable rises. Every
  // clock without labels at the correlator input clears their label lines,
  // and at least one such clock separates the two label streams.
  assign label_gap = !front_ctl_label.lane[0].valid;
  assign ctl_corr_flush = label_gap;

  // Ignore frame starts until a flush after the enable has drained
  // A flush in clock t leaves only new positions in the engines' frame starts
  // from clock t + 2, and the new labels cannot arrive before that.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_seen_q <= 1'b0;
      drained_q  <= 1'b0;
    end else if (enable_rise) begin
      gap_seen_q <= label_gap;
      drained_q  <= 1'b0;
    end else begin
      gap_seen_q <= gap_seen_q || label_gap;
      drained_q  <= gap_seen_q;
    end
  end

  // Register the front-end labels, dropping the old enable's tail
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_p1 <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        front_p1.valid[lane] <= front_ctl_label.lane[lane].valid && gap_seen_q && !enable_rise;
        front_p1.frame[lane] <= front_ctl_label.lane[lane].frame;
      end
      front_p1.sample_valid <= front_ctl_sample_valid;
      front_p1.jump <= front_ctl_label.jump;
      front_p1.step <= agc_ctl_step;
    end
  end

  // Count samples since the first sample of each frame
  // A bad sample spoils the correlator outputs of the 8L - 7 samples up to it,
  // which reach into the previous frame when fewer than 8(L - 1) samples of its
  // own frame came before it. Samples are counted instead of taps, so that a
  // slip does not move that boundary.
  assign code_length = (cfg.code_len < CODE_LEN_WIDTH'(CODE_LEN_MIN)) ?
      CODE_LEN_WIDTH'(CODE_LEN_MIN) : cfg.code_len;
  assign window_span = {code_length, 3'b000} - POSITION_WIDTH'(SAMPLES_PER_ELEMENT);

  always_comb begin
    position_valid_next = position_valid_q;
    position_frame_next = position_frame_q;
    position_next = position_q;
    reaches_back = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (front_p1.valid[lane]) begin
        if (!position_valid_next || front_p1.frame[lane] != position_frame_next) begin
          position_next = '0;
        end else if (position_next < window_span) begin
          position_next = position_next + 1'b1;
        end
        position_valid_next = 1'b1;
        position_frame_next = front_p1.frame[lane];
        reaches_back[lane]  = position_next < window_span;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_valid_q <= 1'b0;
      position_frame_q <= '0;
      position_q <= '0;
    end else if (enable_rise) begin
      position_valid_q <= 1'b0;
    end else begin
      position_valid_q <= position_valid_next;
      position_frame_q <= position_frame_next;
      position_q <= position_next;
    end
  end

  // Mark disturbed frames and clear the entries four frames ahead
  // A gain step counts as a bad sample on lane 0.
  always_comb begin
    disturbed_set   = '0;
    disturbed_clear = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (front_p1.valid[lane]) begin
        disturbed_clear[HISTORY_INDEX_WIDTH'(front_p1.frame[lane]+CLEAR_DISTANCE)] = 1'b1;
        if (!front_p1.sample_valid[lane] || (lane == 0 && (front_p1.jump || front_p1.step))) begin
          disturbed_set[HISTORY_INDEX_WIDTH'(front_p1.frame[lane])] = 1'b1;
        end
        if ((!front_p1.sample_valid[lane] || (lane == 0 && front_p1.step)) && reaches_back[lane])
        begin
          disturbed_set[HISTORY_INDEX_WIDTH'(front_p1.frame[lane]-1'b1)] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disturbed_q <= '0;
    end else if (enable_rise || state_q == CTL_IDLE) begin
      disturbed_q <= '0;
    end else begin
      disturbed_q <= (disturbed_q & ~disturbed_clear) | disturbed_set;
    end
  end

  assign previous_index = HISTORY_INDEX_WIDTH'(target_frame_q) - 1'b1;
  assign previous_disturbed = disturbed_q[previous_index];

  // Form the policy of the next frame
  assign block_length = (cfg.acq_block == '0) ? PHASE_WIDTH'(1) : PHASE_WIDTH'(cfg.acq_block);
  assign window_passed = target_count_q >= WINDOW_COUNT_WIDTH'(cfg.rx_window);
  assign estimate_offset = target_frame_q - estimate_first_q;

  always_comb begin
    policy.mode        = ENGINE_IDLE;
    policy.write       = 1'b0;
    policy.block_start = 1'b0;
    policy.stream      = 1'b0;
    policy.phase       = '0;
    unique case (state_q)
      CTL_ACQUIRE: begin
        policy.mode = ENGINE_ACQUIRE;
        if (restart_block_q || previous_disturbed) begin
          policy.phase = '0;
        end else if (phase_q == block_length) begin
          policy.phase = PHASE_WIDTH'(1);
        end else begin
          policy.phase = phase_q + 1'b1;
        end
        policy.write = policy.phase == '0;
        policy.block_start = policy.phase == PHASE_WIDTH'(1);
        // Stream the confirming frame of an armed detection also past the window
        policy.stream = (policy.phase == block_length && !window_passed) ||
            (acq_ctl_armed && policy.phase == PHASE_WIDTH'(2));
      end
      CTL_SETTLE: begin
        if (jump_seen_q && !estimate_offset[FRAME_WIDTH-1]) begin
          policy.mode  = ENGINE_ESTIMATE;
          policy.write = 1'b1;
        end
      end
      CTL_ESTIMATE: begin
        if (!stopped_q) begin
          policy.mode  = ENGINE_ESTIMATE;
          policy.write = previous_disturbed || step_pending_q;
        end
      end
      CTL_FINISHED: begin
        policy.mode = ENGINE_READ;
      end
      default: begin
        policy.mode = ENGINE_IDLE;
      end
    endcase
  end

  // Hold the policy in registers for the engine to sample at its frame start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      policy_q <= '0;
    end else begin
      policy_q <= policy;
    end
  end

  assign ctl_eng_mode = policy_q.mode;
  assign ctl_eng_write = policy_q.write;
  assign ctl_eng_block_start = policy_q.block_start;
  assign ctl_eng_stream = policy_q.stream;

  // Compare decisions with the delimiter limit
  assign decision_distance = delim_ctl_decision_frame - detect_frame_q;
  assign candidate_distance = delim_ctl_event.last_frame - detect_frame_q;
  assign candidate_allowed = delim_ctl_event.candidate &&
      candidate_distance <= FRAME_WIDTH'(cfg.rx_delim_limit);
  assign limit_reached = decision_distance >= FRAME_WIDTH'(cfg.rx_delim_limit);
  assign delim_timeout = state_q == CTL_ESTIMATE && delim_ctl_decision &&
      !delim_ctl_event.confirm && !candidate_allowed && limit_reached;

  // End the preamble on a loss of lock as on a delimiter timeout
  // The loops hold from a candidate to its confirmation and report no loss in
  // that time, so no confirmation can meet a loss.
  assign lock_timeout = state_q == CTL_ESTIMATE && trk_ctl_lock_lost;

  assign detected = state_q == CTL_ACQUIRE && acq_ctl_done && decision_pending &&
      acq_ctl_result.detect;

  // Events to the sequencer
  always_comb begin
    event_next = '0;
    event_next.detect = detected;
    event_next.window_closed = state_q == CTL_ACQUIRE && window_passed && !decision_pending &&
        !acq_ctl_armed;
    event_next.delim_confirm = state_q == CTL_ESTIMATE && delim_ctl_decision &&
        delim_ctl_event.confirm;
    event_next.delim_timeout = delim_timeout || lock_timeout;
    event_next.agc_restart = state_q == CTL_ESTIMATE && !stopped_q && agc_ctl_forced;
    event_next.lock_lost = state_q == CTL_FINISHED && trk_ctl_lock_lost;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_seq_event <= '0;
    end else if (enable_fall || seq_rx_reacquire || !seq_rx_enable) begin
      ctl_seq_event <= '0;
    end else begin
      ctl_seq_event <= event_next;
    end
  end

  // Main state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CTL_IDLE;
    end else if (!seq_rx_enable) begin
      // Keep ENGINE_READ after the enable falls, because the dump still reads
      // the engines then. The next enable ends the read.
      if (state_q != CTL_FINISHED) begin
        state_q <= CTL_IDLE;
      end
    end else if (enable_rise || (seq_rx_reacquire && state_q != CTL_IDLE)) begin
      state_q <= CTL_ACQUIRE;
    end else begin
      unique case (state_q)
        CTL_ACQUIRE: begin
          if (detected) begin
            state_q <= CTL_SETTLE;
          end else if (event_next.window_closed) begin
            state_q <= CTL_STOPPED;
          end
        end
        CTL_SETTLE: begin
          if (frame_start && policy_q.mode == ENGINE_ESTIMATE) begin
            state_q <= CTL_ESTIMATE;
          end
        end
        CTL_ESTIMATE: begin
          if (event_next.delim_confirm) begin
            state_q <= CTL_FINISHED;
          end else if (delim_timeout || lock_timeout) begin
            state_q <= CTL_STOPPED;
          end
        end
        default: begin
          state_q <= state_q;
        end
      endcase
    end
  end

  // Count frames from the enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_frame_q <= '0;
      target_count_q <= '0;
      applied_mode_q <= ENGINE_IDLE;
    end else if (enable_rise) begin
      target_frame_q <= '0;
      target_count_q <= '0;
    end else if (frame_start) begin
      target_frame_q <= eng_ctl_frame + 1'b1;
      applied_mode_q <= policy_q.mode;
      if (!target_count_q[WINDOW_COUNT_WIDTH-1]) begin
        target_count_q <= target_count_q + 1'b1;
      end
    end
  end

  // Advance the acquisition block
  // A frame that starts in the clock after seq_rx_reacquire still takes the
  // policy formed before the return, so only a store-only acquisition frame
  // ends a restart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
      restart_block_q <= 1'b1;
    end else if (enable_rise || seq_rx_reacquire) begin
      phase_q <= '0;
      restart_block_q <= 1'b1;
    end else if (frame_start && state_q == CTL_ACQUIRE && policy_q.mode == ENGINE_ACQUIRE &&
                 (policy_q.write || !restart_block_q)) begin
      phase_q <= policy_q.phase;
      restart_block_q <= 1'b0;
    end
  end

  // Queue the decisions of streamed frames
  // With ACQ_BLOCK = 1 every frame is streamed, so the next frame starts before
  // the detector answers and two decisions can be open.
  assign decision_pending = decision_count_q != '0;
  assign decision_push = frame_start && policy_q.stream;
  assign decision_pop = acq_ctl_done && decision_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_count_q <= '0;
      decision_frame_q <= '0;
      ctl_acq_accept   <= 1'b0;
    end else if (enable_rise || seq_rx_reacquire || state_q != CTL_ACQUIRE) begin
      decision_count_q <= '0;
      ctl_acq_accept   <= 1'b0;
    end else begin
      if (decision_pop) begin
        decision_frame_q[0] <= decision_frame_q[1];
      end
      if (decision_push) begin
        decision_frame_q[decision_count_q-DECISION_COUNT_WIDTH'(decision_pop)] <= eng_ctl_frame;
      end
      decision_count_q <= decision_count_q + DECISION_COUNT_WIDTH'(decision_push) -
          DECISION_COUNT_WIDTH'(decision_pop);
      ctl_acq_accept <= decision_pending && !disturbed_q[HISTORY_INDEX_WIDTH'(decision_frame_q[0])];
    end
  end

  assign ctl_acq_enable = state_q == CTL_ACQUIRE;
  assign ctl_acq_frame  = decision_frame_q[0];

  // Find the estimator start from the jump
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jump_seen_q <= 1'b0;
      estimate_first_q <= '0;
      detect_frame_q <= '0;
    end else if (detected) begin
      jump_seen_q <= 1'b0;
      detect_frame_q <= decision_frame_q[0];
    end else if (state_q == CTL_SETTLE && front_p1.jump && !jump_seen_q) begin
      jump_seen_q <= 1'b1;
      estimate_first_q <= front_p1.frame[0] + FRAME_WIDTH'(ESTIMATE_LEAD_FRAMES);
    end
  end

  // Stop and resume the estimator on delimiter candidates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
    end else if (state_q != CTL_ESTIMATE || (frame_start && policy_q.write)) begin
      stopped_q <= 1'b0;
    end else if (delim_ctl_decision) begin
      stopped_q <= candidate_allowed || delim_ctl_event.confirm || delim_timeout;
    end
  end

  // Restart the estimator after a forced step that met a rejected candidate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_pending_q <= 1'b0;
    end else if (state_q != CTL_ESTIMATE || (frame_start && policy_q.mode == ENGINE_ESTIMATE)) begin
      step_pending_q <= 1'b0;
    end else if (stopped_q && agc_ctl_forced) begin
      step_pending_q <= 1'b1;
    end
  end

  // Count the accumulated frames
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q <= '0;
    end else if (enable_rise) begin
      frames_q <= '0;
    end else if (frame_start && policy_q.mode == ENGINE_ESTIMATE) begin
      if (policy_q.write) begin
        frames_q <= SYMBOL_COUNT_WIDTH'(1);
      end else begin
        if (frames_q != '1) begin
          frames_q <= frames_q + 1'b1;
        end
      end
    end
  end

  assign ctl_seq_frames = frames_q;

  // Start the delimiter with every writing frame of the estimator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_delim_start <= 1'b0;
      ctl_delim_start_frame <= '0;
    end else begin
      ctl_delim_start <= frame_start && policy_q.mode == ENGINE_ESTIMATE && policy_q.write;
      if (frame_start && policy_q.mode == ENGINE_ESTIMATE && policy_q.write) begin
        ctl_delim_start_frame <= eng_ctl_frame;
      end
    end
  end

  assign ctl_delim_enable = state_q == CTL_ESTIMATE;

  // Report a confirmed estimate to the AGC
  // A forced step after the confirmation marks the frame through the AGC, and
  // one while a candidate is pending through the mark below.
  assign ctl_agc_stopped  = state_q == CTL_FINISHED;

  // Count the settle window after the confirmation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q <= '0;
    end else if (state_q != CTL_FINISHED) begin
      settle_count_q <= event_next.delim_confirm ? SETTLE_COUNT_WIDTH'(1) : '0;
    end else if (settle_count_q <= SETTLE_COUNT_WIDTH'(SETTLE_WINDOW_CLOCKS)) begin
      settle_count_q <= settle_count_q + 1'b1;
    end
  end

  assign settle_window = state_q == CTL_FINISHED && settle_count_q != '0 &&
      settle_count_q <= SETTLE_COUNT_WIDTH'(SETTLE_WINDOW_CLOCKS);
  assign candidate_now = state_q == CTL_ESTIMATE && delim_ctl_decision && candidate_allowed;

  // Mark a step that meets a pending candidate, or an unforced step in the settle window
  // After a rejection the resumption writes, because the step spoiled its own
  // frame, so a writing frame clears the mark. A step of the same clock wins.
  // An unforced step after the confirmation is a notch request, or an ordinary
  // step accepted late, and only one whose settle ran at the confirmation marks.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_step_q <= 1'b0;
    end else if (enable_rise || seq_rx_reacquire) begin
      late_step_q <= 1'b0;
    end else if (agc_ctl_step && ((state_q == CTL_ESTIMATE && (stopped_q || candidate_now)) ||
                                  (settle_window && !agc_ctl_forced))) begin
      late_step_q <= 1'b1;
    end else if (state_q == CTL_ESTIMATE && frame_start && policy_q.mode == ENGINE_ESTIMATE &&
                 policy_q.write) begin
      late_step_q <= 1'b0;
    end
  end

  assign ctl_result_unverified = late_step_q;

  // Issue read passes once the engine reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      ctl_eng_read_start <= 1'b0;
    end else begin
      ctl_eng_read_start <= 1'b0;
      if (enable_rise || seq_rx_reacquire) begin
        read_pending_q <= 1'b0;
      end else if (read_pending_q && applied_mode_q == ENGINE_READ) begin
        read_pending_q <= 1'b0;
        ctl_eng_read_start <= 1'b1;
      end else if (seq_ctl_read_request) begin
        read_pending_q <= 1'b1;
      end
    end
  end

endmodule
