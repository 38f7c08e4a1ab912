// Correlator and engine accumulation testbench

module mnr_engine_accum_tb;
  import mnr_pkg::*;

  localparam int MAX_CLOCKS = 200_000;
  localparam int HISTORY = 40_000;
  localparam int FRAMES = 72;
  localparam int READ_FRAMES = 9;

  // Frame kinds of the schedule
  typedef enum int {
    F_IDLE,
    F_STORE,
    F_BLOCK,
    F_ADD,
    F_ADD_STREAM,
    F_READ,
    F_EST_WRITE,
    F_EST_ADD
  } kind_t;

  typedef struct {
    mnr_engine_mode_t mode;
    bit write;
    bit block_start;
    bit stream;
  } policy_t;

  // Test scenarios
  typedef enum int {
    SCENARIO_MAIN,
    SCENARIO_ABORT_SWITCH,
    SCENARIO_ABORT_OFF,
    SCENARIO_CUT
  } scenario_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mnr_cfg_t cfg;
  logic [2*CODE_LEN_MAX-1:0] code;
  mnr_lanes_t lanes;
  mnr_label_bundle_t label;
  mnr_corr_bundle_t corr_bundle;
  mnr_engine_mode_t ctl_mode;
  logic ctl_write;
  logic ctl_block_start;
  logic ctl_stream;
  logic frame_start;
  logic [FRAME_WIDTH-1:0] frame_number;
  logic [NUM_LANES-1:0] acq_valid;
  logic [NUM_LANES-1:0][TAP_WIDTH-1:0] acq_tap;
  logic [NUM_LANES-1:0][FRAME_WIDTH-1:0] acq_frame;
  logic [NUM_LANES-1:0][2*ACQ_D_WIDTH-1:0] acq_d;
  mnr_ref_taps_t ref_taps;
  logic read_start;
  logic read_valid;
  logic [TAP_WIDTH-1:0] read_tap;
  logic [63:0] read_word;
  logic read_ready;

  mnr_rx_corr u_corr (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .reg_corr_code      (code),
      .front_corr_lanes_p0(lanes),
      .front_corr_label_p0(label),
      .ctl_corr_flush     (1'b0),
      .corr_eng_bundle_p5 (corr_bundle)
  );

  mnr_rx_engine u_engine (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .corr_eng_bundle_p0 (corr_bundle),
      .ctl_eng_mode       (ctl_mode),
      .ctl_eng_write      (ctl_write),
      .ctl_eng_block_start(ctl_block_start),
      .ctl_eng_stream     (ctl_stream),
      .eng_ctl_frame_start(frame_start),
      .eng_ctl_frame      (frame_number),
      .eng_acq_valid_p5   (acq_valid),
      .eng_acq_tap_p5     (acq_tap),
      .eng_acq_frame_p5   (acq_frame),
      .eng_acq_d_p5       (acq_d),
      .eng_trk_ref_taps_p6(ref_taps),
      .ctl_eng_read_start (read_start),
      .eng_read_valid     (read_valid),
      .eng_read_tap       (read_tap),
      .eng_read_word      (read_word),
      .rd_eng_ready       (read_ready)
  );

  always #5 clk = ~clk;

  // Test state
  kind_t schedule[FRAMES];
  bit forced_frame[FRAMES];
  bit invalid_frame[FRAMES];
  bit ref_skip_frame[FRAMES];
  bit ref_skip_done[FRAMES];
  bit ref_invalid_frame[FRAMES];
  mnr_lanes_t lanes_log[HISTORY];
  mnr_label_bundle_t label_log[HISTORY];
  bit enable_log[HISTORY];
  bit label_enable;

  // Frame shift of the model engine
  bit shift_started;
  int shift_frame;
  int frame_shift;
  int shift_bits;
  int bad_prefix[3*HISTORY+1];
  int cycle = 0;
  int errors = 0;
  int length;
  int taps;
  int p_ref;
  int shift;
  int code_value[CODE_LEN_MAX];
  logic [63:0] model_word[TAPS_MAX];
  int lane_of_tap[TAPS_MAX];
  bit lane_forced[NUM_LANES];
  int forced_count = 0;
  int forced_per_frame[FRAMES];
  int stream_count = 0;
  int record_count = 0;
  int words_compared = 0;
  int expected_frame = 0;
  bit reading = 1'b0;
  int read_next = 0;
  int reads_done = 0;
  int reads_expected = 0;
  bit running = 1'b0;

  // Abort and coverage state
  int end_frame;
  int abort_frame;
  int cut_frame;
  int abandon_after = -1;
  bit abandoned = 1'b0;
  bit eager = 1'b0;
  int aborts_done = 0;
  int aborts_expected = 0;
  int off_frame;
  int off_tap;
  int gap_clocks;
  int gap_left = 0;
  bit off_done = 1'b0;
  int restart_frame = 0;
  bit restart_request = 1'b0;
  bit restart_seen = 1'b0;
  int engine_frame = -1;
  bit stray_request = 1'b0;
  bit check_port_quiet = 1'b0;
  int quiet_checks = 0;
  int ref_skips_idle = 0;
  int ref_skips_estimate = 0;
  int idle_records = 0;

  // Labeller state
  bit enabled = 1'b0;
  bit fresh = 1'b1;
  int fresh_frame = 0;
  int last_tap = 0;
  int last_frame = 0;
  int since_slip = 0;
  int event_clocks[$];
  int forced_in_frame = 0;
  int forcing_frame = -1;
  int invalid_left = 0;

  // Expected stream entries and records
  typedef struct {
    int tap;
    int frame;
    logic [2*ACQ_D_WIDTH-1:0] d;
  } stream_entry_t;
  stream_entry_t stream_queue[$];
  mnr_ref_taps_t record_queue[$];
  int record_frame = -1;
  bit [2:0] record_seen;
  mnr_ref_taps_t record_build;

  function automatic policy_t policy_of(int frame);
    policy_t policy;
    kind_t   kind;
    policy = '{mode: ENGINE_IDLE, default: 0};
    kind   = (frame < FRAMES) ? schedule[frame] : F_IDLE;
    case (kind)
      F_STORE: policy = '{mode: ENGINE_ACQUIRE, write: 1, default: 0};
      F_BLOCK: policy = '{mode: ENGINE_ACQUIRE, block_start: 1, default: 0};
      F_ADD: policy = '{mode: ENGINE_ACQUIRE, default: 0};
      F_ADD_STREAM: policy = '{mode: ENGINE_ACQUIRE, stream: 1, default: 0};
      F_READ: policy = '{mode: ENGINE_READ, default: 0};
      F_EST_WRITE: policy = '{mode: ENGINE_ESTIMATE, write: 1, default: 0};
      F_EST_ADD: policy = '{mode: ENGINE_ESTIMATE, default: 0};
      default: policy = '{mode: ENGINE_IDLE, default: 0};
    endcase
    return policy;
  endfunction

  // Build the frame schedule
  task automatic build_schedule(scenario_t which);
    kind_t kinds[$];
    for (int f = 0; f < FRAMES; f++) begin
      schedule[f] = F_IDLE;
      forced_frame[f] = 1'b0;
      invalid_frame[f] = 1'b0;
      ref_skip_frame[f] = 1'b0;
      ref_skip_done[f] = 1'b0;
      ref_invalid_frame[f] = 1'b0;
    end
    abort_frame = -1;
    cut_frame = -1;
    off_frame = -1;
    restart_frame = 0;
    end_frame = FRAMES;
    if (which == SCENARIO_MAIN) begin
      kinds = {
        F_STORE, F_BLOCK, F_ADD, F_ADD, F_ADD_STREAM, F_BLOCK, F_ADD, F_STORE, F_BLOCK, F_ADD_STREAM
      };
      foreach (kinds[i]) schedule[i] = kinds[i];
      for (int f = 10; f < 19; f++) schedule[f] = F_READ;
      schedule[19] = F_STORE;
      schedule[20] = F_BLOCK;
      schedule[21] = F_ADD_STREAM;
      schedule[22] = F_EST_WRITE;
      for (int f = 23; f < 32; f++) schedule[f] = F_READ;
      for (int f = 32; f < 46; f++) schedule[f] = F_EST_ADD;
      for (int f = 46; f < 55; f++) schedule[f] = F_READ;
      schedule[55] = F_EST_WRITE;
      for (int f = 56; f < 61; f++) schedule[f] = F_EST_ADD;
      for (int f = 61; f < 70; f++) schedule[f] = F_READ;

      // Hold H while a delimiter candidate is pending
      schedule[38] = F_IDLE;
      schedule[39] = F_IDLE;
      schedule[58] = F_IDLE;
      foreach (forced_frame[f]) begin
        forced_frame[f] = (f == 5 || f == 7 || f == 19 || f == 22 || f == 55);
      end
      invalid_frame[6] = 1'b1;
      invalid_frame[22] = 1'b1;
      invalid_frame[35] = 1'b1;
      invalid_frame[55] = 1'b1;
      ref_skip_frame[38] = 1'b1;
      ref_skip_frame[57] = 1'b1;
      ref_invalid_frame[39] = 1'b1;
      ref_invalid_frame[44] = 1'b1;
      reads_expected += 4;
      return;
    end

    // Cut a live read by accumulating straight after it
    if (which == SCENARIO_CUT) begin
      kinds = {
        F_STORE, F_BLOCK, F_ADD_STREAM, F_EST_WRITE, F_EST_ADD, F_IDLE, F_EST_ADD, F_READ, F_READ
      };
      foreach (kinds[i]) schedule[i] = kinds[i];
      kinds = {F_EST_ADD, F_IDLE, F_EST_ADD, F_IDLE};
      foreach (kinds[i]) schedule[9+i] = kinds[i];
      for (int f = 13; f < 22; f++) schedule[f] = F_READ;
      cut_frame = 9;
      ref_invalid_frame[9] = 1'b1;
      aborts_expected++;
      reads_expected++;
      end_frame = 24;
      return;
    end

    // Abandon the read of frames 8 to 10
    kinds = {F_STORE, F_BLOCK, F_ADD_STREAM, F_EST_WRITE, F_EST_ADD, F_EST_ADD, F_IDLE, F_EST_ADD};
    foreach (kinds[i]) schedule[i] = kinds[i];
    for (int f = 8; f < 11; f++) schedule[f] = F_READ;
    ref_skip_frame[6] = 1'b1;
    abort_frame = 8;
    aborts_expected++;
    reads_expected++;

    // Start the next acquisition straight from ENGINE_READ
    if (which == SCENARIO_ABORT_SWITCH) begin
      kinds = {
        F_STORE,
        F_BLOCK,
        F_ADD,
        F_ADD_STREAM,
        F_IDLE,
        F_EST_WRITE,
        F_EST_ADD,
        F_EST_ADD,
        F_EST_ADD,
        F_IDLE,
        F_EST_ADD
      };
      foreach (kinds[i]) schedule[11+i] = kinds[i];
      for (int f = 22; f < 31; f++) schedule[f] = F_READ;
      forced_frame[11] = 1'b1;
      ref_skip_frame[20] = 1'b1;
      end_frame = 33;
      return;
    end

    // Turn the receiver off in frame 10 and restart it at frame 20
    kinds = {
      F_STORE,
      F_BLOCK,
      F_ADD,
      F_ADD_STREAM,
      F_EST_WRITE,
      F_EST_ADD,
      F_EST_ADD,
      F_EST_ADD,
      F_IDLE,
      F_EST_ADD
    };
    foreach (kinds[i]) schedule[20+i] = kinds[i];
    for (int f = 30; f < 39; f++) schedule[f] = F_READ;
    off_frame = 10;
    restart_frame = 20;
    forced_frame[21] = 1'b1;
    ref_invalid_frame[28] = 1'b1;
    end_frame = 41;
  endtask

  // Count label events still held in the correlator
  // The correlator keeps at most eight label events within its latency, so
  // random slips leave room for the forced ones, the receiver off and on.
  function automatic int recent_events();
    int window;
    window = (8 * (length - 1) + 2) / 3 + 8;
    while (event_clocks.size() > 0 && event_clocks[0] <= cycle - window) begin
      void'(event_clocks.pop_front());
    end
    return event_clocks.size();
  endfunction

  function automatic bit is_ref_tap(int tap);
    return tap == (p_ref + taps - 1) % taps || tap == p_ref || tap == (p_ref + 1) % taps;
  endfunction

  function automatic void next_label(inout int tap, inout int frame);
    tap = tap + 1;
    if (tap == taps) begin
      tap   = 0;
      frame = frame + 1;
    end
  endfunction

  // Build one clock of labels and samples
  // Three skips are forced in each marked frame, spaced so that the skipped
  // taps were carried by different lanes in the frame before. A frame marked
  // in ref_skip_frame gets one skip over a reference tap, if lane 0 lands on
  // one of them.
  task automatic make_clock(output mnr_lanes_t lanes_next, output mnr_label_bundle_t label_next);
    int tap;
    int frame;
    int kind;
    int next_tap;
    int next_frame;
    lanes_next = '0;
    label_next = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      lanes_next.sample[l].i = 8'($urandom);
      lanes_next.sample[l].q = 8'($urandom);
      lanes_next.valid[l] = 1'b1;
    end
    if (!enabled) return;
    since_slip++;
    tap   = last_tap;
    frame = last_frame;
    kind  = 0;
    if (frame != forcing_frame) begin
      forcing_frame   = frame;
      forced_in_frame = 0;
    end
    next_tap   = tap;
    next_frame = frame;
    next_label(next_tap, next_frame);
    if (fresh) begin
      kind = 3;
    end else if (next_frame < FRAMES && ref_skip_frame[next_frame] && !ref_skip_done[next_frame]
                 && is_ref_tap(
            next_tap
        ) && recent_events() < 6) begin
      kind = 1;
      ref_skip_done[next_frame] = 1'b1;
      if (schedule[next_frame] == F_IDLE) ref_skips_idle++;
      else ref_skips_estimate++;
    end else if (frame < FRAMES && forced_frame[frame] && forced_in_frame < 3 && tap > 8 && tap < taps - 24
               && since_slip > 12 && recent_events() < 6) begin
      kind = 4;
      forced_in_frame++;
    end else if (since_slip > 30 && recent_events() < 3 && $urandom_range(0, 99) == 0) begin
      kind = $urandom_range(1, 2);
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      label_next.lane[l].valid = 1'b1;
      if (l == 0 && kind == 3) begin
        tap   = 0;
        frame = fresh_frame;
      end else if (l == 0 && (kind == 1 || kind == 4)) begin
        next_label(tap, frame);
        label_next.skip = 1'b1;
        label_next.skip_tap = TAP_WIDTH'(tap);
        label_next.skip_frame = FRAME_WIDTH'(frame);
        if (kind == 4) begin
          forced_per_frame[frame]++;
          lane_forced[lane_of_tap[tap]] = 1'b1;
          forced_count++;
        end
        next_label(tap, frame);
      end else if (l == 0 && kind == 2) begin
        label_next.lane[l].repeat_tap = 1'b1;
      end else begin
        next_label(tap, frame);
      end
      if (!label_next.lane[l].repeat_tap) lane_of_tap[tap] = l;
      label_next.lane[l].tap   = TAP_WIDTH'(tap);
      label_next.lane[l].frame = FRAME_WIDTH'(frame);
    end
    if (kind != 0) begin
      since_slip = 0;
      event_clocks.push_back(cycle);
    end
    fresh = 1'b0;
    last_tap = tap;
    last_frame = frame;

    // Mark a short settle period in chosen frames
    if (frame < FRAMES && invalid_frame[frame] && tap > taps / 2 && tap < taps / 2 + 6) begin
      invalid_left = 4;
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      int lane_frame;
      lane_frame = int'(label_next.lane[l].frame);
      if (lane_frame < FRAMES && ref_invalid_frame[lane_frame]
          && int'(label_next.lane[l].tap) == p_ref) begin
        invalid_left = 4;
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      lanes_next.valid[l] = (invalid_left == 0);
      if (invalid_left > 0) invalid_left--;
    end
  endtask

  // Correlator output of one sample, from the stimulus alone
  function automatic void correlate(int n, output int y_i, output int y_q, output bit good);
    y_i = 0;
    y_q = 0;
    for (int k = 0; k < length; k++) begin
      int m;
      m = n + 8 * k;
      y_i += code_value[k] * int'(lanes_log[m/3].sample[m%3].i);
      y_q += code_value[k] * int'(lanes_log[m/3].sample[m%3].q);
    end
    good = (bad_prefix[n+8*(length-1)+1] == bad_prefix[n]);
  endfunction

  function automatic int rounded(int y);
    return (shift == 0) ? y : ((y + (1 << (shift - 1))) >>> shift);
  endfunction

  // Shift both parts by the frame shift, and further while either lies outside -256 to 255, then
  // saturate
  function automatic void quantize(int y_i, int y_q, output logic signed [8:0] v_i,
                                   output logic signed [8:0] v_q);
    int u_i = rounded(y_i) >>> frame_shift;
    int u_q = rounded(y_q) >>> frame_shift;
    int scale = frame_shift;
    while ((u_i > 255 || u_i < -256 || u_q > 255 || u_q < -256) && scale < 7) begin
      u_i = u_i >>> 1;
      u_q = u_q >>> 1;
      scale++;
    end
    if (u_i > 255) u_i = 255;
    if (u_i < -255) u_i = -255;
    if (u_q > 255) u_q = 255;
    if (u_q < -255) u_q = -255;
    v_i = 9'(u_i);
    v_q = 9'(u_q);
  endfunction

  // Take the frame shift from the frame before at the first position of a new frame label
  function automatic void frame_position(int frame);
    int highest = -1;
    if (shift_started && frame == shift_frame) return;
    for (int b = 0; b < 31; b++) if (shift_bits[b]) highest = b;
    frame_shift = (shift_started && highest > 7) ? highest - 7 : 0;
    shift_bits = 0;
    shift_frame = frame;
    shift_started = 1'b1;
  endfunction

  // Gather the OR of the complemented components of every valid sample, in any mode
  function automatic void observe(int y_i, int y_q);
    int u_i = rounded(y_i);
    int u_q = rounded(y_q);
    shift_bits |= (u_i < 0) ? ~u_i : u_i;
    shift_bits |= (u_q < 0) ? ~u_q : u_q;
  endfunction

  // Apply one tap to the model
  function automatic void model_tap(int tap, int frame, bit is_lane, bit good, int y_i, int y_q);
    policy_t policy;
    logic signed [8:0] v_i, v_q, p_i, p_q;
    logic signed [22:0] d_i, d_q;
    logic signed [26:0] h_i, h_q;
    bit accumulating;
    bit writing;
    int ref_index;
    policy = policy_of(frame);
    frame_position(frame);
    accumulating = policy.mode == ENGINE_ACQUIRE || policy.mode == ENGINE_ESTIMATE;
    writing = policy.write || (policy.mode == ENGINE_ACQUIRE && policy.block_start);
    if (accumulating && is_lane && good) begin
      if (policy.mode == ENGINE_ACQUIRE) begin
        quantize(y_i, y_q, v_i, v_q);
        p_i = model_word[tap][63:55];
        p_q = model_word[tap][54:46];
        d_i = model_word[tap][45:23];
        d_q = model_word[tap][22:0];
        if (policy.write) begin
          d_i = 0;
          d_q = 0;
        end else if (policy.block_start) begin
          d_i = 23'(int'(v_i) * int'(p_i) + int'(v_q) * int'(p_q));
          d_q = 23'(int'(v_q) * int'(p_i) - int'(v_i) * int'(p_q));
        end else begin
          d_i = d_i + 23'(int'(v_i) * int'(p_i) + int'(v_q) * int'(p_q));
          d_q = d_q + 23'(int'(v_q) * int'(p_i) - int'(v_i) * int'(p_q));
        end
        model_word[tap] = {v_i, v_q, d_i, d_q};
        if (policy.stream) stream_queue.push_back('{tap: tap, frame: frame, d: {d_i, d_q}});
      end else begin
        h_i = policy.write ? 27'(y_i) : 27'(model_word[tap][53:27]) + 27'(y_i);
        h_q = policy.write ? 27'(y_q) : 27'(model_word[tap][26:0]) + 27'(y_q);
        model_word[tap] = {10'd0, h_i, h_q};
      end
    end else if (accumulating && writing) begin
      model_word[tap] = '0;
    end
    if (is_lane && good) observe(y_i, y_q);

    // Build the reference record
    if (policy.mode != ENGINE_ESTIMATE && policy.mode != ENGINE_IDLE) return;
    ref_index = -1;
    if (tap == (p_ref + taps - 1) % taps) ref_index = 0;
    if (tap == p_ref) ref_index = 1;
    if (tap == (p_ref + 1) % taps) ref_index = 2;
    if (ref_index < 0) return;
    if (frame != record_frame) begin
      record_frame = frame;
      record_seen  = '0;
      record_build = '0;
    end
    record_seen[ref_index] = 1'b1;
    record_build.y[ref_index].i = (is_lane && good) ? 15'(y_i) : '0;
    record_build.y[ref_index].q = (is_lane && good) ? 15'(y_q) : '0;
    record_build.h[ref_index].i = model_word[tap][53:27];
    record_build.h[ref_index].q = model_word[tap][26:0];
    if (record_seen == 3'b111) begin
      record_build.valid = 1'b1;
      record_build.frame = FRAME_WIDTH'(frame);
      record_queue.push_back(record_build);
      record_seen = '0;
    end
  endfunction

  // Apply one clock of correlator output to the model
  function automatic void model_clock(int clock);
    mnr_label_bundle_t bundle;
    bundle = label_log[clock];

    // The first frame after the receiver is turned on has no frame before
    if (enable_log[clock]) shift_started = 1'b0;
    if (bundle.skip) model_tap(bundle.skip_tap, bundle.skip_frame, 1'b0, 1'b0, 0, 0);
    for (int l = 0; l < NUM_LANES; l++) begin
      int y_i, y_q;
      bit good;
      if (!bundle.lane[l].valid || bundle.lane[l].repeat_tap) continue;
      correlate(3 * clock + l, y_i, y_q, good);
      model_tap(bundle.lane[l].tap, bundle.lane[l].frame, 1'b1, good, y_i, y_q);
    end
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors < 12) $display("[engine] clock %0d: %s", cycle, message);
  endtask

  // Log stimulus and run the model one correlator delay later
  always @(negedge clk) begin
    if (rst_n && running) begin
      int source;
      lanes_log[cycle]  = lanes;
      label_log[cycle]  = label;
      enable_log[cycle] = label_enable;
      for (int l = 0; l < NUM_LANES; l++) begin
        bad_prefix[3*cycle+l+1] = bad_prefix[3*cycle+l]
            + ((lanes.valid[l] && label.lane[l].valid) ? 0 : 1);
      end
      source = cycle - (8 * (length - 1) + 2) / 3 - 5;
      if (source >= 0) model_clock(source);
    end
  end

  // Check frame starts and drive the next frame's policy
  always @(posedge clk) begin
    if (rst_n && running) begin
      cycle <= cycle + 1;
      read_start <= 1'b0;
      if (frame_start) begin
        policy_t next;
        if (int'(frame_number) != expected_frame) begin
          fail($sformatf("frame start %0d, expected %0d", frame_number, expected_frame));
        end
        if (reading && int'(frame_number) == cut_frame) begin
          $display("[engine] frame %0d: mode leaves ENGINE_READ at tap %0d of the read",
                   frame_number, read_next);
          reading = 1'b0;
          eager   = 1'b0;
          aborts_done++;
        end else if (reading && policy_of(int'(frame_number)).mode != ENGINE_READ) begin
          fail($sformatf("read still running at frame %0d", frame_number));
        end
        if (policy_of(int'(frame_number)).mode != ENGINE_READ) check_port_quiet = 1'b1;
        if (policy_of(
                int'(frame_number)
            ).mode == ENGINE_READ && (frame_number == 0 || policy_of(
                int'(frame_number) - 1
            ).mode != ENGINE_READ)) begin
          read_start <= 1'b1;
          reading = 1'b1;
          read_next = 0;
          abandoned = 1'b0;

          // Take every word of the read that the mode change will cut, so
          // that the stream wants the RAM in the clock it is stopped
          eager = int'(frame_number) < cut_frame;
          if (int'(frame_number) == abort_frame) begin
            abandon_after = $urandom_range(1, taps / 3);
            $display("[engine] frame %0d: reading, giving up after %0d words", frame_number,
                     abandon_after);
          end else begin
            $display("[engine] frame %0d: reading %0d words", frame_number, taps);
          end
        end

        // Queue a second request behind the stream that will be abandoned
        if (abort_frame >= 0 && int'(frame_number) == abort_frame + 1) begin
          read_start <= 1'b1;
        end

        // Follow the cut-off frame with the restart frame, because the
        // correlator can deliver its tail after the input has restarted
        engine_frame   = int'(frame_number);
        expected_frame = int'(frame_number) + 1;
        if (restart_seen && engine_frame == off_frame) expected_frame = restart_frame;
        next = policy_of(expected_frame);
        ctl_mode <= next.mode;
        ctl_write <= next.write;
        ctl_block_start <= next.block_start;
        ctl_stream <= next.stream;
      end

      // Restart the receiver with the policy of its first frame
      if (restart_request) begin
        restart_request = 1'b0;
        restart_seen = 1'b1;
        if (engine_frame == off_frame) begin
          policy_t first;
          expected_frame = restart_frame;
          first = policy_of(restart_frame);
          ctl_mode <= first.mode;
          ctl_write <= first.write;
          ctl_block_start <= first.block_start;
          ctl_stream <= first.stream;
        end
      end
      // Ask for a read outside ENGINE_READ, which the engine must drop
      if (stray_request) begin
        stray_request = 1'b0;
        read_start <= 1'b1;
      end
      read_ready <= !abandoned && (eager || $urandom_range(0, 2) != 0);
    end
  end

  // Compare the read port, the stream and the records
  always @(negedge clk) begin
    if (rst_n && running) begin
      if (read_valid && read_ready) begin
        if (!reading || int'(read_tap) != read_next) begin
          fail($sformatf("read tap %0d, expected %0d", read_tap, read_next));
        end else if (read_word != model_word[read_tap]) begin
          fail($sformatf("tap %0d word %h, expected %h", read_tap, read_word, model_word[read_tap]
               ));
        end
        words_compared++;
        read_next++;
        if (read_next == taps) begin
          reading = 1'b0;
          reads_done++;
        end else if (read_next == abandon_after) begin
          $display("[engine] clock %0d: reader stops at tap %0d", cycle, read_next);
          reading = 1'b0;
          abandoned = 1'b1;
          abandon_after = -1;
          aborts_done++;
        end
      end

      // The read port must be quiet one clock into a frame that does not read
      if (check_port_quiet) begin
        check_port_quiet = 1'b0;
        quiet_checks++;
        if (read_valid) fail("read port still offers a word after the mode left ENGINE_READ");
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (acq_valid[l]) begin
          stream_entry_t want;
          if (stream_queue.size() == 0) begin
            fail("unexpected stream entry");
            continue;
          end
          want = stream_queue.pop_front();
          if (int'(acq_tap[l]) != want.tap || int'(acq_frame[l]) != want.frame
              || acq_d[l] != want.d) begin
            fail($sformatf(
                 "stream tap %0d frame %0d d %h, expected tap %0d frame %0d d %h",
                 acq_tap[l],
                 acq_frame[l],
                 acq_d[l],
                 want.tap,
                 want.frame,
                 want.d
                 ));
          end
          stream_count++;
        end
      end
      if (ref_taps.valid) begin
        if (record_queue.size() == 0) begin
          fail("unexpected reference record");
        end else begin
          mnr_ref_taps_t want;
          want = record_queue.pop_front();
          if (policy_of(int'(want.frame)).mode == ENGINE_IDLE) idle_records++;
          if (ref_taps != want) begin
            fail($sformatf(
                 "record frame %0d differs from the model's frame %0d", ref_taps.frame, want.frame
                 ));
          end
          record_count++;
        end
      end
    end
  end

  // Run one code length from reset
  task automatic run(scenario_t which, int new_length, int new_p_ref, int new_shift);
    length = new_length;
    taps   = 8 * length;
    p_ref  = new_p_ref;
    shift  = new_shift;
    build_schedule(which);
    $display("[engine] %s: L = %0d, P_REF = %0d, ACQ_SHIFT = %0d", which.name(), length, p_ref,
             shift);
    rst_n <= 1'b0;
    running = 1'b0;
    for (int k = 0; k < CODE_LEN_MAX; k++) begin
      int pick;
      pick = $urandom_range(0, 3);
      code[2*k+:2] = 2'(pick);
      code_value[k] = (pick == 1) ? 1 : (pick == 3) ? -1 : 0;
    end
    cfg = '0;
    cfg.code_len = CODE_LEN_WIDTH'(length);
    cfg.p_ref = TAP_WIDTH'(p_ref);
    cfg.acq_shift = 3'(shift);
    foreach (model_word[t]) model_word[t] = '0;
    shift_started = 1'b0;
    shift_bits = 0;
    frame_shift = 0;
    label_enable <= 1'b0;
    foreach (lane_of_tap[t]) lane_of_tap[t] = 0;
    foreach (forced_per_frame[f]) forced_per_frame[f] = 0;
    stream_queue.delete();
    record_queue.delete();
    record_frame = -1;
    expected_frame = 0;
    reading = 1'b0;
    abandoned = 1'b0;
    eager = 1'b0;
    abandon_after = -1;
    off_done = 1'b0;
    restart_seen = 1'b0;
    engine_frame = -1;
    off_tap = $urandom_range(taps / 4, taps / 2);
    gap_clocks = $urandom_range(1, 40);
    cycle = 0;
    bad_prefix[0] = 0;
    enabled = 1'b0;
    fresh = 1'b1;
    fresh_frame = 0;
    last_tap = 0;
    last_frame = 0;
    forced_in_frame = 0;
    forcing_frame = -1;
    since_slip = 0;
    event_clocks.delete();
    begin
      policy_t first;
      first = policy_of(0);
      ctl_mode <= first.mode;
      ctl_write <= first.write;
      ctl_block_start <= first.block_start;
      ctl_stream <= first.stream;
    end
    read_start <= 1'b0;
    lanes <= '0;
    label <= '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    running = 1'b1;
    while (last_frame < end_frame || !enabled) begin
      mnr_lanes_t lanes_next;
      mnr_label_bundle_t label_next;
      bit enable_next;
      if (cycle == 10) enabled = 1'b1;

      // Turn the receiver off for a while, then start a new reception
      if (off_frame >= 0 && !off_done && enabled && last_frame == off_frame && last_tap >= off_tap)
      begin
        $display("[engine] clock %0d: receiver off for %0d clocks", cycle, gap_clocks);
        enabled  = 1'b0;
        off_done = 1'b1;
        event_clocks.push_back(cycle);
        gap_left = gap_clocks;
      end else if (off_done && !enabled && gap_left > 0) begin
        gap_left--;
        if (gap_left == 0) begin
          $display("[engine] clock %0d: receiver on at frame %0d", cycle, restart_frame);
          enabled = 1'b1;
          fresh = 1'b1;
          fresh_frame = restart_frame;
          restart_request = 1'b1;
          stray_request = 1'b1;
        end
      end
      enable_next = fresh && enabled;
      make_clock(lanes_next, label_next);
      lanes <= lanes_next;
      label <= label_next;
      label_enable <= enable_next;
      @(posedge clk);
      if (enabled && last_frame % 10 == 0 && last_tap < 3 && !label_next.lane[0].repeat_tap) begin
        $display("[engine] input frame %0d at clock %0d", last_frame, cycle);
      end
    end
    enabled = 1'b0;
    lanes <= '0;
    label <= '0;
    repeat (2 * taps) @(posedge clk);
    running = 1'b0;
    foreach (forced_frame[f]) begin
      if (forced_frame[f] && forced_per_frame[f] != 3) begin
        fail($sformatf("frame %0d got %0d forced skips, expected 3", f, forced_per_frame[f]));
      end
    end
    if (stream_queue.size() != 0)
      fail($sformatf("%0d stream entries missing", stream_queue.size()));
    if (record_queue.size() != 0) fail($sformatf("%0d records missing", record_queue.size()));
    if (off_frame >= 0 && !off_done) fail("the receiver was never turned off");
  endtask

  // Watchdog
  initial begin
    repeat (MAX_CLOCKS) @(posedge clk);
    $display("TEST FAILED engine_accum: watchdog after %0d clocks", MAX_CLOCKS);
    $fatal(1);
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("[engine] seed %0d", seed);
    read_ready = 1'b0;

    run(SCENARIO_MAIN, 31, 0, 4);
    run(SCENARIO_MAIN, 127, $urandom_range(1, 1014), $urandom_range(0, 7));
    run(SCENARIO_MAIN, 45, 8 * 45 - 1, 0);
    run(SCENARIO_ABORT_SWITCH, 31, $urandom_range(0, 247), $urandom_range(0, 7));
    run(SCENARIO_ABORT_OFF, 127, $urandom_range(0, 1015), $urandom_range(0, 7));
    run(SCENARIO_ABORT_OFF, 64, 0, 2);
    run(SCENARIO_CUT, 45, 1, $urandom_range(0, 7));

    $display("[engine] %0d words read, %0d stream entries, %0d records, %0d forced skips",
             words_compared, stream_count, record_count, forced_count);
    $display(
        "[engine] %0d records from idle frames, %0d and %0d reference taps skipped in idle and estimator frames",
        idle_records, ref_skips_idle, ref_skips_estimate);
    $display("[engine] %0d of %0d reads abandoned, %0d quiet-port checks", aborts_done,
             aborts_expected, quiet_checks);
    if (errors != 0) begin
      $display("TEST FAILED engine_accum: %0d mismatches", errors);
      $fatal(1);
    end else if (!(lane_forced[0] && lane_forced[1] && lane_forced[2])) begin
      $display("TEST FAILED engine_accum: forced skips did not cover every lane");
      $fatal(1);
    end else if (reads_done != reads_expected) begin
      $display("TEST FAILED engine_accum: %0d reads completed, expected %0d", reads_done,
               reads_expected);
      $fatal(1);
    end else if (aborts_done != aborts_expected) begin
      $display("TEST FAILED engine_accum: %0d reads abandoned, expected %0d", aborts_done,
               aborts_expected);
      $fatal(1);
    end else if (idle_records == 0 || ref_skips_idle == 0 || ref_skips_estimate == 0) begin
      $display("TEST FAILED engine_accum: idle records or skipped reference taps not covered");
      $fatal(1);
    end
    $display("TEST PASSED engine_accum");
    $finish;
  end

endmodule
