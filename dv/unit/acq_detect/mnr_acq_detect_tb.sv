// Acquisition detector and CORDIC testbench

module mnr_acq_detect_tb;
  import mnr_pkg::*;

  localparam int WATCHDOG_CLOCKS = 3_000_000;
  localparam int ANGLE_RANDOM_CASES = 20000;
  localparam int FRAME_CASES = 80;
  localparam int SUM_WIDTH = ACQ_D_WIDTH + 1;
  localparam int ANGLE_TAG_WIDTH = 32;
  localparam int MAX_SLOTS = 3 * TAPS_MAX;
  localparam real TWO_PI = 6.283185307179586;
  localparam real ACCURACY_TURN = 1.0 / 4096.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;
  string failure = "";

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) begin
      $display("TEST FAILED acq_detect: watchdog after %0d clocks", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Detector under test
  mnr_cfg_t                                                             cfg;
  logic            [NUM_ANTENNAS-1:0][NUM_LANES-1:0]                    eng_acq_valid;
  logic            [NUM_ANTENNAS-1:0][NUM_LANES-1:0][    TAP_WIDTH-1:0] eng_acq_tap;
  logic            [NUM_ANTENNAS-1:0][NUM_LANES-1:0][2*ACQ_D_WIDTH-1:0] eng_acq_d;
  logic                                                                 ctl_acq_start;
  logic                                                                 ctl_acq_enable;
  logic                                                                 ctl_acq_accept;
  logic            [ FRAME_WIDTH-1:0]                                   ctl_acq_frame;
  logic                                                                 acq_ctl_done;
  mnr_acq_result_t                                                      acq_ctl_result;
  logic                                                                 acq_ctl_armed;
  logic                                                                 loop_load;
  logic            [            31:0]                                   loop_rate;
  logic                                                                 trk_acq_lock_lost;
  logic                                                                 trk_acq_carrier_load;
  logic            [            31:0]                                   trk_acq_carrier_rate;
  logic                                                                 acq_front_rate_load;
  logic            [            31:0]                                   acq_front_carrier_rate;
  logic            [            31:0]                                   acq_front_clock_rate;
  logic                                                                 acq_front_jump;
  logic            [   TAP_WIDTH-1:0]                                   acq_front_jump_offset;

  mnr_rx_acq u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .eng_acq_valid         (eng_acq_valid),
      .eng_acq_tap           (eng_acq_tap),
      .eng_acq_d             (eng_acq_d),
      .ctl_acq_start         (ctl_acq_start),
      .ctl_acq_enable        (ctl_acq_enable),
      .ctl_acq_accept        (ctl_acq_accept),
      .ctl_acq_frame         (ctl_acq_frame),
      .acq_ctl_done          (acq_ctl_done),
      .acq_ctl_result        (acq_ctl_result),
      .acq_ctl_armed         (acq_ctl_armed),
      .trk_acq_carrier_load  (trk_acq_carrier_load),
      .trk_acq_carrier_rate  (trk_acq_carrier_rate),
      .trk_acq_lock_lost     (trk_acq_lock_lost),
      .acq_front_rate_load   (acq_front_rate_load),
      .acq_front_carrier_rate(acq_front_carrier_rate),
      .acq_front_clock_rate  (acq_front_clock_rate),
      .acq_front_jump        (acq_front_jump),
      .acq_front_jump_offset (acq_front_jump_offset)
  );

  // Pass the detector's own loads on to the derotator bus, as the loops do
  assign trk_acq_carrier_load = loop_load || acq_front_rate_load;
  assign trk_acq_carrier_rate = loop_load ? loop_rate : acq_front_carrier_rate;

  // Stand-alone CORDIC for the angle sweep
  logic                              sweep_valid;
  logic signed [      SUM_WIDTH-1:0] sweep_i;
  logic signed [      SUM_WIDTH-1:0] sweep_q;
  logic        [ANGLE_TAG_WIDTH-1:0] sweep_tag;
  logic                              sweep_out_valid;
  logic        [               15:0] sweep_angle;
  logic        [ANGLE_TAG_WIDTH-1:0] sweep_out_tag;

  logic                              sweep_busy;

  mnr_cordic #(
      .IN_WIDTH (SUM_WIDTH),
      .TAG_WIDTH(ANGLE_TAG_WIDTH),
      .LATENCY  (20)
  ) u_cordic (
      .clk                (clk),
      .rst_n              (rst_n),
      .client_cordic_flush(1'b0),
      .client_cordic_valid(sweep_valid),
      .client_cordic_i    (sweep_i),
      .client_cordic_q    (sweep_q),
      .client_cordic_tag  (sweep_tag),
      .cordic_client_busy (sweep_busy),
      .cordic_client_valid(sweep_out_valid),
      .cordic_client_angle(sweep_angle),
      .cordic_client_tag  (sweep_out_tag)
  );

  // Reference CORDIC, written from the unit document
  longint atan_table[16];

  function automatic void init_atan();
    for (int k = 0; k < 16; k++) begin
      atan_table[k] = longint'($floor(($atan(2.0 ** (-k)) / TWO_PI) * 1048576.0 + 0.5));
    end
  endfunction

  function automatic longint abs64(longint value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int unsigned model_angle(longint in_i, longint in_q);
    longint magnitude_or;
    int shift;
    longint x, y, x_shifted, y_shifted, phase;
    if (in_i == 0 && in_q == 0) return 0;
    magnitude_or = abs64(in_i) | abs64(in_q);
    shift = 0;
    while ((magnitude_or << shift) < (64'sd1 << (SUM_WIDTH - 1))) shift++;
    x = in_i * (64'sd1 << shift);
    y = in_q * (64'sd1 << shift);
    phase = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      phase = 64'sd1 << 19;
    end
    for (int k = 0; k < 16; k++) begin
      x_shifted = x >>> k;
      y_shifted = y >>> k;
      if (y >= 0) begin
        x = x + y_shifted;
        y = y - x_shifted;
        phase = phase + atan_table[k];
      end else begin
        x = x - y_shifted;
        y = y + x_shifted;
        phase = phase - atan_table[k];
      end
    end
    phase = phase & 64'hFFFFF;
    return 32'(((phase + 8) >> 4) & 64'hFFFF);
  endfunction

  function automatic real angle_error_turn(longint in_i, longint in_q, int unsigned angle);
    real truth, measured, difference;
    truth = $atan2(real'(in_q), real'(in_i)) / TWO_PI;
    measured = real'(angle) / 65536.0;
    difference = measured - truth;
    difference = difference - $floor(difference + 0.5);
    return difference < 0 ? -difference : difference;
  endfunction

  // Angle sweep over the whole circle
  longint sweep_case_i[$];
  longint sweep_case_q[$];
  int sweep_received = 0;
  real sweep_worst = 0.0;

  function automatic longint random_component(int magnitude_bits);
    longint value;
    value = longint'($urandom) & ((64'sd1 << magnitude_bits) - 1);
    return ($urandom_range(0, 1) == 1) ? -value : value;
  endfunction

  task automatic add_sweep_case(longint in_i, longint in_q);
    sweep_case_i.push_back(in_i);
    sweep_case_q.push_back(in_q);
  endtask

  always @(posedge clk) begin
    longint in_i;
    longint in_q;
    int unsigned expected;
    real error_turn;
    if (rst_n && sweep_out_valid) begin
      in_i = sweep_case_i[sweep_out_tag];
      in_q = sweep_case_q[sweep_out_tag];
      expected = model_angle(in_i, in_q);
      if (sweep_angle != 16'(expected)) begin
        errors++;
        if (errors < 10) begin
          $display("[acq_detect] angle mismatch for (%0d, %0d): got %0d, model %0d", in_i, in_q,
                   sweep_angle, expected);
        end
        failure = "CORDIC differs from the documented rule";
      end
      if (in_i != 0 || in_q != 0) begin
        error_turn = angle_error_turn(in_i, in_q, sweep_angle);
        if (error_turn > sweep_worst) sweep_worst = error_turn;
        if (error_turn > ACCURACY_TURN) begin
          errors++;
          $display("[acq_detect] angle of (%0d, %0d) is %0d, off by %f turn", in_i, in_q,
                   sweep_angle, error_turn);
          failure = "CORDIC outside 2^-12 turn";
        end
      end
      sweep_received++;
    end
  end

  task automatic run_angle_sweep();
    longint full_scale = (64'sd1 << (SUM_WIDTH - 1));
    $display("[acq_detect] angle sweep: corners, a ring and %0d random vectors",
             ANGLE_RANDOM_CASES);
    add_sweep_case(0, 0);
    add_sweep_case(1, 0);
    add_sweep_case(0, 1);
    add_sweep_case(-1, 0);
    add_sweep_case(0, -1);
    add_sweep_case(1, 1);
    add_sweep_case(-1, -1);
    add_sweep_case(-full_scale, 0);
    add_sweep_case(0, -full_scale);
    add_sweep_case(-full_scale, -full_scale);
    add_sweep_case(full_scale - 1, full_scale - 1);
    add_sweep_case(-full_scale, full_scale - 1);
    add_sweep_case(full_scale - 1, -full_scale);
    add_sweep_case(-full_scale, 1);
    add_sweep_case(-full_scale, -1);
    add_sweep_case(-3, 1);
    add_sweep_case(-3, -1);
    for (int step = 0; step < 4096; step++) begin
      real theta = TWO_PI * real'(step) / 4096.0;
      real radius = (step % 3 == 0) ? 8000000.0 : ((step % 3 == 1) ? 3000.0 : 40.0);
      add_sweep_case(longint'($rtoi(radius * $cos(theta))), longint'($rtoi(radius * $sin(theta))));
    end
    for (int index = 0; index < ANGLE_RANDOM_CASES; index++) begin
      int bits = $urandom_range(1, SUM_WIDTH - 1);
      add_sweep_case(random_component(bits), random_component(bits));
    end

    // Present one vector at a time, because the CORDIC reuses one stage
    for (int index = 0; index < sweep_case_i.size(); index++) begin
      @(negedge clk);
      sweep_valid = 1'b1;
      sweep_i = SUM_WIDTH'(sweep_case_i[index]);
      sweep_q = SUM_WIDTH'(sweep_case_q[index]);
      sweep_tag = ANGLE_TAG_WIDTH'(index);
      @(negedge clk);
      sweep_valid = 1'b0;
      while (sweep_busy) @(negedge clk);
    end
    repeat (40) @(negedge clk);
    if (sweep_received != sweep_case_i.size()) begin
      errors++;
      failure = "CORDIC lost results";
    end
    $display("[acq_detect] angle sweep: %0d vectors, worst error %f of 2^-12 turn", sweep_received,
             sweep_worst / ACCURACY_TURN);
  endtask

  // Detector model
  typedef struct {
    longint d_i[NUM_ANTENNAS];
    longint d_q[NUM_ANTENNAS];
  } tap_word_t;

  function automatic longint magnitude_model(longint sum_i, longint sum_q);
    longint a = abs64(sum_i);
    longint b = abs64(sum_q);
    return (a >= b) ? a + (b >> 1) : b + (a >> 1);
  endfunction

  longint recip_model[int];

  function automatic void init_recip();
    for (int code_len = CODE_LEN_MIN; code_len <= CODE_LEN_MAX; code_len++) begin
      recip_model[code_len] = longint'($floor(16777216.0 / real'(8 * code_len) + 0.5));
    end
  endfunction

  // One streamed frame
  int slot_tap[MAX_SLOTS];
  bit slot_valid[MAX_SLOTS];
  int slot_count;
  tap_word_t words[TAPS_MAX];
  bit tap_streamed[TAPS_MAX];

  int frames_checked = 0;
  int detections_seen = 0;
  int rate_loads_seen = 0;
  int rate_wraps_seen = 0;
  int receive_starts = 0;
  longint model_rate_in_use = 0;
  bit model_loaded = 0;

  // Arming decision kept for the confirming one
  typedef struct {
    longint magnitude;
    longint tap;
    int unsigned angle;
    longint rate;
    longint clock_rate;
    longint jump;
    bit rate_wrapped;
    longint sum_i;
    longint sum_q;
  } decision_values_t;

  bit model_armed = 0;
  decision_values_t model_armed_values;
  int arms_seen = 0;
  int joint_cases = 0;
  int joint_before = 0;
  int far_joint_cases = 0;
  int far_joint_before = 0;
  int fallback_loads = 0;
  int directed_arms = 0;
  int refusals_seen = 0;
  int refusals_ended = 0;
  int directed_refusals = 0;
  int directed_loads = 0;

  localparam int GridTaps = 8;
  localparam int NoOffset = 1 << 20;

  // Content of the refused taps: as drawn, strong with weak taps between them as data would give,
  // or weak with strong taps between them
  typedef enum int {
    GridDrawn,
    GridDense,
    GridEmpty
  } grid_mode_t;

  // Grid sums of the last decision, for the directed checks
  longint last_total = 0;
  longint last_grid_total = 0;
  bit last_grid_empty = 0;
  bit last_refused = 0;
  bit last_armed = 0;
  bit last_load = 0;
  localparam int ReacquireOffsets[10] = '{0, 1, -1, 8, -8, 16, 25, 2, -2, 4};

  function automatic longint wrap32(longint value);
    return longint'(signed'(32'(value)));
  endfunction

  // Start a receive, which makes CARRIER_RATE the rate in use
  task automatic start_receive(longint carrier_rate);
    @(negedge clk);
    cfg.carrier_rate = 32'(carrier_rate);
    ctl_acq_start = 1'b1;
    @(negedge clk);
    ctl_acq_start = 1'b0;
    model_rate_in_use = wrap32(carrier_rate);
    model_loaded = 0;
    model_armed = 0;
    receive_starts++;
  endtask
  // Load a carrier loop rate between two decisions
  task automatic load_loop_rate(longint rate);
    @(negedge clk);
    loop_rate = 32'(rate);
    loop_load = 1'b1;
    @(negedge clk);
    loop_load = 1'b0;
    model_rate_in_use = wrap32(rate);
  endtask

  int ties_seen = 0;
  int skips_at_end = 0;

  task automatic build_slots(int taps, int lead_slots, bit skip_last, bit no_slips = 1'b0);
    int tap = 0;
    int lane;
    slot_count = 0;
    for (int index = 0; index < lead_slots; index++) begin
      slot_valid[slot_count] = 1'b0;
      slot_tap[slot_count]   = taps - 1 - lead_slots + index;
      slot_count++;
    end
    for (int index = 0; index < taps; index++) tap_streamed[index] = 1'b0;
    while (tap < taps) begin
      lane = slot_count % NUM_LANES;
      if (lane == 0 && skip_last && tap == taps - 1) begin
        tap++;
        continue;
      end
      if (lane == 0 && tap > 0 && !no_slips && $urandom_range(0, 99) < 3) begin
        // Repeat slot, ignored by the engine
        slot_valid[slot_count] = 1'b0;
        slot_tap[slot_count]   = tap - 1;
        slot_count++;
        continue;
      end
      if (lane == 0 && tap > 0 && tap < taps - 1 && !no_slips && $urandom_range(0, 99) < 3) begin
        tap++;
      end
      slot_valid[slot_count] = 1'b1;
      slot_tap[slot_count] = tap;
      tap_streamed[tap] = 1'b1;
      slot_count++;
      tap++;
    end
  endtask

  task automatic drive_slots();
    for (int base = 0; base < slot_count; base += NUM_LANES) begin
      @(negedge clk);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int index = base + lane;
        bit valid = (index < slot_count) && slot_valid[index];
        int tap = (index < slot_count) ? slot_tap[index] : 0;
        for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
          eng_acq_valid[antenna][lane] = valid;
          eng_acq_tap[antenna][lane]   = TAP_WIDTH'(tap);
          if (valid) begin
            eng_acq_d[antenna][lane] = {
              ACQ_D_WIDTH'(words[tap].d_i[antenna]), ACQ_D_WIDTH'(words[tap].d_q[antenna])
            };
          end else begin
            eng_acq_d[antenna][lane] = {$urandom, $urandom};
          end
        end
      end
    end
    @(negedge clk);
    eng_acq_valid = '0;
  endtask

  // Refused taps lie within one tap of the grid through P_REF
  function automatic bit grid_tap_model(int tap, int p_ref);
    int offset = ((tap - p_ref) % GridTaps + GridTaps) % GridTaps;
    return offset == 0 || offset == 1 || offset == GridTaps - 1;
  endfunction

  // Put half the peak on every strong tap and a sixteenth of its own value on every weak one
  function automatic void shape_grid(int taps, int p_ref, int peak_tap, bit dense);
    for (int tap = 0; tap < taps; tap++) begin
      if (tap == peak_tap) continue;
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        if (grid_tap_model(tap, p_ref) == dense) begin
          words[tap].d_i[antenna] = words[peak_tap].d_i[antenna] >>> 1;
          words[tap].d_q[antenna] = words[peak_tap].d_q[antenna] >>> 1;
        end else begin
          words[tap].d_i[antenna] = words[tap].d_i[antenna] >>> 4;
          words[tap].d_q[antenna] = words[tap].d_q[antenna] >>> 4;
        end
      end
    end
  endfunction

  // A forced offset puts P_REF that many taps after the peak and makes the frame detect
  // A forced miss raises the threshold above the peak, and same_words streams the last frame again.
  // given_words streams the words that the caller wrote, at the code length in cfg.
  task automatic run_frame(int frame_index, int forced_offset = NoOffset, bit force_miss = 0,
                           bit same_words = 0, int move_peak = 0, int armed_divisor = 1,
                           grid_mode_t grid_mode = GridDrawn, bit given_words = 0);
    int code_len;
    int taps;
    int magnitude_bits;
    int peak_count;
    bit skip_last;
    longint best, best_tap, total, magnitude, sum_i, sum_q, peak_i, peak_q;
    longint grid_total;
    bit grid_empty;
    bit was_loaded;
    longint left, right;
    bit expect_detect;
    bit expect_accept;
    bit expect_own;
    bit expect_load;
    bit was_armed;
    bit joint;
    bit far_joint;
    longint distance;
    longint armed_i, armed_q;
    decision_values_t own;
    decision_values_t expected;
    bit near;
    bit rate_wrapped;
    int unsigned expected_angle;
    longint expected_rate, expected_clock_rate, expected_jump;
    int mode;
    int timeout;

    // Pick the frame shape
    case (frame_index % 4)
      0: code_len = CODE_LEN_MIN;
      1: code_len = CODE_LEN_MAX;
      default: code_len = $urandom_range(CODE_LEN_MIN, CODE_LEN_MAX);
    endcase

    // Keep the code length of an armed detection, as a receive does
    if (model_armed || same_words || given_words) code_len = int'(cfg.code_len);
    taps = 8 * code_len;
    magnitude_bits = (frame_index % 5 == 0) ? ACQ_D_WIDTH - 1 : $urandom_range(4, 18);
    skip_last = (frame_index % 7 == 3) && !given_words;
    if (skip_last) skips_at_end++;

    // Conjugate the last frame, which keeps its peak tap and mirrors its angle
    if (same_words) begin
      for (int tap = 0; tap < taps; tap++) begin
        for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
          words[tap].d_q[antenna] = -words[tap].d_q[antenna];
        end
      end
      peak_count = 0;
    end

    // Move the peak off the armed tap and weaken what stays there
    if (move_peak != 0) begin
      int from = int'(model_armed_values.tap);
      int to = (from + move_peak) % taps;
      words[to] = words[from];
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        words[from].d_i[antenna] = words[from].d_i[antenna] / armed_divisor;
        words[from].d_q[antenna] = words[from].d_q[antenna] / armed_divisor;
      end
    end

    // Fill noise and plant peaks, sometimes two of equal size
    for (int tap = 0; tap < taps && !same_words && !given_words; tap++) begin
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        words[tap].d_i[antenna] = random_component(magnitude_bits);
        words[tap].d_q[antenna] = random_component(magnitude_bits);
      end
    end
    if (given_words) peak_count = 0;
    else if (!same_words) peak_count = $urandom_range(0, 2);
    for (int peak = 0; peak < peak_count; peak++) begin
      int tap = $urandom_range(0, taps - 2);
      longint peak_size = (64'sd1 << (ACQ_D_WIDTH - 2)) - 1 - longint'($urandom_range(0, 1000));
      words[tap].d_i[0] = peak_size;
      words[tap].d_q[0] = -peak_size / 3;
      words[tap].d_i[1] = peak_size / 2;
      words[tap].d_q[1] = peak_size / 5;
      if (peak == 1) begin
        int other = $urandom_range(0, taps - 2);
        words[other] = words[tap];
      end
    end

    build_slots(taps, $urandom_range(0, 2), skip_last && !same_words, same_words || given_words);

    // Model of the detector
    best = -1;
    best_tap = 0;
    peak_i = 0;
    peak_q = 0;
    for (int tap = 0; tap < taps; tap++) begin
      if (!tap_streamed[tap]) continue;
      sum_i = words[tap].d_i[0] + words[tap].d_i[1];
      sum_q = words[tap].d_q[0] + words[tap].d_q[1];
      magnitude = magnitude_model(sum_i, sum_q);
      if (magnitude == best && !given_words) ties_seen++;
      if (magnitude > best) begin
        best = magnitude;
        best_tap = tap;
        peak_i = sum_i;
        peak_q = sum_q;
      end
    end

    // Place P_REF, then shape the grid around it
    cfg.p_ref = TAP_WIDTH'($urandom_range(0, taps - 1));
    if (forced_offset != NoOffset) begin
      cfg.p_ref = TAP_WIDTH'((best_tap + forced_offset + taps) % taps);
    end
    if (grid_mode != GridDrawn) begin
      shape_grid(taps, int'(cfg.p_ref), int'(best_tap), grid_mode == GridDense);
    end

    // Sum Z and Z_R over the streamed taps
    total = 0;
    grid_total = 0;
    for (int tap = 0; tap < taps; tap++) begin
      if (!tap_streamed[tap]) continue;
      sum_i = words[tap].d_i[0] + words[tap].d_i[1];
      sum_q = words[tap].d_q[0] + words[tap].d_q[1];
      magnitude = magnitude_model(sum_i, sum_q);
      total += magnitude;
      if (grid_tap_model(tap, int'(cfg.p_ref))) grid_total += magnitude;
      if (magnitude > best || (magnitude == best && tap < best_tap)) begin
        errors++;
        failure = "tb shaped the grid over the peak";
      end
    end
    grid_empty = 2 * grid_total < total;

    // Configure thresholds around the CFAR boundary
    cfg.code_len = CODE_LEN_WIDTH'(code_len);
    cfg.cfar_enable = (frame_index % 6 != 5);
    mode = $urandom_range(0, 3);
    left = 128 * longint'(code_len) * best;
    if (total == 0) begin
      cfg.acq_alpha = 16'($urandom);
    end else if (mode == 0) begin
      cfg.acq_alpha = 16'((left / total > 65535) ? 65535 : left / total);
    end else if (mode == 1) begin
      cfg.acq_alpha = 16'((left / total + 1 > 65535) ? 65535 : left / total + 1);
    end else begin
      cfg.acq_alpha = 16'($urandom_range(0, 65535));
    end
    cfg.acq_threshold = (frame_index % 9 == 4) ? 25'(best + 1) : 25'($urandom_range(0, 4096));
    cfg.clock_ratio = 16'($urandom);
    expect_accept = (frame_index % 8 != 7);
    if (forced_offset != NoOffset) begin
      cfg.acq_threshold = '0;
      cfg.cfar_enable = 1'b0;
      expect_accept = 1'b1;
    end
    if (force_miss) begin
      cfg.acq_threshold = 25'(best + 1);
      cfg.cfar_enable = 1'b0;
    end
    ctl_acq_accept = expect_accept;
    ctl_acq_frame = FRAME_WIDTH'(frame_index);

    right = longint'(cfg.acq_alpha) * total;
    expect_detect = (best >= longint'(cfg.acq_threshold)) && (!cfg.cfar_enable || left >= right);
    // Take the angle of the mean with an armed peak within one tap
    distance = (best_tap - model_armed_values.tap + taps) % taps;
    joint = model_armed && (distance <= 1 || distance == taps - 1);
    if (joint) joint_cases++;

    // Two to four taps off, read this frame at the armed tap and join it when it holds a quarter of
    // the peak
    armed_i = 0;
    armed_q = 0;
    if (model_armed && tap_streamed[model_armed_values.tap]) begin
      armed_i = words[model_armed_values.tap].d_i[0] + words[model_armed_values.tap].d_i[1];
      armed_q = words[model_armed_values.tap].d_q[0] + words[model_armed_values.tap].d_q[1];
    end
    far_joint = model_armed && !joint && (distance <= 4 || distance >= taps - 4) &&
        4 * magnitude_model(armed_i, armed_q) >= best;
    if (far_joint) far_joint_cases++;
    if (joint)
      expected_angle = model_angle((peak_i + model_armed_values.sum_i) >>> 1,
                                   (peak_q + model_armed_values.sum_q) >>> 1);
    else if (far_joint)
      expected_angle = model_angle((armed_i + model_armed_values.sum_i) >>> 1,
                                   (armed_q + model_armed_values.sum_q) >>> 1);
    else expected_angle = model_angle(peak_i, peak_q);
    expected_rate = model_rate_in_use +
        ((longint'(signed'(16'(expected_angle))) * recip_model[code_len]) >>> 8);
    rate_wrapped = expected_rate != wrap32(expected_rate);
    expected_rate = wrap32(expected_rate);
    expected_clock_rate = (expected_rate * longint'(cfg.clock_ratio)) >>> 16;
    expected_jump = (longint'(cfg.p_ref) - best_tap + taps) % taps;

    // A later detection on the pulse grid through P_REF is the frame already acquired, until a
    // decision finds less than half of Z on the refused taps
    near = expected_jump % GridTaps <= 1 || expected_jump % GridTaps == GridTaps - 1;
    expect_own = expect_detect && expect_accept && !(model_loaded && near && !grid_empty);
    was_loaded = model_loaded;
    last_total = total;
    last_grid_total = grid_total;
    last_grid_empty = grid_empty;
    last_refused = expect_detect && expect_accept && model_loaded && near && !grid_empty;

    // Arm on an own detection, load on the next decision
    own.magnitude = best;
    own.tap = best_tap;
    own.angle = expected_angle;
    own.rate = expected_rate;
    own.clock_rate = expected_clock_rate;
    own.jump = expected_jump;
    own.rate_wrapped = rate_wrapped;
    own.sum_i = peak_i;
    own.sum_q = peak_q;
    was_armed = model_armed;
    expect_load = model_armed;
    expected = (!model_armed || expect_own) ? own : model_armed_values;
    if (!model_armed && expect_own) model_armed_values = own;
    model_armed = !model_armed && expect_own;

    repeat (4) @(negedge clk);
    fork
      drive_slots();
      begin
        timeout = 0;
        while (!acq_ctl_done && timeout < 20000) begin
          @(posedge clk);
          #0.1;
          timeout++;
        end
      end
    join

    // Compare the decision
    if (!acq_ctl_done) begin
      errors++;
      failure = "no decision after a streamed frame";
      $display("[acq_detect] frame %0d: no decision", frame_index);
      return;
    end
    if (acq_ctl_result.detect !== expect_load || acq_front_rate_load !== expect_load ||
        acq_front_jump !== expect_load) begin
      errors++;
      failure = "detect differs from the model";
      $display(
          "[acq_detect] frame %0d: detect %0b load %0b, model %0b (M %0d Z %0d alpha %0d jump %0d)",
          frame_index, acq_ctl_result.detect, acq_front_rate_load, expect_load, best, total,
          cfg.acq_alpha, expected_jump);
    end
    if (acq_ctl_result.peak_magnitude != 25'(expected.magnitude) ||
        acq_ctl_result.peak_tap != TAP_WIDTH'(expected.tap) ||
        acq_ctl_result.frame != FRAME_WIDTH'(frame_index)) begin
      errors++;
      failure = "peak differs from the model";
      $display("[acq_detect] frame %0d: peak %0d at %0d, model %0d at %0d", frame_index,
               acq_ctl_result.peak_magnitude, acq_ctl_result.peak_tap, expected.magnitude,
               expected.tap);
    end
    if (acq_ctl_result.angle != 16'(expected.angle) ||
        acq_front_carrier_rate != 32'(expected.rate) ||
        acq_front_clock_rate != 32'(expected.clock_rate) ||
        acq_front_jump_offset != TAP_WIDTH'(expected.jump)) begin
      errors++;
      failure = "angle, rates or jump differ from the model";
      $display(
          "[acq_detect] frame %0d: angle %0d rate %0d clock %0d jump %0d, model %0d %0d %0d %0d",
          frame_index, acq_ctl_result.angle, $signed(acq_front_carrier_rate),
          $signed(acq_front_clock_rate), acq_front_jump_offset, expected.angle, expected.rate,
          expected.clock_rate, expected.jump);
    end
    last_armed = acq_ctl_armed;
    last_load = acq_front_rate_load;
    if (acq_ctl_armed !== model_armed) begin
      errors++;
      failure = "armed state differs from the model";
      $display("[acq_detect] frame %0d: armed %0b, model %0b", frame_index, acq_ctl_armed,
               model_armed);
    end
    if (expect_detect) detections_seen++;
    if (expect_detect && expect_accept && !expect_own) refusals_seen++;
    if (model_armed) arms_seen++;
    if (expect_load && !expect_own) fallback_loads++;
    if (forced_offset != NoOffset) begin
      if (expect_load) directed_loads++;
      else if (model_armed) directed_arms++;
      else if (expect_detect) directed_refusals++;
    end
    if (expect_load) begin
      model_loaded = 1;
      model_rate_in_use = expected.rate;
      rate_loads_seen++;
      if (expected.rate_wrapped) rate_wraps_seen++;
    end else if (grid_empty) begin
      model_loaded = 0;
      if (was_loaded) refusals_ended++;
    end
    if (was_armed && !expect_load) begin
      errors++;
      failure = "tb model lost an armed decision";
    end
    frames_checked++;
    @(negedge clk);
    if (acq_ctl_done) begin
      errors++;
      failure = "decision repeated";
    end
  endtask

  // Directed refusal frames, each checked against the outcome that the rule gives
  localparam int DontCare = -1;
  localparam int BoundaryTap = 100;
  localparam int BoundaryPeak = 1000;

  int grid_frames = 0;

  task automatic check_grid_case(string name, int want_empty, bit want_armed, bit want_load);
    grid_frames++;
    $display("[acq_detect] %s: Z %0d, Z_R %0d, armed %0b, loaded %0b", name, last_total,
             last_grid_total, last_armed, last_load);
    if ((want_empty != DontCare && last_grid_empty != 1'(want_empty)) ||
        last_armed !== want_armed || last_load !== want_load) begin
      errors++;
      failure = $sformatf("refusal of the acquired grid: %s", name);
      $display("[acq_detect] %s: rule gives empty %0d, armed %0b, loaded %0b", name, want_empty,
               want_armed, want_load);
    end
  endtask

  task automatic grid_case(string name, int frame_index, int offset, grid_mode_t mode,
                           bit force_miss, int want_empty, bit want_armed, bit want_load);
    run_frame(frame_index, offset, force_miss, 1'b0, 0, 1, mode);
    check_grid_case(name, want_empty, want_armed, want_load);
  endtask

  // Zero every tap of both antennas
  function automatic void clear_words();
    for (int tap = 0; tap < TAPS_MAX; tap++) begin
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        words[tap].d_i[antenna] = 0;
        words[tap].d_q[antenna] = 0;
      end
    end
  endfunction

  // Peak P on the grid through P_REF and two taps off it that hold P + extra together
  task automatic boundary_case(string name, int frame_index, int extra, int want_empty,
                               bit want_armed);
    cfg.code_len = CODE_LEN_WIDTH'(CODE_LEN_MIN);
    clear_words();
    words[BoundaryTap].d_i[0] = BoundaryPeak;
    words[BoundaryTap+2].d_i[0] = BoundaryPeak / 2;
    words[BoundaryTap+3].d_i[0] = BoundaryPeak / 2 + extra;
    run_frame(frame_index, 0, 1'b0, 1'b0, 0, 1, GridDrawn, 1'b1);
    check_grid_case(name, want_empty, want_armed, 1'b0);
  endtask

  // Stream every tap zero, so Z = 0 and the peak is tap 0 with P_REF on it
  task automatic zero_case(string name, int frame_index);
    cfg.code_len = CODE_LEN_WIDTH'(CODE_LEN_MIN);
    clear_words();
    run_frame(frame_index, 0, 1'b0, 1'b0, 0, 1, GridDrawn, 1'b1);
    check_grid_case(name, 0, 1'b0, 1'b0);
  endtask

  task automatic lose_lock();
    @(negedge clk);
    trk_acq_lock_lost = 1'b1;
    @(negedge clk);
    trk_acq_lock_lost = 1'b0;
    model_loaded = 0;
  endtask

  // Preamble entering a block in its last frames
  localparam int LateCodeLength = CODE_LEN_MIN;
  localparam int LateTaps = SAMPLES_PER_ELEMENT * LateCodeLength;
  localparam int LateBlock = 8;
  localparam int LateFrames = 2 * LateBlock + 3;
  localparam int LateShift = 2;
  localparam int LateAmplitude = 100;
  localparam int LateNoise = 5;
  localparam int LatePeakReference = 64;
  localparam real LateTurnPerSymbol = 0.05;
  localparam real LateAngleLimitTurn = 0.01;

  int late_code[LateCodeLength];
  longint late_v_i[LateFrames][NUM_ANTENNAS][LateTaps];
  longint late_v_q[LateFrames][NUM_ANTENNAS][LateTaps];
  longint late_d_i[NUM_ANTENNAS][LateTaps];
  longint late_d_q[NUM_ANTENNAS][LateTaps];
  int late_seed = 75;
  int late_wrong_arms = 0;
  int late_cases = 0;

  // Fill the code with a maximal-length sequence, whose periodic sidelobes are -1
  function automatic void init_late_code();
    logic [4:0] state = 5'b00001;
    for (int k = 0; k < LateCodeLength; k++) begin
      late_code[k] = state[0] ? 1 : -1;
      state = {state[0] ^ state[3], state[4:1]};
    end
  endfunction

  // Quantize y as the engine does, with one extra shift for both parts
  function automatic void late_quantize(longint y_i, longint y_q, output longint v_i,
                                        output longint v_q);
    v_i = (y_i + (64'sd1 << (LateShift - 1))) >>> LateShift;
    v_q = (y_q + (64'sd1 << (LateShift - 1))) >>> LateShift;
    while (v_i > 255 || v_i < -256 || v_q > 255 || v_q < -256) begin
      v_i = v_i >>> 1;
      v_q = v_q >>> 1;
    end
    if (v_i < -255) v_i = -255;
    if (v_q < -255) v_q = -255;
  endfunction

  // Correlate a noisy preamble that starts at sample first_sample and keep v of every frame
  task automatic make_late_frames(longint first_sample);
    longint samples = longint'(LateFrames + 1) * LateTaps;
    longint x_i[];
    longint x_q[];
    x_i = new[samples];
    x_q = new[samples];
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      for (longint n = 0; n < samples; n++) begin
        x_i[n] = longint'($dist_normal(late_seed, 0, LateNoise));
        x_q[n] = longint'($dist_normal(late_seed, 0, LateNoise));
        if (n >= first_sample && (n - first_sample) % SAMPLES_PER_ELEMENT == 0) begin
          int element = int'(((n - first_sample) / SAMPLES_PER_ELEMENT) % LateCodeLength);
          real phase = TWO_PI * (0.3 * antenna + LateTurnPerSymbol * real'(n) / real'(LateTaps));
          x_i[n] += longint'($rtoi(real'(LateAmplitude * late_code[element]) * $cos(phase)));
          x_q[n] += longint'($rtoi(real'(LateAmplitude * late_code[element]) * $sin(phase)));
        end
      end
      for (int frame = 0; frame < LateFrames; frame++) begin
        for (int tap = 0; tap < LateTaps; tap++) begin
          longint sum_i = 0;
          longint sum_q = 0;
          longint start = longint'(frame) * LateTaps + tap;
          for (int k = 0; k < LateCodeLength; k++) begin
            sum_i += late_code[k] * x_i[start+SAMPLES_PER_ELEMENT*k];
            sum_q += late_code[k] * x_q[start+SAMPLES_PER_ELEMENT*k];
          end
          late_quantize(sum_i, sum_q, late_v_i[frame][antenna][tap],
                        late_v_q[frame][antenna][tap]);
        end
      end
    end
  endtask

  // Accumulate one frame of D as the engine does, frame 0 being store-only
  function automatic void late_accumulate(int frame, bit block_start);
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      for (int tap = 0; tap < LateTaps; tap++) begin
        longint v_i = late_v_i[frame][antenna][tap];
        longint v_q = late_v_q[frame][antenna][tap];
        longint p_i = late_v_i[frame-1][antenna][tap];
        longint p_q = late_v_q[frame-1][antenna][tap];
        if (block_start) begin
          late_d_i[antenna][tap] = 0;
          late_d_q[antenna][tap] = 0;
        end
        late_d_i[antenna][tap] += v_i * p_i + v_q * p_q;
        late_d_q[antenna][tap] += v_q * p_i - v_i * p_q;
      end
    end
  endfunction

  // Run blocks of the late preamble until a load, streaming phase 2 while armed
  task automatic run_late_preamble(int first_full_frame, int peak_tap);
    int phase = 0;
    int arm_tap = -1;
    bit loaded = 0;
    longint expected_jump = (LatePeakReference - peak_tap + LateTaps) % LateTaps;
    real angle_turn;
    real angle_error;

    make_late_frames(longint'(first_full_frame) * LateTaps + peak_tap);
    cfg.code_len = CODE_LEN_WIDTH'(LateCodeLength);
    cfg.acq_threshold = 25'd2000;
    cfg.acq_alpha = 16'd128;
    cfg.cfar_enable = 1'b1;
    cfg.p_ref = TAP_WIDTH'(LatePeakReference);
    ctl_acq_accept = 1'b1;
    start_receive(0);

    for (int frame = 1; frame < LateFrames && !loaded; frame++) begin
      phase = (phase == LateBlock) ? 1 : phase + 1;
      late_accumulate(frame, phase == 1);
      if (phase != LateBlock && !(acq_ctl_armed && phase == 2)) continue;

      // Stream the frame and wait for its decision
      for (int tap = 0; tap < LateTaps; tap++) begin
        for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
          words[tap].d_i[antenna] = late_d_i[antenna][tap];
          words[tap].d_q[antenna] = late_d_q[antenna][tap];
        end
      end
      build_slots(LateTaps, 0, 1'b0, 1'b1);
      ctl_acq_frame = FRAME_WIDTH'(frame);
      repeat (4) @(negedge clk);
      fork
        drive_slots();
        begin
          int timeout = 0;
          while (!acq_ctl_done && timeout < 20000) begin
            @(posedge clk);
            #0.1;
            timeout++;
          end
        end
      join
      if (acq_ctl_armed) arm_tap = int'(acq_ctl_result.peak_tap);
      loaded = acq_front_rate_load;
      @(negedge clk);
    end

    // Check the load against the channel
    late_cases++;
    if (arm_tap >= 0 && arm_tap != peak_tap) late_wrong_arms++;
    angle_turn = real'(signed'(acq_ctl_result.angle)) / 65536.0;
    angle_error = angle_turn - LateTurnPerSymbol;
    if (angle_error < 0.0) angle_error = -angle_error;
    $display("[acq_detect] late preamble, first whole frame %0d, peak tap %0d: armed at tap %0d, loaded tap %0d jump %0d angle %f turn",
             first_full_frame, peak_tap, arm_tap, acq_ctl_result.peak_tap, acq_front_jump_offset,
             angle_turn);
    if (!loaded || acq_front_jump_offset != TAP_WIDTH'(expected_jump) ||
        angle_error > LateAngleLimitTurn) begin
      errors++;
      failure = "a preamble entering late in a block loaded the wrong tap or angle";
      $display("[acq_detect] late preamble: loaded %0b jump %0d, channel gives jump %0d and %f turn",
               loaded, acq_front_jump_offset, expected_jump, LateTurnPerSymbol);
    end
  endtask

  // Count decisions, each frame must give exactly one
  int decisions = 0;
  int decisions_before_late = 0;
  int late_decisions = 0;
  always @(posedge clk) begin
    if (rst_n && acq_ctl_done) begin
      decisions++;
    end
  end

  initial begin
    init_atan();
    init_recip();
    cfg = '0;
    cfg.code_len = 7'd127;
    cfg.acq_threshold = 25'h400;
    cfg.acq_alpha = 16'h0400;
    cfg.cfar_enable = 1'b1;
    cfg.clock_ratio = 16'd8179;
    cfg.p_ref = 10'd64;
    eng_acq_valid = '0;
    eng_acq_tap = '0;
    eng_acq_d = '0;
    ctl_acq_start = 1'b0;
    loop_load = 1'b0;
    loop_rate = '0;
    trk_acq_lock_lost = 1'b0;
    ctl_acq_enable = 1'b0;
    ctl_acq_accept = 1'b1;
    ctl_acq_frame = '0;
    sweep_valid = 1'b0;
    sweep_i = '0;
    sweep_q = '0;
    sweep_tag = '0;

    $display("[acq_detect] reset");
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    run_angle_sweep();

    $display("[acq_detect] detector: %0d streamed frames", FRAME_CASES);
    ctl_acq_enable = 1'b1;
    for (int frame_index = 0; frame_index < FRAME_CASES; frame_index++) begin
      if (frame_index % 10 == 0) begin
        case (frame_index / 10 % 4)
          0: start_receive(longint'($urandom_range(0, 2000000)) - 1000000);
          1: start_receive(64'sd2147483647 - longint'($urandom_range(0, 3000)));
          2: start_receive(-64'sd2147483648 + longint'($urandom_range(0, 3000)));
          default: start_receive(longint'(signed'($urandom)));
        endcase
      end
      run_frame(frame_index);
      if (frame_index % 20 == 19) begin
        $display("[acq_detect] %0d frames checked, %0d errors", frame_index + 1, errors);
      end
    end

    // Return to acquisition: the acquired frame's own symbols at P_REF are refused
    $display("[acq_detect] later detections on and off the pulse grid in one receive");
    start_receive(0);
    run_frame(FRAME_CASES, 37);
    run_frame(FRAME_CASES + 1, 37);
    foreach (ReacquireOffsets[index]) begin
      run_frame(FRAME_CASES + 2 + index, ReacquireOffsets[index], 1'b0, 1'b0, 0, 1, GridDense);
    end

    // Confirm a detection with a refused one and then with a miss
    $display("[acq_detect] armed detections confirmed by a refused decision and by a miss");
    run_frame(FRAME_CASES + 15, 1, 1'b0, 1'b0, 0, 1, GridDense);
    start_receive(0);
    run_frame(FRAME_CASES + 20, 0);
    run_frame(FRAME_CASES + 21, NoOffset, 1'b1);

    // Measure against a loop rate after a return to acquisition
    $display("[acq_detect] return to acquisition at the carrier loop's rate");
    load_loop_rate(1234567);
    run_frame(FRAME_CASES + 22, 37);
    load_loop_rate(-7654321);
    run_frame(FRAME_CASES + 23, 37);

    // Confirm on the armed tap, whose angle is taken of the mean of both peaks
    $display("[acq_detect] confirming peak on the armed tap");
    joint_before = joint_cases;
    run_frame(FRAME_CASES + 24, 37);
    run_frame(FRAME_CASES + 25, 37, 1'b0, 1'b1);
    if (joint_cases != joint_before + 1) begin
      errors++;
      failure = "the confirming peak on the armed tap did not take the joint angle";
    end

    // A loss of lock lets the acquired grid load again
    $display("[acq_detect] loss of lock, then a peak on the acquired grid");
    lose_lock();
    run_frame(FRAME_CASES + 26, 0, 1'b0, 1'b0, 0, 1, GridDense);
    run_frame(FRAME_CASES + 27, 8, 1'b0, 1'b0, 0, 1, GridDense);
    $display("[acq_detect] directed: %0d refused, %0d armed, %0d loaded, %0d refused at random",
             directed_refusals, directed_arms, directed_loads, refusals_seen - directed_refusals);
    if (directed_refusals != 7 || directed_arms != 7 || directed_loads != 6) begin
      errors++;
      failure = "a later detection on the grid was not refused, or one off the grid was";
    end

    // End the refusal at the first decision with less than half of Z on the refused taps
    $display("[acq_detect] refusal of the acquired grid ends on an empty grid");
    start_receive(0);
    grid_case("arm off the grid", FRAME_CASES + 40, 37, GridDrawn, 1'b0, DontCare, 1'b1, 1'b0);
    grid_case("load off the grid", FRAME_CASES + 41, 37, GridDrawn, 1'b0, DontCare, 1'b0, 1'b1);
    grid_case("dense grid refused", FRAME_CASES + 42, 0, GridDense, 1'b0, 0, 1'b0, 1'b0);
    grid_case("empty grid, no detection", FRAME_CASES + 43, NoOffset, GridEmpty, 1'b1, 1, 1'b0,
              1'b0);
    grid_case("dense grid after the empty one arms", FRAME_CASES + 44, 0, GridDense, 1'b0, 0, 1'b1,
              1'b0);
    grid_case("dense grid confirms", FRAME_CASES + 45, 8, GridDense, 1'b0, 0, 1'b0, 1'b1);
    grid_case("dense grid refused after the load", FRAME_CASES + 46, -1, GridDense, 1'b0, 0, 1'b0,
              1'b0);
    grid_case("empty grid detection on the grid arms", FRAME_CASES + 47, 1, GridEmpty, 1'b0, 1,
              1'b1, 1'b0);
    grid_case("dense grid confirms", FRAME_CASES + 48, 0, GridDense, 1'b0, 0, 1'b0, 1'b1);

    // Boundary of the compare
    $display("[acq_detect] refused taps holding exactly half of Z, and one less");
    boundary_case("2 Z_R = Z keeps the refusal", FRAME_CASES + 49, 0, 0, 1'b0);
    boundary_case("2 Z_R = Z - 1 ends the refusal", FRAME_CASES + 50, 1, 1, 1'b1);
    grid_case("dense grid confirms", FRAME_CASES + 51, 0, GridDense, 1'b0, 0, 1'b0, 1'b1);

    // Data of the acquired frame on every refused tap
    $display("[acq_detect] data-like frames on the acquired grid");
    grid_case("data-like frame refused", FRAME_CASES + 52, 0, GridDense, 1'b0, 0, 1'b0, 1'b0);
    grid_case("data-like frame refused", FRAME_CASES + 53, 7, GridDense, 1'b0, 0, 1'b0, 1'b0);
    grid_case("data-like frame refused", FRAME_CASES + 54, 17, GridDense, 1'b0, 0, 1'b0, 1'b0);

    // A loss of lock still ends the refusal, and the next load sets it again
    $display("[acq_detect] loss of lock, then data-like frames on the acquired grid");
    lose_lock();
    grid_case("data-like frame after a loss of lock arms", FRAME_CASES + 55, 0, GridDense, 1'b0, 0,
              1'b1, 1'b0);
    grid_case("data-like frame confirms", FRAME_CASES + 56, 16, GridDense, 1'b0, 0, 1'b0, 1'b1);
    grid_case("data-like frame refused after the load", FRAME_CASES + 57, 0, GridDense, 1'b0, 0,
              1'b0, 1'b0);

    // A decision on a dead frame ends the refusal too, and one with Z = 0 does not. Frame indices
    // of 7 modulo 8 without a forced offset stream with ctl_acq_accept low.
    $display("[acq_detect] empty grid on a dead frame, then a frame with Z = 0");
    grid_case("empty grid on a dead frame", FRAME_CASES + 63, NoOffset, GridEmpty, 1'b0, 1, 1'b0,
              1'b0);
    if (ctl_acq_accept) begin
      errors++;
      failure = "the dead frame case streamed with ctl_acq_accept high";
    end
    grid_case("dense grid after the dead frame arms", FRAME_CASES + 58, 0, GridDense, 1'b0, 0, 1'b1,
              1'b0);
    grid_case("dense grid confirms", FRAME_CASES + 59, 8, GridDense, 1'b0, 0, 1'b0, 1'b1);
    zero_case("Z = 0 keeps the refusal", FRAME_CASES + 60);
    $display("[acq_detect] %0d refusals ended by an empty grid", refusals_ended);

    // Confirm three taps from the armed tap, which holds half and then an eighth of the peak, then
    // five taps from it with half
    $display("[acq_detect] confirming peak three and five taps from the armed tap");
    far_joint_before = far_joint_cases;
    run_frame(FRAME_CASES + 28, 37);
    run_frame(FRAME_CASES + 29, 37, 1'b0, 1'b1, 3, 2);
    run_frame(FRAME_CASES + 30, 37);
    run_frame(FRAME_CASES + 31, 37, 1'b0, 1'b1, 3, 8);
    run_frame(FRAME_CASES + 32, 37);
    run_frame(FRAME_CASES + 33, 37, 1'b0, 1'b1, 5, 2);
    if (far_joint_cases != far_joint_before + 1) begin
      errors++;
      failure = "the armed tap was not joined exactly when it held a quarter of the peak nearby";
    end

    // Preamble entering in the last frame of a block or just after it
    $display("[acq_detect] preamble entering in the last frames of a block");
    init_late_code();
    decisions_before_late = decisions;
    for (int index = 0; index < 6; index++) begin
      run_late_preamble(LateBlock + index % 2, (37 * index + 11) % LateTaps);
    end
    $display("[acq_detect] late preamble: %0d cases, %0d armed off the peak", late_cases,
             late_wrong_arms);
    if (late_wrong_arms == 0) begin
      errors++;
      failure = "no late preamble armed off the peak, so the case shows nothing";
    end
    late_decisions = decisions - decisions_before_late;

    // A disable mid-stream drops the frame
    $display("[acq_detect] disable in the middle of a stream");
    build_slots(8 * 127, 0, 1'b0);
    cfg.code_len = 7'd127;
    fork
      drive_slots();
      begin
        repeat (100) @(negedge clk);
        ctl_acq_enable = 1'b0;
        @(negedge clk);
        ctl_acq_enable = 1'b1;
      end
    join
    repeat (60) @(negedge clk);
    $display("[acq_detect] %0d decisions for %0d frames, %0d detections, %0d ties, %0d end skips",
             decisions, FRAME_CASES, detections_seen, ties_seen, skips_at_end);
    $display("[acq_detect] %0d receive starts, %0d arms, %0d rate loads, %0d of them wrapped",
             receive_starts, arms_seen, rate_loads_seen, rate_wraps_seen);
    $display("[acq_detect] %0d loads took the arming decision's values, %0d angles were joint",
             fallback_loads, joint_cases + far_joint_cases);
    if (fallback_loads < 2) begin
      errors++;
      failure = "no load took the arming decision's values";
    end
    if (rate_wraps_seen == 0 || rate_loads_seen < receive_starts) begin
      errors++;
      failure = "rate loads did not cover a wrap and a chain within one receive";
    end
    if (decisions - late_decisions != FRAME_CASES + 17 + $size(ReacquireOffsets) + grid_frames) begin
      errors++;
      failure = "decision count differs from the frame count";
    end

    if (errors == 0) begin
      $display("TEST PASSED acq_detect");
      $finish;
    end else begin
      $display("TEST FAILED acq_detect: %s (%0d errors)", failure, errors);
      $fatal(1, "acq_detect failed");
    end
  end

endmodule
