// AGC loop

module mnr_rx_agc
  import mnr_pkg::*;
#(
    localparam int POWER_WIDTH = 32,
    localparam int CLIP_COUNT_WIDTH = 17,
    localparam int LEVEL_WIDTH = 16,
    localparam int CLIP_LEVEL_WIDTH = 8,
    localparam int CLIP_RUN_WIDTH = 4
) (
    input logic clk,
    input logic rst_n,

    // The unit reads only the AGC and RF fields
    /* verilator lint_off UNUSEDSIGNAL */
    input mnr_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Receive control
    input  logic ctl_agc_enable_p0,
    input  logic ctl_agc_detect_p0,
    input  logic seq_agc_reacquire_p0,
    input  logic ctl_agc_stopped_p0,
    output logic agc_ctl_step,
    output logic agc_ctl_forced,
    output logic agc_seq_unverified,

    // Window statistics of the front end
    input logic [NUM_ANTENNAS-1:0]                       front_agc_window_done_q,
    input logic [NUM_ANTENNAS-1:0]                       front_agc_window_settle_q,
    input logic [NUM_ANTENNAS-1:0][     POWER_WIDTH-1:0] front_agc_power_q,
    input logic [NUM_ANTENNAS-1:0][CLIP_COUNT_WIDTH-1:0] front_agc_clip_count_q,
    input logic [NUM_ANTENNAS-1:0]                       front_agc_notch_restart_q,

    // RF control
    output logic                     agc_rf_request,
    output logic [RF_GAIN_WIDTH-1:0] agc_rf_gain,
    input  logic                     rf_all_accept,
    input  logic                     rf_all_settle,
    input  logic                     rf_all_pending
);

  // Clocks from the last ADC clock of a window to its done pulse
  localparam int STATS_LATENCY = 7;

  // Clocks from the ADC port to the correlator input
  localparam int FRONT_LATENCY = FRONT_LATENCY_CLOCKS;

  localparam int LEVEL3_WIDTH = LEVEL_WIDTH + 2;
  localparam int MAX_WINDOW_LOG = 15;
  localparam int THRESHOLD_WIDTH = LEVEL3_WIDTH + MAX_WINDOW_LOG;
  localparam int CLIP_THRESHOLD_WIDTH = CLIP_LEVEL_WIDTH + MAX_WINDOW_LOG;
  localparam int CLIP_SCALED_WIDTH = CLIP_COUNT_WIDTH + CLIP_LEVEL_WIDTH;
  localparam int LENGTH_WIDTH = 6;
  localparam int DISTANCE_WIDTH = LENGTH_WIDTH + 1;
  localparam int NUM_CLASSES = 8;
  localparam int CLASS_WIDTH = $clog2(NUM_CLASSES);
  localparam int STEP_WIDTH = 5;
  localparam int GAIN_SUM_WIDTH = RF_GAIN_WIDTH + 1;
  localparam int WAIT_WIDTH = 18;
  localparam int WAIT_MARGIN = STATS_LATENCY + 8;

  localparam logic [RF_GAIN_WIDTH-1:0] GAIN_MAX = '1;

  // Lowest class of a clipped window by the clipped share of its samples
  // Saturated samples understate the power, so the clip count sets the step
  // when most of the window is clipped.
  localparam logic [CLASS_WIDTH-1:0] CLIP_CLASS_MOST = 3'd7;
  localparam logic [CLASS_WIDTH-1:0] CLIP_CLASS_HALF = 3'd4;
  localparam logic [CLASS_WIDTH-1:0] CLIP_CLASS_QUARTER = 3'd3;
  localparam logic [CLASS_WIDTH-1:0] CLIP_CLASS_SIXTEENTH = 3'd2;
  localparam logic [CLASS_WIDTH-1:0] CLIP_CLASS_ANY = 3'd1;

  // Step per class of power error, in gain index units
  // Class k is a power error of k octaves by bit length, so the steps follow
  // 3 dB an octave at 1 dB a gain index.
  localparam logic [NUM_CLASSES-1:0][STEP_WIDTH-1:0] STEP_TABLE = {
    5'd21, 5'd18, 5'd15, 5'd12, 5'd9, 5'd6, 5'd3, 5'd1
  };

  typedef enum logic [1:0] {
    AGC_IDLE,
    AGC_TRACK,
    AGC_SETTLE
  } agc_state_t;

  typedef struct packed {
    logic clean;
    logic [POWER_WIDTH-1:0] power;
    logic [CLIP_COUNT_WIDTH-1:0] clip_count;
  } window_p1_t;

  typedef struct packed {
    logic clean;
    logic over;
    logic under;
    logic clipped;
    logic [CLASS_WIDTH-1:0] clip_class;
    logic [LENGTH_WIDTH-1:0] power_length;
  } window_p2_t;

  typedef struct packed {
    logic clean;
    logic down;
    logic up;
    logic clipped;
    logic [STEP_WIDTH-1:0] step;
  } window_p3_t;

  function automatic logic [LENGTH_WIDTH-1:0] bit_length(input logic [THRESHOLD_WIDTH-1:0] value);
    logic [LENGTH_WIDTH-1:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < THRESHOLD_WIDTH; bit_index++) begin
      if (value[bit_index]) begin
        length = LENGTH_WIDTH'(bit_index + 1);
      end
    end
    return length;
  endfunction

  function automatic logic [CLASS_WIDTH-1:0] step_class(
      input logic signed [DISTANCE_WIDTH-1:0] distance);
    if (distance < 0) begin
      return '0;
    end
    return distance > DISTANCE_WIDTH'(NUM_CLASSES - 1) ? CLASS_WIDTH'(NUM_CLASSES - 1) :
        CLASS_WIDTH'(distance);
  endfunction

  agc_state_t state_q;
  logic frozen_q;
  logic [CLIP_RUN_WIDTH-1:0] clip_run_q;
  logic [RF_GAIN_WIDTH-1:0] gain_q;
  logic request_q;
  logic owned_q;
  logic owned_forced_q;
  logic unverified_q;
  logic [WAIT_WIDTH-1:0] wait_q;

  // Thresholds scaled to the window
  // A window of 2^W clocks holds 3 x 2^W samples, so a level in mean power
  // per sample becomes 3 x level x 2^W. These follow cfg on every clock.
  logic [LEVEL3_WIDTH-1:0] low3_c1, high3_c1;
  logic [THRESHOLD_WIDTH-1:0] low_window_c2, high_window_c2;
  logic [CLIP_THRESHOLD_WIDTH-1:0] clip_window_c2;
  logic [LENGTH_WIDTH-1:0] low_length_c3, high_length_c3;
  logic [WAIT_WIDTH-1:0] wait_bound_c1;
  logic [CLIP_COUNT_WIDTH-1:0] samples_c1;
  logic [CLIP_COUNT_WIDTH-1:0] clip_most_c2, clip_half_c2, clip_quarter_c2, clip_sixteenth_c2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low3_c1 <= '0;
      high3_c1 <= '0;
      wait_bound_c1 <= '0;
      samples_c1 <= '0;
    end else begin
      samples_c1 <= CLIP_COUNT_WIDTH'(NUM_LANES) << cfg.agc_window;
      low3_c1 <= LEVEL3_WIDTH'(cfg.agc_low) + {cfg.agc_low, 1'b0};
      high3_c1 <= LEVEL3_WIDTH'(cfg.agc_high) + {cfg.agc_high, 1'b0};
      wait_bound_c1 <= WAIT_WIDTH'(cfg.bus_timeout) + WAIT_WIDTH'(cfg.rf_settle) +
          WAIT_WIDTH'(WAIT_MARGIN);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_window_c2 <= '0;
      high_window_c2 <= '0;
      clip_window_c2 <= '0;
      clip_most_c2 <= '0;
      clip_half_c2 <= '0;
      clip_quarter_c2 <= '0;
      clip_sixteenth_c2 <= '0;
    end else begin
      clip_most_c2 <= samples_c1 - (samples_c1 >> 3);
      clip_half_c2 <= samples_c1 >> 1;
      clip_quarter_c2 <= samples_c1 >> 2;
      clip_sixteenth_c2 <= samples_c1 >> 4;
      low_window_c2 <= THRESHOLD_WIDTH'(low3_c1) << cfg.agc_window;
      high_window_c2 <= THRESHOLD_WIDTH'(high3_c1) << cfg.agc_window;
      clip_window_c2 <= CLIP_THRESHOLD_WIDTH'(cfg.agc_clip_level) << cfg.agc_window;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_length_c3  <= '0;
      high_length_c3 <= '0;
    end else begin
      low_length_c3  <= bit_length(low_window_c2);
      high_length_c3 <= bit_length(high_window_c2);
    end
  end

  // Mark windows that overlap a gain change
  // The RF port is busy from the request to the end of the settle time, and
  // any request counts, including the sequencer's own. The level is delayed
  // to the done pulse of the window that holds its ADC clock.
  logic busy_p0;
  logic [STATS_LATENCY:1] busy_pipe_q;
  logic [STATS_LATENCY:1] enable_pipe_q;
  logic dirty_q;
  logic done_p0;
  logic window_clean_p0;

  assign busy_p0 = request_q || rf_all_pending || rf_all_accept || rf_all_settle;
  assign done_p0 = |front_agc_window_done_q;
  assign window_clean_p0 = !dirty_q && !busy_pipe_q[STATS_LATENCY] && front_agc_window_settle_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_pipe_q   <= '0;
      enable_pipe_q <= '0;
    end else begin
      busy_pipe_q   <= {busy_pipe_q[STATS_LATENCY-1:1], busy_p0};
      enable_pipe_q <= {enable_pipe_q[STATS_LATENCY-1:1], ctl_agc_enable_p0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q <= 1'b0;
    end else if (!enable_pipe_q[STATS_LATENCY] || done_p0) begin
      dirty_q <= 1'b0;
    end else if (busy_pipe_q[STATS_LATENCY]) begin
      dirty_q <= 1'b1;
    end
  end

  // Take the stronger antenna
  logic [POWER_WIDTH-1:0] power_max_p0;
  logic [CLIP_COUNT_WIDTH-1:0] clip_max_p0;

  always_comb begin
    power_max_p0 = front_agc_power_q[0];
    clip_max_p0  = front_agc_clip_count_q[0];
    for (int antenna = 1; antenna < NUM_ANTENNAS; antenna++) begin
      if (front_agc_power_q[antenna] > power_max_p0) begin
        power_max_p0 = front_agc_power_q[antenna];
      end
      if (front_agc_clip_count_q[antenna] > clip_max_p0) begin
        clip_max_p0 = front_agc_clip_count_q[antenna];
      end
    end
  end

  logic issue_p3;
  logic accept_window_p0;
  logic valid_p1;
  window_p1_t window_p1;

  assign accept_window_p0 = done_p0 && state_q == AGC_TRACK && ctl_agc_enable_p0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
    end else if (accept_window_p0 || valid_p1) begin
      valid_p1 <= accept_window_p0 && !issue_p3;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_window_p0) begin
      window_p1.clean <= window_clean_p0;
      window_p1.power <= power_max_p0;
      window_p1.clip_count <= clip_max_p0;
    end
  end

  // Compare with the thresholds
  logic valid_p2;
  window_p2_t window_p2;
  logic [CLIP_SCALED_WIDTH-1:0] clip_scaled_p1;
  logic clipped_p1;
  logic [CLASS_WIDTH-1:0] clip_class_p1;

  always_comb begin
    clip_scaled_p1 = {window_p1.clip_count, CLIP_LEVEL_WIDTH'(0)};
    clipped_p1 = clip_scaled_p1 > CLIP_SCALED_WIDTH'(clip_window_c2);
    if (!clipped_p1) begin
      clip_class_p1 = '0;
    end else if (window_p1.clip_count >= clip_most_c2) begin
      clip_class_p1 = CLIP_CLASS_MOST;
    end else if (window_p1.clip_count >= clip_half_c2) begin
      clip_class_p1 = CLIP_CLASS_HALF;
    end else if (window_p1.clip_count >= clip_quarter_c2) begin
      clip_class_p1 = CLIP_CLASS_QUARTER;
    end else if (window_p1.clip_count >= clip_sixteenth_c2) begin
      clip_class_p1 = CLIP_CLASS_SIXTEENTH;
    end else begin
      clip_class_p1 = CLIP_CLASS_ANY;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2 <= 1'b0;
    end else if (valid_p1 || valid_p2) begin
      valid_p2 <= valid_p1 && !issue_p3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p1) begin
      window_p2.clean <= window_p1.clean;
      window_p2.over <= THRESHOLD_WIDTH'(window_p1.power) > high_window_c2;
      window_p2.under <= THRESHOLD_WIDTH'(window_p1.power) < low_window_c2;
      window_p2.clipped <= clipped_p1;
      window_p2.clip_class <= clip_class_p1;
      window_p2.power_length <= bit_length(THRESHOLD_WIDTH'(window_p1.power));
    end
  end

  // Pick the direction and the step size
  logic valid_p3;
  window_p3_t window_p3;
  logic signed [DISTANCE_WIDTH-1:0] above_p2, below_p2;
  logic [CLASS_WIDTH-1:0] power_class_p2;
  logic down_p2;
  logic up_p2;
  logic [CLASS_WIDTH-1:0] class_p2;

  always_comb begin
    above_p2 = $signed({1'b0, window_p2.power_length}) - $signed({1'b0, high_length_c3});
    below_p2 = $signed({1'b0, low_length_c3}) - $signed({1'b0, window_p2.power_length});
    down_p2 = window_p2.over || window_p2.clipped;
    up_p2 = window_p2.under && !window_p2.clipped;
    power_class_p2 = step_class(down_p2 ? above_p2 : below_p2);
    class_p2 = down_p2 && window_p2.clip_class > power_class_p2 ? window_p2.clip_class :
        power_class_p2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p3 <= 1'b0;
    end else if (valid_p2 || valid_p3) begin
      valid_p3 <= valid_p2 && !issue_p3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p2) begin
      window_p3.clean <= window_p2.clean;
      window_p3.down <= down_p2;
      window_p3.up <= up_p2;
      window_p3.clipped <= window_p2.clipped;
      window_p3.step <= STEP_TABLE[class_p2];
    end
  end

  // Decide on the window
  // A freeze or a release in the decision clock already applies to it.
  logic frozen_p3;
  logic use_p3;
  logic [GAIN_SUM_WIDTH-1:0] gain_down_p3, gain_up_p3;
  logic [RF_GAIN_WIDTH-1:0] gain_next_p3;
  logic clip_run_full_p3;
  logic forced_p3;
  logic want_step_p3;
  logic [CLIP_RUN_WIDTH-1:0] clip_run_next_p3;

  always_comb begin
    frozen_p3 = (frozen_q || ctl_agc_detect_p0) && !seq_agc_reacquire_p0;
    use_p3 = valid_p3 && window_p3.clean && state_q == AGC_TRACK && ctl_agc_enable_p0;
    gain_down_p3 = GAIN_SUM_WIDTH'(gain_q) - GAIN_SUM_WIDTH'(window_p3.step);
    gain_up_p3 = GAIN_SUM_WIDTH'(gain_q) + GAIN_SUM_WIDTH'(window_p3.step);
    clip_run_full_p3 = cfg.agc_clip_run != '0 &&
        CLIP_RUN_WIDTH'(clip_run_q + 1'b1) >= cfg.agc_clip_run;
    forced_p3 = frozen_p3 && window_p3.clipped && clip_run_full_p3;
    want_step_p3 = frozen_p3 ? forced_p3 : window_p3.down || window_p3.up;

    if (window_p3.down) begin
      gain_next_p3 = gain_down_p3[RF_GAIN_WIDTH] ? '0 : gain_down_p3[RF_GAIN_WIDTH-1:0];
    end else begin
      gain_next_p3 = gain_up_p3[RF_GAIN_WIDTH] ? GAIN_MAX : gain_up_p3[RF_GAIN_WIDTH-1:0];
    end

    if (!frozen_p3 || !window_p3.clipped || clip_run_full_p3) begin
      clip_run_next_p3 = '0;
    end else begin
      clip_run_next_p3 = clip_run_q + 1'b1;
    end
  end

  assign issue_p3 = use_p3 && want_step_p3 && cfg.agc_enable && gain_next_p3 != gain_q;

  // Unit state
  logic enable_rise_p0;
  logic settled_p0;
  logic wait_over_p0;

  assign enable_rise_p0 = state_q == AGC_IDLE && ctl_agc_enable_p0;
  assign settled_p0 = !busy_p0 && busy_pipe_q == '0;
  assign wait_over_p0 = wait_q >= wait_bound_c1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= AGC_IDLE;
    end else if (!ctl_agc_enable_p0) begin
      state_q <= AGC_IDLE;
    end else begin
      unique case (state_q)
        AGC_IDLE: state_q <= AGC_TRACK;
        AGC_TRACK: begin
          if (issue_p3) begin
            state_q <= AGC_SETTLE;
          end
        end
        AGC_SETTLE: begin
          if (settled_p0 || wait_over_p0) begin
            state_q <= AGC_TRACK;
          end
        end
        default:  state_q <= AGC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (state_q == AGC_SETTLE || wait_q != '0) begin
      wait_q <= state_q == AGC_SETTLE ? wait_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_q <= 1'b0;
    end else if (!ctl_agc_enable_p0 || state_q == AGC_IDLE) begin
      frozen_q <= 1'b0;
    end else if (ctl_agc_detect_p0 || seq_agc_reacquire_p0) begin
      frozen_q <= frozen_p3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_run_q <= '0;
    end else if (!ctl_agc_enable_p0 || state_q == AGC_IDLE || !frozen_p3) begin
      clip_run_q <= '0;
    end else if (use_p3) begin
      clip_run_q <= clip_run_next_p3;
    end
  end

  // Gain index, RF_GAIN while idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_q <= '0;
    end else if (state_q == AGC_IDLE || issue_p3) begin
      gain_q <= state_q == AGC_IDLE ? cfg.rf_gain : gain_next_p3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
    end else if (issue_p3 || request_q) begin
      request_q <= issue_p3;
    end
  end

  assign agc_rf_request = request_q;
  assign agc_rf_gain = gain_q;

  // Own the next accept after a request
  // Only the AGC requests while the receiver is enabled, and its windows stay
  // dirty until the port is free, so the next accept always answers it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= 1'b0;
      owned_forced_q <= 1'b0;
    end else if (issue_p3 || rf_all_accept || !ctl_agc_enable_p0) begin
      owned_q <= issue_p3 && ctl_agc_enable_p0;
      owned_forced_q <= issue_p3 && ctl_agc_enable_p0 && frozen_p3;
    end
  end

  // Align the step with the correlator input
  // The new gain applies from the ADC clock of the accept pulse, and those
  // samples reach the correlator input FRONT_LATENCY clocks later. A notch
  // restart takes the same path as a step, a few clocks later than its
  // samples, so that no frame after the mark holds a sample from before it.
  logic [FRONT_LATENCY:1] step_pipe_q, forced_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_pipe_q   <= '0;
      forced_pipe_q <= '0;
    end else if (!ctl_agc_enable_p0) begin
      step_pipe_q   <= '0;
      forced_pipe_q <= '0;
    end else begin
      step_pipe_q <= {
        step_pipe_q[FRONT_LATENCY-1:1],
        (owned_q && rf_all_accept) || front_agc_notch_restart_q != '0
      };
      forced_pipe_q <= {forced_pipe_q[FRONT_LATENCY-1:1], owned_forced_q && rf_all_accept};
    end
  end

  assign agc_ctl_step   = step_pipe_q[FRONT_LATENCY];
  assign agc_ctl_forced = forced_pipe_q[FRONT_LATENCY];

  // Forced step after the estimate stopped, held until the next enable or return
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unverified_q <= 1'b0;
    end else if (enable_rise_p0 || seq_agc_reacquire_p0 ||
                 (agc_ctl_forced && ctl_agc_stopped_p0)) begin
      unverified_q <= !enable_rise_p0 && !seq_agc_reacquire_p0;
    end
  end

  assign agc_seq_unverified = unverified_q;

endmodule
