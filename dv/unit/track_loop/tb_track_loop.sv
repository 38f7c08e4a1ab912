// Tracking loop testbench

`timescale 1ns / 1ps

package tb_track_math_pkg;
  import mnr_pkg::*;
  `include "mnr_model_math.svh"
endpackage

module tb_track_loop;
  import mnr_pkg::*;
  import tb_track_math_pkg::*;

  localparam int P_REF = 64;
  localparam int DELIM_SHIFT = 5;
  localparam int FRAME_CLOCKS = 339;
  localparam int LATENCY = 64;
  localparam int CORRECTION_CLOCKS = 40;
  localparam int CORDIC_WIDTH = 36;
  localparam real AMPLITUDE = 3000.0;
  localparam real NOISE = 100.0;
  localparam real CLOCK_RATIO = 0.15385;
  localparam int BLOCK_SAMPLES = STS_PULSES_PER_BLOCK * STS_PULSE_SPACING;
  localparam real BLOCK_LEVEL = 40.0 * AMPLITUDE;
  localparam real BLOCK_NOISE = 12000.0;
  localparam real BLOCK_PHASE_LIMIT = 0.125;
  localparam int DATA_SAMPLES = DATA_PERIOD_SAMPLES * HEADER_PERIODS_PER_BIT;
  localparam real DATA_LEVEL = 4000.0;
  localparam real DATA_NOISE = 130.0;
  localparam int DATA_CLOCKS = 120;
  localparam real DATA_PHASE_LIMIT = 0.125;
  localparam real PULL_IN_PHASE_LIMIT = 0.2;
  localparam longint PULL_IN_CARRIER_ERROR = 75_000;
  localparam int PULL_IN_PREAMBLE = 10;
  localparam int PULL_IN_RECORDS = 100;
  localparam real DATA_PULSE_LIMIT = 0.25;
  localparam int LONG_PAYLOAD_RECORDS = 2052;
  localparam int SEQUENCE_LENGTHS[3] = '{31, 64, 127};
  localparam int REPLACED_PREAMBLES[6] = '{8, 10, 12, 16, 21, 27};
  localparam longint HALF_SAMPLE = 64'sd2147483648;
  localparam longint FULL_SAMPLE = 64'sd4294967296;
  localparam real TWO_PI = 6.283185307179586;
  localparam int WATCHDOG_CLOCKS = 4_000_000;
  localparam longint UNSETTLED_CARRIER_ERROR = 33_500;
  localparam int SEQUENCE_RECORD_DELAY = 5;
  localparam int BLOCK_MIDDLE = 8128;
  localparam longint QUARTER_TURN = 16384;
  localparam int WRAP_LIMIT = 2;

  int code_length;
  int taps;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mnr_cfg_t cfg;
  logic enable;
  logic timeout;
  logic acq_load;
  logic [31:0] acq_carrier_rate, acq_clock_rate;
  mnr_label_bundle_t label;
  logic [31:0] label_phase;
  logic frame_start;
  logic [FRAME_WIDTH-1:0] engine_frame;
  mnr_engine_mode_t engine_mode;
  logic engine_write;
  mnr_ref_taps_t [NUM_ANTENNAS-1:0] record;
  mnr_sts_ref_t [NUM_ANTENNAS-1:0] sts_record;
  mnr_data_ref_t [NUM_ANTENNAS-1:0] data_record;
  logic signed [15:0] data_phase;
  mnr_delim_event_t delim_event;
  logic carrier_load, clock_load;
  logic [31:0] carrier_rate, clock_rate;
  logic signed [15:0] correction;
  logic [31:0] result_clock_rate;
  logic lock_lost;

  mnr_rx_track dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .ctl_trk_enable        (enable),
      .ctl_trk_timeout       (timeout),
      .acq_trk_rate_load     (acq_load),
      .acq_trk_carrier_rate  (acq_carrier_rate),
      .acq_trk_clock_rate    (acq_clock_rate),
      .front_trk_label_p0    (label),
      .front_trk_phase_p0    (label_phase),
      .eng_trk_frame_start   (frame_start),
      .eng_trk_frame         (engine_frame),
      .ctl_trk_eng_mode      (engine_mode),
      .ctl_trk_eng_write     (engine_write),
      .eng_trk_ref_taps      (record),
      .sts_trk_ref           (sts_record),
      .hdr_trk_ref           (data_record),
      .hdr_trk_phase         (data_phase),
      .delim_trk_event       (delim_event),
      .trk_front_carrier_load(carrier_load),
      .trk_front_carrier_rate(carrier_rate),
      .trk_front_clock_load  (clock_load),
      .trk_front_clock_rate  (clock_rate),
      .track_fp_correction   (correction),
      .trk_result_clock_rate (result_clock_rate),
      .trk_ctl_lock_lost     (lock_lost)
  );

  always #1.5 clk = ~clk;

  // Clock count, read at the falling edge as the index of the current clock
  longint now;

  always @(posedge clk) now <= now + 1;

  // Expected loads
  typedef struct {
    longint clock;
    bit carrier;
    bit timing;
    longint carrier_value;
    longint clock_value;
  } load_t;

  load_t expected[$];
  longint expected_losses[$];
  int losses;
  int errors, loads_seen, carrier_updates, clock_updates, holds, blocks, data_records;

  task automatic fail(string message);
    errors++;
    $display("[track_loop] clock %0d: %s", now, message);
    if (errors > 10) begin
      $display("TEST FAILED track_loop: %s", message);
      $fatal(1);
    end
  endtask

  // Loop state of the signal model
  longint true_carrier, true_clock;
  longint loaded_carrier, loaded_clock;
  real carrier_phase, pulse_position;
  longint tau;

  // Compare every load with the reference
  always @(posedge clk) begin
    if (rst_n && (carrier_load || clock_load)) begin
      loads_seen++;
      if (expected.size() == 0 || expected[0].clock != now) begin
        fail($sformatf("unexpected load (carrier %0b clock %0b)", carrier_load, clock_load));
      end else begin
        if (carrier_load != expected[0].carrier || clock_load != expected[0].timing) begin
          fail($sformatf(
               "load kinds %0b%0b, expected %0b%0b",
               carrier_load,
               clock_load,
               expected[0].carrier,
               expected[0].timing
               ));
        end
        if (carrier_load && carrier_rate != 32'(expected[0].carrier_value)) begin
          fail($sformatf(
               "carrier rate %0d, expected %0d",
               $signed(
                   carrier_rate
               ),
               int'(expected[0].carrier_value)
               ));
        end
        if (clock_load && clock_rate != 32'(expected[0].clock_value)) begin
          fail($sformatf(
               "clock rate %0d, expected %0d", $signed(clock_rate), int'(expected[0].clock_value)));
        end
        void'(expected.pop_front());
      end
      if (carrier_load) loaded_carrier = longint'($signed(carrier_rate));
      if (clock_load) loaded_clock = longint'($signed(clock_rate));
    end
    if (rst_n && expected.size() != 0 && expected[0].clock < now) begin
      fail("expected load missing");
      void'(expected.pop_front());
    end
  end

  // Compare every loss of lock with the reference
  always @(posedge clk) begin
    if (rst_n && lock_lost) begin
      losses++;
      if (expected_losses.size() == 0 || expected_losses[0] != now) begin
        fail("unexpected loss of lock");
      end else begin
        void'(expected_losses.pop_front());
      end
    end
    if (rst_n && expected_losses.size() != 0 && expected_losses[0] < now) begin
      fail("expected loss of lock missing");
      void'(expected_losses.pop_front());
    end
  end

  // Reference loop, written from the specification
  typedef enum {
    REF_OFF,
    REF_RUN,
    REF_HOLD,
    REF_SEQUENCE,
    REF_DATA
  } ref_state_t;

  ref_state_t ref_state;
  longint ref_carrier_integral, ref_clock_integral, ref_aid;
  longint ref_sum, ref_count;
  longint ref_phases[int];
  longint ref_weights[NUM_ANTENNAS][3][2];
  bit ref_decisions[$];
  longint ref_data_angle;
  bit ref_data_angle_valid;
  int ref_wraps;
  longint ref_mean;
  bit ref_mean_valid;

  function automatic longint wrap32(longint value);
    return longint'($signed(32'(value)));
  endfunction

  function automatic longint sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  // Shift that brings every value of a set into 16-bit signed range
  function automatic int fit_shift(longint values[NUM_ANTENNAS][3][2]);
    longint combined = 0;
    int shift = 0;
    foreach (values[a, d, part]) begin
      combined |= (values[a][d][part] < 0) ? ~values[a][d][part] : values[a][d][part];
    end
    while ((combined >> shift) >= 32768) shift++;
    return shift;
  endfunction

  function automatic longint divide(longint a, longint b);
    longint magnitude = (a < 0) ? -a : a;
    longint quotient = (magnitude + b / 2) / b;
    return (a < 0) ? -quotient : quotient;
  endfunction

  function automatic longint recip();
    return ((longint'(1) << 24) + taps / 2) / taps;
  endfunction

  function automatic longint angle(longint i, longint q);
    return longint'($signed(16'(mnr_model_math::cordic_angle(i, q, CORDIC_WIDTH))));
  endfunction

  function automatic longint re(longint u_i, longint u_q, longint v_i, longint v_q);
    return u_i * v_i + u_q * v_q;
  endfunction

  // Loop state before the update in flight, restored when an event drops it
  longint pending_clock;
  longint saved_carrier_integral, saved_clock_integral, saved_aid;
  bit saved_decisions[$];
  longint saved_data_angle;
  bit saved_data_angle_valid;
  int saved_wraps;

  // Drop updates in flight on every state event
  task automatic ref_restart();
    while (expected.size() != 0 && expected[expected.size()-1].clock > now) begin
      void'(expected.pop_back());
    end
    while (expected_losses.size() != 0 && expected_losses[expected_losses.size()-1] > now) begin
      void'(expected_losses.pop_back());
    end
    if (pending_clock > now) begin
      ref_carrier_integral = saved_carrier_integral;
      ref_clock_integral = saved_clock_integral;
      ref_aid = saved_aid;
      ref_decisions = saved_decisions;
      ref_data_angle = saved_data_angle;
      ref_data_angle_valid = saved_data_angle_valid;
      ref_wraps = saved_wraps;
      pending_clock = 0;
    end
  endtask

  // Predict one update from the detector inputs
  // Kinds of record
  typedef enum {
    KIND_PREAMBLE,
    KIND_SEQUENCE,
    KIND_DATA
  } kind_t;

  task automatic ref_update(longint y[NUM_ANTENNAS][3][2], longint h[NUM_ANTENNAS][3][2],
                            kind_t kind, longint phase, longint template_phase,
                            bit last_block = 1'b0);
    longint c_i, c_q, e, s, theta_c, theta_t, eps, step_c, step_t;
    int y_shift, h_shift;
    int carrier_kp, carrier_ki, clock_kp, clock_ki;
    load_t load;
    pending_clock = now + LATENCY;
    saved_carrier_integral = ref_carrier_integral;
    saved_clock_integral = ref_clock_integral;
    saved_aid = ref_aid;
    saved_decisions = ref_decisions;
    saved_data_angle = ref_data_angle;
    saved_data_angle_valid = ref_data_angle_valid;
    saved_wraps = ref_wraps;
    y_shift = fit_shift(y);
    h_shift = fit_shift(h);
    foreach (y[a, d, part]) begin
      y[a][d][part] = y[a][d][part] >>> y_shift;
      h[a][d][part] = h[a][d][part] >>> h_shift;
    end
    c_i = 0;
    c_q = 0;
    e   = 0;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int d = 0; d < 3; d++) begin
        c_i += re(y[a][d][1], y[a][d][0], h[a][d][1], h[a][d][0]);
        c_q += y[a][d][0] * h[a][d][1] - y[a][d][1] * h[a][d][0];
      end
      e += re(y[a][1][1], y[a][1][0], h[a][0][1], h[a][0][0]);
      e -= re(y[a][1][1], y[a][1][0], h[a][2][1], h[a][2][0]);
      e += re(y[a][2][1], y[a][2][0], h[a][1][1], h[a][1][0]);
      e -= re(y[a][0][1], y[a][0][0], h[a][1][1], h[a][1][0]);
    end
    s = (c_i < 0) ? -1 : 1;

    theta_c = angle(s * c_i, s * c_q);
    theta_t = angle(s * c_i, s * e);

    // Six decisions below zero in the last eight preamble updates lose the
    // lock, and three carrier errors beyond 3/16 turn in the last eight
    // sequence updates. Data records read the error modulo half a turn, so
    // they count its jumps of more than a quarter turn instead, and the
    // second net jump in one direction loses the lock.
    begin
      int flags = 0;
      bit lost;
      bit wide = theta_c > 12288 || theta_c < -12288;
      if (kind == KIND_DATA) begin
        if (ref_data_angle_valid && theta_c - ref_data_angle < -QUARTER_TURN) ref_wraps++;
        if (ref_data_angle_valid && theta_c - ref_data_angle > QUARTER_TURN) ref_wraps--;
        ref_data_angle = theta_c;
        ref_data_angle_valid = 1'b1;
        lost = ref_wraps >= WRAP_LIMIT || ref_wraps <= -WRAP_LIMIT;
      end else begin
        ref_decisions.push_back(kind == KIND_PREAMBLE ? c_i < 0 : c_i < 0 || wide);
        if (ref_decisions.size() > 8) void'(ref_decisions.pop_front());
        foreach (ref_decisions[k]) flags += ref_decisions[k];
        lost = flags >= (kind == KIND_PREAMBLE ? 6 : 3);
      end
      if (lost) begin
        expected_losses.push_back(now + LATENCY);
        ref_state = REF_OFF;
        $display("[track_loop] %s %0d: loss of lock expected", kind.name(),
                 kind == KIND_PREAMBLE ? frame : kind == KIND_SEQUENCE ? blocks : data_records);
        return;
      end
    end
    eps = sat16(template_phase - phase - ((129 * theta_t) >>> 4));
    if ($test$plusargs("trace")) begin
      $display(
          "[track_loop] frame %0d theta_c %0d theta_t %0d eps %0d tau %0d template %0d carrier %0d clock %0d integral %0d position %0.4f",
          frame, theta_c, theta_t, eps, phase, template_phase, loaded_carrier - true_carrier,
          loaded_clock - true_clock, ref_clock_integral, pulse_position);
    end
    case (kind)
      KIND_SEQUENCE: begin
        step_c = theta_c * 4;
        step_t = eps * 4;
      end
      KIND_DATA: begin
        step_c = theta_c * 64;
        step_t = eps * 64;
      end
      default: begin
        step_c = (theta_c * recip()) >>> 8;
        step_t = (eps * recip()) >>> 8;
      end
    endcase
    if (kind == KIND_SEQUENCE) begin
      carrier_kp = cfg.seq_carrier_kp_shift;
      carrier_ki = cfg.seq_carrier_ki_shift;
      clock_kp   = cfg.seq_clock_kp_shift;
      clock_ki   = cfg.seq_clock_ki_shift;
    end else begin
      carrier_kp = cfg.carrier_kp_shift;
      carrier_ki = cfg.carrier_ki_shift;
      clock_kp   = cfg.clock_kp_shift;
      clock_ki   = cfg.clock_ki_shift;
    end
    ref_carrier_integral = wrap32(ref_carrier_integral + (step_c >>> carrier_ki));
    ref_aid = wrap32((ref_carrier_integral * longint'(cfg.clock_ratio)) >>> 16);
    ref_clock_integral = wrap32(ref_clock_integral + (step_t >>> clock_ki));
    load.clock = now + LATENCY;
    load.carrier = 1'b1;
    load.timing = 1'b1;

    // The last block loads the integrators alone
    if (last_block) begin
      load.carrier_value = ref_carrier_integral;
      load.clock_value   = wrap32(ref_aid + ref_clock_integral);
    end else begin
      load.carrier_value = wrap32(ref_carrier_integral + (step_c >>> carrier_kp));
      load.clock_value   = wrap32(ref_aid + ref_clock_integral + (step_t >>> clock_kp));
    end
    clock_updates++;
    carrier_updates++;
    expected.push_back(load);
  endtask

  // Pulse of the specification's shaping filter, in samples
  function automatic real pulse(real t);
    real x = t / 2.0;
    real d = 1.0 - x * x;
    if (x == 0.0) return 1.0;
    if (d < 1e-9 && d > -1e-9) return 0.0;
    return $sin(TWO_PI / 2.0 * x) / (TWO_PI / 2.0 * x) * $cos(TWO_PI / 4.0 * x) / d;
  endfunction

  function automatic real gauss();
    real u1 = (real'($urandom_range(1, 1_000_000))) / 1_000_001.0;
    real u2 = (real'($urandom_range(0, 1_000_000))) / 1_000_001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function automatic longint reduce(longint value);
    while (value >= HALF_SAMPLE) value -= FULL_SAMPLE;
    while (value < -HALF_SAMPLE) value += FULL_SAMPLE;
    return value;
  endfunction

  // Engine accumulation of the testbench
  longint h_sum[NUM_ANTENNAS][3][2];
  longint boundary_phase[int];
  int frame;

  task automatic wait_clocks(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic drive_label(int tap, int label_frame, longint phase);
    label = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      label.lane[lane].valid = 1'b1;
      label.lane[lane].tap   = TAP_WIDTH'(lane == 0 ? tap : 500 + lane);
      label.lane[lane].frame = FRAME_WIDTH'(label_frame);
    end
    label_phase = 32'(phase);
    @(negedge clk);
    label = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      label.lane[lane].valid = 1'b1;
      label.lane[lane].tap   = TAP_WIDTH'(600 + lane);
    end
  endtask

  // Events that drop an update in flight
  typedef enum {
    ABORT_TIMEOUT,
    ABORT_ACQUIRE,
    ABORT_CANDIDATE
  } abort_t;

  // One symbol through front, engine and record
  // sign is the symbol polarity, estimator marks an accumulated frame.
  task automatic run_frame(int sign, bit estimator, bit first, int abort_clock = -1,
                           abort_t abort_kind = ABORT_TIMEOUT);
    longint tau_reference, y[NUM_ANTENNAS][3][2], h[NUM_ANTENNAS][3][2];
    real offset;
    bit  accepted;

    // Advance the signal by one symbol at the loaded rates
    carrier_phase += real'(taps) * real'(true_carrier - loaded_carrier) / real'(FULL_SAMPLE);
    pulse_position += real'(taps) * real'(loaded_clock - true_clock) / real'(FULL_SAMPLE);
    tau = reduce(tau + taps * loaded_clock);
    tau_reference = reduce(tau + P_REF * loaded_clock);

    // Labels of the boundary and the reference tap
    boundary_phase[frame] = tau;
    drive_label(0, frame, tau);
    wait_clocks(9);
    drive_label(P_REF, frame, tau_reference);
    wait_clocks(90);

    // Engine frame start and policy
    frame_start  = 1'b1;
    engine_frame = FRAME_WIDTH'(frame);
    engine_mode  = estimator ? ENGINE_ESTIMATE : ENGINE_IDLE;
    engine_write = first;
    @(negedge clk);
    frame_start = 1'b0;
    wait_clocks(20);

    // Correlator output at the reference taps, then the record
    offset = pulse_position - real'(tau_reference) / real'(FULL_SAMPLE);
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int d = 0; d < 3; d++) begin
        real level = real'(sign) * AMPLITUDE * pulse(real'(d - 1) - offset) * (a == 0 ? 1.0 : 0.7);
        real turn = carrier_phase + 0.1 * a;
        y[a][d][1] = longint'($rtoi(level * $cos(TWO_PI * turn) + NOISE * gauss()));
        y[a][d][0] = longint'($rtoi(level * $sin(TWO_PI * turn) + NOISE * gauss()));
        for (int part = 0; part < 2; part++) begin
          if (estimator) begin
            h_sum[a][d][part] = first ? y[a][d][part] : h_sum[a][d][part] + y[a][d][part];
          end
          h[a][d][part] = h_sum[a][d][part];
          record[a].y[d].i = CORR_WIDTH'(y[a][d][1]);
          record[a].y[d].q = CORR_WIDTH'(y[a][d][0]);
          record[a].h[d].i = EST_WIDTH'(h_sum[a][d][1]);
          record[a].h[d].q = EST_WIDTH'(h_sum[a][d][0]);
        end
      end
      record[a].valid = 1'b1;
      record[a].frame = FRAME_WIDTH'(frame);
    end

    // Reference bookkeeping for the record
    if (estimator) begin
      longint phase16 = tau_reference >>> 16;
      ref_sum   = first ? phase16 : ref_sum + phase16;
      ref_count = first ? 1 : ref_count + 1;
      if (first) ref_phases.delete();
      ref_phases[frame] = phase16;
      ref_weights = h;
    end
    accepted = estimator && ref_state == REF_RUN && cfg.track_enable;
    if (accepted) begin
      ref_update(y, h, KIND_PREAMBLE, tau_reference >>> 16, divide(ref_sum, ref_count));
    end
    @(negedge clk);
    record = '0;

    // Drop the update in flight with an event
    if (abort_clock >= 0) begin
      wait_clocks(abort_clock);
      case (abort_kind)
        ABORT_ACQUIRE: begin
          $display("[track_loop] acquisition load %0d clocks after record %0d", abort_clock + 1,
                   frame);
          acquire(true_carrier + 700, ((true_carrier + 700) * longint'(cfg.clock_ratio)) >>> 16);
        end
        ABORT_CANDIDATE: begin
          $display("[track_loop] candidate %0d clocks after record %0d", abort_clock + 1, frame);
          send_event(1'b1, 1'b0, 1'b0, frame);
        end
        default: begin
          timeout = 1'b1;
          ref_restart();
          ref_state = REF_OFF;
          @(negedge clk);
          timeout = 1'b0;
        end
      endcase
      wait_clocks(FRAME_CLOCKS - 122 - abort_clock - 1);
    end else begin
      wait_clocks(FRAME_CLOCKS - 122);
    end
    frame++;
  endtask

  // Angle of a complex value in turns, wrapped to half a turn
  function automatic real turns(real i, real q);
    return $atan2(q, i) / TWO_PI;
  endfunction

  function automatic real wrap_turn(real value);
    return value - $floor(value + 0.5);
  endfunction

  real block_phase_peak;
  int  block_index;

  // One AES block of the sequence, 16,384 samples at the loaded rates
  task automatic run_block();
    longint y[NUM_ANTENNAS][3][2];
    longint last_phase, reference_phase;
    real offset, middle, reference, error;
    bit last_block;

    // Signal at the middle of the block, then at its end
    middle = carrier_phase + 0.5 * real'(BLOCK_SAMPLES) * real'(true_carrier - loaded_carrier) /
        real'(FULL_SAMPLE);
    pulse_position += 0.5 * real'(BLOCK_SAMPLES) * real'(loaded_clock - true_clock) /
        real'(FULL_SAMPLE);
    offset = pulse_position -
        real'(reduce(tau + (BLOCK_SAMPLES / 2 + P_REF) * loaded_clock)) / real'(FULL_SAMPLE);
    carrier_phase += real'(BLOCK_SAMPLES) * real'(true_carrier - loaded_carrier) /
        real'(FULL_SAMPLE);
    pulse_position += 0.5 * real'(BLOCK_SAMPLES) * real'(loaded_clock - true_clock) /
        real'(FULL_SAMPLE);
    last_phase = reduce(tau + (BLOCK_SAMPLES / 2 + P_REF + BLOCK_MIDDLE) * loaded_clock);
    reference_phase = longint'($signed(16'((last_phase >>> 16) - ((127 * loaded_clock) >>> 10))));
    tau = reduce(tau + BLOCK_SAMPLES * loaded_clock);

    // Track the phase against the estimate
    reference = turns(real'(ref_weights[0][1][1]), real'(ref_weights[0][1][0]));
    error = wrap_turn(middle - reference);
    if (error > block_phase_peak) block_phase_peak = error;
    if (-error > block_phase_peak) block_phase_peak = -error;

    // Phase of the last sample for one clock, five clocks before the record
    label_phase = 32'(last_phase);
    @(negedge clk);
    label_phase = ~32'(last_phase);
    wait_clocks(SEQUENCE_RECORD_DELAY - 1);

    // Present the block record
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      sts_record[a].valid = 1'b1;
      for (int d = 0; d < 3; d++) begin
        real level = BLOCK_LEVEL * pulse(real'(d - 1) - offset) * (a == 0 ? 1.0 : 0.7);
        real turn = middle + 0.1 * a;
        y[a][d][1] = longint'($rtoi(level * $cos(TWO_PI * turn) + BLOCK_NOISE * gauss()));
        y[a][d][0] = longint'($rtoi(level * $sin(TWO_PI * turn) + BLOCK_NOISE * gauss()));
        sts_record[a].y[d].i = STS_EST_WIDTH'(y[a][d][1]);
        sts_record[a].y[d].q = STS_EST_WIDTH'(y[a][d][0]);
      end
    end
    last_block = block_index == cfg.sts_pulses / STS_PULSES_PER_BLOCK - 1;
    if (ref_state == REF_SEQUENCE && cfg.track_enable) begin
      ref_update(y, ref_weights, KIND_SEQUENCE, reference_phase, ref_mean_valid ? ref_mean : divide(
                 ref_sum, ref_count), last_block);
    end
    blocks++;
    block_index++;
    @(negedge clk);
    sts_record = '0;
    wait_clocks(FRAME_CLOCKS - SEQUENCE_RECORD_DELAY - 1);
  endtask

  real data_phase_peak, data_pulse_peak;

  // One header bit or eight payload periods, 1,024 samples at the loaded rates
  // The record arrives sign-corrected, as the demodulator flips it by its
  // decision.
  task automatic run_data_record();
    longint y[NUM_ANTENNAS][3][2];
    longint middle_phase, end_phase, reference_phase;
    real offset, middle, reference, error;

    // Signal at the middle of the span
    middle = carrier_phase + 0.5 * real'(DATA_SAMPLES) * real'(true_carrier - loaded_carrier) /
        real'(FULL_SAMPLE);
    pulse_position += 0.5 * real'(DATA_SAMPLES) * real'(loaded_clock - true_clock) /
        real'(FULL_SAMPLE);
    middle_phase = reduce(tau + (DATA_SAMPLES / 2) * loaded_clock);
    offset = pulse_position - real'(middle_phase) / real'(FULL_SAMPLE);
    carrier_phase += real'(DATA_SAMPLES) * real'(true_carrier - loaded_carrier) /
        real'(FULL_SAMPLE);
    pulse_position += 0.5 * real'(DATA_SAMPLES) * real'(loaded_clock - true_clock) /
        real'(FULL_SAMPLE);
    tau = reduce(tau + DATA_SAMPLES * loaded_clock);
    end_phase = tau >>> 16;

    // Follow the phase and the pulse against the estimate
    reference = turns(real'(ref_weights[0][1][1]), real'(ref_weights[0][1][0]));
    error = wrap_turn(middle - reference);
    if (error > data_phase_peak) data_phase_peak = error;
    if (-error > data_phase_peak) data_phase_peak = -error;
    if (pulse_position > data_pulse_peak) data_pulse_peak = pulse_position;
    if (-pulse_position > data_pulse_peak) data_pulse_peak = -pulse_position;

    // Present the record with the phase after the span
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      data_record[a].valid = 1'b1;
      for (int d = 0; d < 3; d++) begin
        real level = DATA_LEVEL * pulse(real'(d - 1) - offset) * (a == 0 ? 1.0 : 0.7);
        real turn = middle + 0.1 * a;
        y[a][d][1] = longint'($rtoi(level * $cos(TWO_PI * turn) + DATA_NOISE * gauss()));
        y[a][d][0] = longint'($rtoi(level * $sin(TWO_PI * turn) + DATA_NOISE * gauss()));
        data_record[a].y[d].i = STS_EST_WIDTH'(y[a][d][1]);
        data_record[a].y[d].q = STS_EST_WIDTH'(y[a][d][0]);
      end
    end
    data_phase = 16'(end_phase);
    reference_phase = longint'($signed(16'(end_phase - (loaded_clock >>> 7))));
    if ((ref_state == REF_SEQUENCE || ref_state == REF_DATA) && cfg.track_enable) begin
      ref_update(y, ref_weights, KIND_DATA, reference_phase, ref_mean_valid ? ref_mean : divide(
                 ref_sum, ref_count));
    end
    if (ref_state == REF_SEQUENCE) ref_state = REF_DATA;
    data_records++;
    @(negedge clk);
    data_record = '0;
    wait_clocks(DATA_CLOCKS - 1);
  endtask

  // Delimiter events
  task automatic send_event(bit candidate, bit confirm, bit reject, int last_frame);
    delim_event = '0;
    delim_event.candidate = candidate;
    delim_event.confirm = confirm;
    delim_event.reject = reject;
    delim_event.last_frame = FRAME_WIDTH'(last_frame);
    ref_restart();
    if (candidate && (ref_state == REF_RUN || ref_state == REF_HOLD)) begin
      if (cfg.track_enable) begin
        load_t load;
        load.clock = now + 1;
        load.carrier = 1'b1;
        load.timing = 1'b1;
        load.carrier_value = ref_carrier_integral;
        load.clock_value = wrap32(ref_aid + ref_clock_integral);
        expected.push_back(load);
        holds++;
      end
      ref_state = REF_HOLD;
    end else if (reject && ref_state == REF_HOLD) begin
      ref_state = REF_RUN;
    end else if (confirm) begin
      ref_state = cfg.sts_pulses != 0 ? REF_SEQUENCE : REF_DATA;
      ref_decisions.delete();
      ref_data_angle_valid = 1'b0;
      ref_wraps = 0;
      block_index = 0;
    end
    @(negedge clk);
    delim_event = '0;
  endtask

  task automatic acquire(longint carrier_value, longint clock_value);
    load_t load;
    ref_restart();
    acq_load = 1'b1;
    acq_carrier_rate = 32'(carrier_value);
    acq_clock_rate = 32'(clock_value);
    load.clock = now;
    load.carrier = 1'b1;
    load.timing = 1'b1;
    load.carrier_value = carrier_value;
    load.clock_value = clock_value;
    expected.push_back(load);
    ref_carrier_integral = carrier_value;
    ref_clock_integral = 0;
    ref_aid = clock_value;
    ref_state = REF_RUN;
    ref_decisions.delete();
    ref_data_angle_valid = 1'b0;
    ref_wraps = 0;
    ref_mean_valid = 1'b0;
    @(negedge clk);
    acq_load = 1'b0;
  endtask

  // Expected correction, each accumulated frame weighed by its symbol sign
  task automatic check_correction(int last_frame, longint boundary);
    longint weighted, preamble, mean, value;
    weighted = 0;
    preamble = 0;
    foreach (ref_phases[accumulated]) begin
      int position = accumulated - last_frame + DELIM_SYMBOLS - 1;
      int weight = 1;
      if (position >= 0 && position < DELIM_SYMBOLS && DELIM_NEGATIVE[position]) weight = -1;
      weighted += weight * ref_phases[accumulated];
      preamble += weight;
    end
    mean = (preamble < 1) ? 0 : divide(weighted, preamble);
    value = (preamble < 1) ? 0 : (mean - (boundary >>> 16) + 512) >>> 10;
    ref_mean = mean;
    ref_mean_valid = preamble >= 1;
    wait_clocks(CORRECTION_CLOCKS);
    if (correction != 16'(value)) begin
      fail($sformatf("correction %0d, expected %0d (frame %0d)", correction, value, last_frame));
    end else begin
      $display("[track_loop] correction %0d units after %0d preamble frames", correction, preamble);
    end
    if (result_clock_rate != 32'(ref_aid + ref_clock_integral)) begin
      fail("clock rate result is not the clock integrator");
    end
  endtask

  // Check the loaded rates against the true offset
  task automatic check_lock(string stage, longint carrier_limit, longint clock_limit);
    longint carrier_error = loaded_carrier - true_carrier;
    longint clock_error = loaded_clock - true_clock;
    $display(
        "[track_loop] %s: carrier error %0d, clock error %0d (2^-32 per sample), pulse %0.3f sample",
        stage, carrier_error, clock_error, pulse_position);
    if (carrier_error > carrier_limit || carrier_error < -carrier_limit) begin
      fail($sformatf("%s: carrier did not settle", stage));
    end
    if (clock_error > clock_limit || clock_error < -clock_limit) begin
      fail($sformatf("%s: clock did not settle", stage));
    end
    if (pulse_position > 0.1 || pulse_position < -0.1) begin
      fail($sformatf("%s: pulse drifted by %0.3f sample", stage, pulse_position));
    end
  endtask

  // One reception from acquisition to the end of the sequence
  task automatic receive(int preamble_frames, longint carrier_error, longint clock_error,
                         int sequence_blocks, bit reject_first, bit replace_last = 1'b0,
                         int records = 0, longint header_clock_step = 0,
                         longint preamble_limit = 3000, real data_limit = DATA_PHASE_LIMIT);
    int last, losses_before;
    frame = 0;
    tau = 0;
    carrier_phase = 0.0;
    pulse_position = 0.0;
    block_phase_peak = 0.0;
    taps = 8 * code_length;
    cfg.code_len = CODE_LEN_WIDTH'(code_length);
    loaded_carrier = true_carrier + carrier_error;
    loaded_clock = (((true_carrier + carrier_error) * longint'(cfg.clock_ratio)) >>> 16) + clock_error;
    cfg.sts_pulses = SYMBOL_COUNT_WIDTH'(sequence_blocks * STS_PULSES_PER_BLOCK);
    losses_before = losses;

    $display(
        "[track_loop] reception: L %0d, %0d frames, carrier %0d, errors %0d and %0d, %0d blocks",
        code_length, preamble_frames, true_carrier, carrier_error, clock_error, sequence_blocks);
    enable = 1'b1;
    wait_clocks(20);
    acquire(true_carrier + carrier_error,
            (((true_carrier + carrier_error) * longint'(cfg.clock_ratio)) >>> 16) + clock_error);
    run_frame(1, 1'b0, 1'b0);
    run_frame(1, 1'b0, 1'b0);
    for (int index = 0; index < preamble_frames; index++) begin
      run_frame(1, 1'b1, index == 0);
    end

    // A false candidate first, then the delimiter
    if (reject_first) begin
      send_event(1'b1, 1'b0, 1'b0, frame - 1);
      run_frame(1, 1'b0, 1'b0);
      send_event(1'b0, 1'b0, 1'b1, frame - 2);
      for (int index = 0; index < 4; index++) run_frame(1, 1'b1, 1'b0);
    end
    // A candidate one symbol early stops the estimator before the last delimiter symbol
    for (int index = 0; index < DELIM_SYMBOLS; index++) begin
      bit early = replace_last && index == DELIM_SYMBOLS - 1;
      if (early) send_event(1'b1, 1'b0, 1'b0, frame - 1);
      run_frame(DELIM_NEGATIVE[index] ? -1 : 1, !early, 1'b0);
    end
    last = frame - 1;
    send_event(1'b1, 1'b0, 1'b0, last);
    wait_clocks(2);
    if (cfg.track_enable) check_lock("preamble", preamble_limit, 16000);
    run_frame(0, 1'b0, 1'b0);
    send_event(1'b0, 1'b1, 1'b0, last);
    check_correction(last, boundary_phase[last+1]);

    // Guard, then the sequence blocks
    for (int index = 0; index < 3; index++) run_frame(0, 1'b0, 1'b0);
    for (int index = 0; index < sequence_blocks; index++) run_block();
    if (sequence_blocks != 0) begin
      $display("[track_loop] sequence: largest phase error %0.3f turn over %0d blocks",
               block_phase_peak, sequence_blocks);
      if (block_phase_peak > BLOCK_PHASE_LIMIT) begin
        fail($sformatf("sequence phase error %0.3f turn", block_phase_peak));
      end
      if (cfg.track_enable) check_lock("sequence", 3000, 16000);
    end

    // Header and payload, with the transmitter clock moved at the header
    data_phase_peak = 0.0;
    data_pulse_peak = 0.0;
    if (records != 0) begin
      true_clock += header_clock_step;
      for (int index = 0; index < records; index++) run_data_record();
      $display(
          "[track_loop] data: %0d records after a clock step of %0d, largest phase error %0.3f turn, largest pulse offset %0.3f sample",
          records, header_clock_step, data_phase_peak, data_pulse_peak);
      if (cfg.track_enable) begin
        if (data_phase_peak > data_limit) begin
          fail($sformatf("data phase error %0.3f turn", data_phase_peak));
        end
        if (data_pulse_peak > DATA_PULSE_LIMIT) begin
          fail($sformatf("data pulse offset %0.3f sample", data_pulse_peak));
        end
        check_lock("payload", 3000, 16000);
      end
    end
    if (losses != losses_before) fail("lock lost in a reception without a step");
    enable = 1'b0;
    ref_state = REF_OFF;
    ref_restart();
    wait_clocks(10);
  endtask

  // A step of the transmitter offset in the preamble, which the loops cannot follow
  task automatic receive_step(int before_frames, int after_frames, real ppm_after, int loss_limit);
    int step_frame, losses_before;
    frame = 0;
    tau = 0;
    carrier_phase = 0.0;
    pulse_position = 0.0;
    taps = 8 * code_length;
    cfg.code_len = CODE_LEN_WIDTH'(code_length);
    cfg.sts_pulses = '0;
    loaded_carrier = true_carrier;
    loaded_clock = (true_carrier * longint'(cfg.clock_ratio)) >>> 16;
    losses_before = losses;

    $display("[track_loop] reception with a step to %0.1f ppm after %0d frames", ppm_after,
             before_frames);
    enable = 1'b1;
    wait_clocks(20);
    acquire(loaded_carrier, loaded_clock);
    run_frame(1, 1'b0, 1'b0);
    run_frame(1, 1'b0, 1'b0);
    for (int index = 0; index < before_frames; index++) run_frame(1, 1'b1, index == 0);
    if (losses != losses_before) fail("lock lost before the step");

    // Step, then wait for the loss
    step_frame = frame;
    set_offset(ppm_after);
    for (int index = 0; index < after_frames && ref_state == REF_RUN; index++) begin
      run_frame(1, 1'b1, 1'b0);
    end
    wait_clocks(LATENCY + 5);
    if (losses != losses_before + 1) begin
      fail($sformatf("%0d losses of lock after the step", losses - losses_before));
    end else begin
      $display("[track_loop] lock lost in frame %0d, %0d frames after the step", frame - 1,
               frame - step_frame);
      if (frame - step_frame > loss_limit) fail("loss of lock found too late");
    end

    // Nothing loads after the loss
    run_frame(1, 1'b1, 1'b0);
    run_frame(1, 1'b1, 1'b0);
    enable = 1'b0;
    ref_state = REF_OFF;
    ref_restart();
    wait_clocks(10);
  endtask

  // A step of the transmitter offset after the delimiter, in the sequence or
  // the data, which the loops cannot follow
  task automatic receive_slip(int sequence_blocks, int records, real ppm_after, int loss_limit);
    int last, updates, losses_before;
    frame = 0;
    tau = 0;
    carrier_phase = 0.0;
    pulse_position = 0.0;
    block_phase_peak = 0.0;
    taps = 8 * code_length;
    cfg.code_len = CODE_LEN_WIDTH'(code_length);
    cfg.sts_pulses = SYMBOL_COUNT_WIDTH'(sequence_blocks * STS_PULSES_PER_BLOCK);
    loaded_carrier = true_carrier;
    loaded_clock = (true_carrier * longint'(cfg.clock_ratio)) >>> 16;
    losses_before = losses;

    $display("[track_loop] reception with a step to %0.1f ppm after the delimiter, %0d blocks",
             ppm_after, sequence_blocks);
    enable = 1'b1;
    wait_clocks(20);
    acquire(loaded_carrier, loaded_clock);
    run_frame(1, 1'b0, 1'b0);
    run_frame(1, 1'b0, 1'b0);
    for (int index = 0; index < 40; index++) run_frame(1, 1'b1, index == 0);
    for (int index = 0; index < DELIM_SYMBOLS; index++) begin
      run_frame(DELIM_NEGATIVE[index] ? -1 : 1, 1'b1, 1'b0);
    end
    last = frame - 1;
    send_event(1'b1, 1'b0, 1'b0, last);
    run_frame(0, 1'b0, 1'b0);
    send_event(1'b0, 1'b1, 1'b0, last);
    check_correction(last, boundary_phase[last+1]);
    for (int index = 0; index < 3; index++) run_frame(0, 1'b0, 1'b0);
    if (losses != losses_before) fail("lock lost before the step");

    // Step, then run until the loss
    set_offset(ppm_after);
    updates = 0;
    if (sequence_blocks != 0) begin
      for (int index = 0; index < sequence_blocks && ref_state == REF_SEQUENCE; index++) begin
        run_block();
        updates++;
      end
    end else begin
      for (int index = 0; index < records && ref_state == REF_DATA; index++) begin
        run_data_record();
        updates++;
      end
    end
    wait_clocks(LATENCY + 5);
    if (losses != losses_before + 1) begin
      fail($sformatf("%0d losses of lock after the step", losses - losses_before));
    end else begin
      string unit = sequence_blocks != 0 ? "blocks" : "data records";
      $display("[track_loop] lock lost %0d %s after the step", updates, unit);
      if (updates > loss_limit) fail("loss of lock found too late");
    end

    // Nothing loads after the loss
    if (sequence_blocks != 0) begin
      run_block();
    end else begin
      run_data_record();
    end
    enable = 1'b0;
    ref_state = REF_OFF;
    ref_restart();
    wait_clocks(10);
  endtask

  // A delimiter timeout in the preamble, clocks after a used record
  task automatic receive_timeout(int before_frames, int timeout_clock);
    int loads_before;
    frame = 0;
    tau = 0;
    carrier_phase = 0.0;
    pulse_position = 0.0;
    taps = 8 * code_length;
    cfg.code_len = CODE_LEN_WIDTH'(code_length);
    cfg.sts_pulses = '0;
    loaded_carrier = true_carrier;
    loaded_clock = (true_carrier * longint'(cfg.clock_ratio)) >>> 16;

    $display("[track_loop] reception with a delimiter timeout %0d clocks after record %0d",
             timeout_clock, before_frames);
    enable = 1'b1;
    wait_clocks(20);
    acquire(loaded_carrier, loaded_clock);
    run_frame(1, 1'b0, 1'b0);
    run_frame(1, 1'b0, 1'b0);
    for (int index = 0; index < before_frames; index++) run_frame(1, 1'b1, index == 0);
    run_frame(1, 1'b1, 1'b0, timeout_clock);

    // Nothing loads after the timeout
    loads_before = loads_seen;
    run_frame(1, 1'b1, 1'b0);
    run_frame(1, 1'b1, 1'b0);
    if (loads_seen != loads_before) fail("load after the delimiter timeout");
    enable = 1'b0;
    ref_state = REF_OFF;
    ref_restart();
    wait_clocks(10);
  endtask

  // Events in the middle of the timing detector, each followed by updates
  // Every event drops the update in flight with its integrator changes, so the
  // load checks hold the dropped record to no load and the next ones to the
  // reference from the rates the event left.
  task automatic receive_abort(int before_frames, int abort_clock);
    int loads_before;
    frame = 0;
    tau = 0;
    carrier_phase = 0.0;
    pulse_position = 0.0;
    taps = 8 * code_length;
    cfg.code_len = CODE_LEN_WIDTH'(code_length);
    cfg.sts_pulses = '0;
    loaded_carrier = true_carrier;
    loaded_clock = (true_carrier * longint'(cfg.clock_ratio)) >>> 16;

    $display("[track_loop] reception with events %0d clocks after records", abort_clock + 1);
    enable = 1'b1;
    wait_clocks(20);
    acquire(loaded_carrier, loaded_clock);
    run_frame(1, 1'b0, 1'b0);
    run_frame(1, 1'b0, 1'b0);
    for (int index = 0; index < before_frames; index++) run_frame(1, 1'b1, index == 0);

    // Reacquire, then track from the new rates
    loads_before = loads_seen;
    run_frame(1, 1'b1, 1'b0, abort_clock, ABORT_ACQUIRE);
    if (loads_seen != loads_before + 1) fail("dropped update loaded after the acquisition load");
    for (int index = 0; index < 4; index++) run_frame(1, 1'b1, 1'b0);

    // Hold on a candidate, then resume after its rejection
    loads_before = loads_seen;
    run_frame(1, 1'b1, 1'b0, abort_clock, ABORT_CANDIDATE);
    if (loads_seen != loads_before + 1) fail("dropped update loaded after the candidate");
    send_event(1'b0, 1'b0, 1'b1, frame - 1);
    for (int index = 0; index < 4; index++) run_frame(1, 1'b1, 1'b0);

    // Stop on a delimiter timeout
    loads_before = loads_seen;
    run_frame(1, 1'b1, 1'b0, abort_clock, ABORT_TIMEOUT);
    run_frame(1, 1'b1, 1'b0);
    if (loads_seen != loads_before) fail("load after the delimiter timeout");
    enable = 1'b0;
    ref_state = REF_OFF;
    ref_restart();
    wait_clocks(10);
  endtask

  // Offset of the transmitter in carrier rate units
  task automatic set_offset(real ppm);
    true_carrier = longint'($rtoi(ppm * 1e-6 * real'(FULL_SAMPLE) / CLOCK_RATIO));
    true_clock   = (true_carrier * longint'(cfg.clock_ratio)) >>> 16;
  endtask

  initial begin
    cfg = '0;
    cfg.p_ref = TAP_WIDTH'(P_REF);
    cfg.delim_shift = 5'(DELIM_SHIFT);
    cfg.track_enable = 1'b1;
    cfg.carrier_kp_shift = 5'd2;
    cfg.carrier_ki_shift = 5'd5;
    cfg.clock_kp_shift = 5'd2;
    cfg.clock_ki_shift = 5'd5;
    cfg.clock_ratio = 16'($rtoi(CLOCK_RATIO * 65536.0));
    cfg.seq_carrier_kp_shift = 5'd0;
    cfg.seq_carrier_ki_shift = 5'd3;
    cfg.seq_clock_kp_shift = 5'd4;
    cfg.seq_clock_ki_shift = 5'd10;
    enable = 1'b0;
    timeout = 1'b0;
    acq_load = 1'b0;
    acq_carrier_rate = '0;
    acq_clock_rate = '0;
    label = '0;
    label_phase = '0;
    frame_start = 1'b0;
    engine_frame = '0;
    engine_mode = ENGINE_IDLE;
    engine_write = 1'b0;
    record = '0;
    sts_record = '0;
    data_record = '0;
    data_phase = '0;
    delim_event = '0;
    ref_state = REF_OFF;
    now = 0;
    pending_clock = 0;
    set_offset(35.0);
    code_length = 127;
    process::self().srandom(7);

    wait_clocks(5);
    rst_n = 1'b1;
    wait_clocks(5);

    // Convergence from acquisition errors, without and with a sequence
    receive(60, 4000, 900, 0, 1'b0);
    receive(60, -3000, -700, 2, 1'b1);

    // Reset gains and the other offset sign
    cfg.carrier_kp_shift = 5'd4;
    cfg.carrier_ki_shift = 5'd8;
    cfg.clock_kp_shift   = 5'd6;
    cfg.clock_ki_shift   = 5'd14;
    set_offset(-35.0);
    receive(40, 1500, 300, 2, 1'b0);

    // Longest sequence at every code length and both offset signs
    foreach (SEQUENCE_LENGTHS[index]) begin
      code_length = SEQUENCE_LENGTHS[index];
      set_offset(35.0);
      receive(40, 1500, 300, STS_BLOCKS_PER_MESSAGE, 1'b0);
      set_offset(-35.0);
      receive(40, -1500, -300, STS_BLOCKS_PER_MESSAGE, 1'b0);
    end

    // Acquisition 1.2 ppm off at 40 ppm, 30 preamble updates and the longest sequence
    // The preamble loop has not settled when the delimiter comes, so the
    // sequence blocks must take up the rest of the offset.
    code_length = 127;
    set_offset(40.0);
    receive(30 - DELIM_SYMBOLS, UNSETTLED_CARRIER_ERROR, 0, STS_BLOCKS_PER_MESSAGE, 1'b0, 1'b0, 0,
            0, UNSETTLED_CARRIER_ERROR);

    // A replaced candidate leaves the last delimiter symbol out of H
    code_length = 127;
    set_offset(20.0);
    receive(40, 1500, 300, 0, 1'b0, 1'b1);
    set_offset(35.0);
    foreach (REPLACED_PREAMBLES[index])
    receive(REPLACED_PREAMBLES[index], 1500, 300, 0, 1'b0, 1'b1);

    // A clock error at the header followed through the longest payload
    code_length = 127;
    set_offset(35.0);
    receive(40, 1500, 300, 0, 1'b0, 1'b0, LONG_PAYLOAD_RECORDS, 8000);
    set_offset(-35.0);
    receive(40, -1500, -300, 2, 1'b0, 1'b0, LONG_PAYLOAD_RECORDS, -8000);
    code_length = 31;
    set_offset(35.0);
    receive(40, 1500, 300, 0, 1'b0, 1'b0, LONG_PAYLOAD_RECORDS, 8000);

    // A loop still pulling in carries almost 0.2 turn into the header
    // The acquisition load is 2.2 ppm of an 8 GHz carrier off, and only the
    // short preamble and the delimiter update the loops before the header.
    code_length = 127;
    set_offset(20.0);
    receive(PULL_IN_PREAMBLE, PULL_IN_CARRIER_ERROR, 0, 0, 1'b0, 1'b0, PULL_IN_RECORDS, 0,
            PULL_IN_CARRIER_ERROR, PULL_IN_PHASE_LIMIT);
    receive(PULL_IN_PREAMBLE, -PULL_IN_CARRIER_ERROR, 0, 0, 1'b0, 1'b0, PULL_IN_RECORDS, 0,
            PULL_IN_CARRIER_ERROR, PULL_IN_PHASE_LIMIT);

    // A carrier step in the preamble loses the lock
    code_length = 127;
    set_offset(20.0);
    receive_step(24, 16, 30.0, 12);

    // Steps after the delimiter lose the lock in the sequence and in the data,
    // where the step down wraps the other way
    code_length = 127;
    set_offset(20.0);
    receive_slip(STS_BLOCKS_PER_MESSAGE, 0, 30.0, 16);
    set_offset(20.0);
    receive_slip(0, 200, 30.0, 40);
    set_offset(20.0);
    receive_slip(0, 200, 10.0, 40);

    // A delimiter timeout while an update is in flight
    code_length = 127;
    set_offset(20.0);
    receive_timeout(12, 30);

    // Events while the timing detector sums E and while it runs its CORDIC
    code_length = 31;
    set_offset(20.0);
    receive_abort(12, 19);
    code_length = 127;
    receive_abort(12, 44);

    // Loops off: only the acquisition loads
    code_length = 127;
    cfg.track_enable = 1'b0;
    receive(20, 1500, 300, 0, 1'b0, 1'b0, 40, 0);

    wait_clocks(100);
    if (expected.size() != 0) fail("loads still expected at the end");
    if (losses != 4) fail($sformatf("%0d losses of lock, expected four", losses));
    $display(
        "[track_loop] %0d loads checked, %0d carrier and %0d clock updates, %0d holds, %0d blocks, %0d data records",
        loads_seen, carrier_updates, clock_updates, holds, blocks, data_records);
    if (errors != 0) begin
      $display("TEST FAILED track_loop: %0d mismatches", errors);
      $fatal(1);
    end
    $display("TEST PASSED track_loop");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("TEST FAILED track_loop: watchdog after %0d clocks", WATCHDOG_CLOCKS);
    $fatal(1);
  end

endmodule
