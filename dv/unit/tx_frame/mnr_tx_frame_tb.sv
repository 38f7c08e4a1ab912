// Transmitter unit testbench

module mnr_tx_frame_tb;
  import mnr_pkg::*;
  import mnr_tx_frame_model_pkg::*;

  localparam string TestName = "tx_frame";
  localparam longint WatchdogCycles = 3_000_000;
  localparam longint LeadUnits = 192 * 12;
  localparam longint TimeModulus = 64'd1 << TIME_WIDTH;

  `include "tx_keystream_expected.svh"

  typedef enum {
    OUTCOME_FRAME,
    OUTCOME_LATE,
    OUTCOME_CONFIG
  } outcome_t;

  typedef struct {
    string name;
    int code_len;
    int pre_symbols;
    int sts_pulses;
    int message;
    int reserved;
    int length;
    int available;
    longint difference;
    int ant_delay;
    bit set_time;
    longint time_start;
    longint abort_after;
    longint reset_after;
    bit reset_before;
    bit byte_timed;
    longint byte_lateness;
    outcome_t outcome;
  } scenario_t;

  // Design ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  mnr_cfg_t cfg;
  logic [2*CODE_LEN_MAX-1:0] reg_tx_code;
  logic [TIME_WIDTH-1:0] time_now = '0;
  mnr_tx_arm_t seq_tx_arm;
  logic seq_tx_abort;
  logic dma_tx_byte_valid;
  logic [7:0] dma_tx_byte;
  logic tx_dma_byte_ready;
  mnr_iq8_t [NUM_LANES-1:0] mnr_dac_sample;
  logic mnr_dac_enable;
  mnr_tx_status_t tx_seq_status;
  logic tx_seq_config_error;
  logic tx_seq_busy;
  logic sts_tx_valid;
  logic sts_tx_bit;
  logic tx_sts_ready;
  logic [$clog2(STS_PULSES_MAX+1)-1:0] sts_pulse;

  // Keystream from the committed case, captured at every arming
  mnr_sts_keystream u_keystream (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_sts_key    (KEYSTREAM_KEY),
      .regs_sts_nonce  (KEYSTREAM_NONCE),
      .regs_sts_counter(KEYSTREAM_COUNTER),
      .seq_sts_capture (seq_tx_arm.arm),
      .seq_sts_abort   (seq_tx_abort),
      .client_sts_ready(tx_sts_ready),
      .sts_client_valid(sts_tx_valid),
      .sts_client_bit  (sts_tx_bit),
      .sts_client_pulse(sts_pulse)
  );

  mnr_tx u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .reg_tx_code        (reg_tx_code),
      .time_now           (time_now),
      .seq_tx_arm         (seq_tx_arm),
      .seq_tx_abort       (seq_tx_abort),
      .dma_tx_byte_valid  (dma_tx_byte_valid),
      .dma_tx_byte        (dma_tx_byte),
      .tx_dma_byte_ready  (tx_dma_byte_ready),
      .sts_tx_valid       (sts_tx_valid),
      .sts_tx_bit         (sts_tx_bit),
      .tx_sts_ready       (tx_sts_ready),
      .mnr_dac_sample     (mnr_dac_sample),
      .mnr_dac_enable     (mnr_dac_enable),
      .tx_seq_status      (tx_seq_status),
      .tx_seq_config_error(tx_seq_config_error),
      .tx_seq_busy        (tx_seq_busy)
  );

  always #5 clk = ~clk;

  // Time base, loaded between scenarios
  logic time_load = 1'b0;
  logic [TIME_WIDTH-1:0] time_load_value = '0;

  always @(posedge clk) begin
    time_now <= time_load ? time_load_value : time_now + TIME_WIDTH'(UNITS_PER_CLOCK);
  end

  // Expected frame
  mnr_tx_frame_model model;
  bit exp_frame;
  logic [TIME_WIDTH-1:0] exp_launch;
  logic [TIME_WIDTH-1:0] exp_timestamp;
  longint exp_cut_cycle;

  // Observations
  longint cycle;
  int errors;
  int scenario_errors;
  string first_error;
  byte unsigned fifo[$];
  longint fifo_valid_cycle;
  int bytes_taken;
  int bits_taken;
  int bit_order_errors;
  longint first_frame_cycle;
  int first_frame_lane;
  longint last_frame_cycle;
  longint started_cycle;
  longint done_cycle;
  longint late_cycle;
  longint config_cycle;
  int started_count;
  int done_count;
  int late_count;
  int config_count;
  bit done_underrun;
  longint busy_clocks;
  int sample_mismatches;

  function automatic void fail(string message);
    errors++;
    scenario_errors++;
    if (first_error == "") first_error = message;
    if (scenario_errors <= 8) $display("[tx] error at cycle %0d: %s", cycle, message);
  endfunction

  // Check one clock of the DAC port against the model
  function automatic void check_clock();
    bit in_frame_any = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [TIME_WIDTH-1:0] port_time = time_now + TIME_WIDTH'(64 * lane);
      logic [TIME_WIDTH-1:0] offset = port_time - exp_launch;
      longint n = longint'($signed(offset)) >>> 6;
      bit in_frame = exp_frame && rst_n && cycle < exp_cut_cycle && n >= 0 && n < longint'(model.end_sample);
      int expected = in_frame ? model.sample(n) : 0;
      int observed = int'(mnr_dac_sample[lane].i);
      in_frame_any |= in_frame;
      if (observed != expected || mnr_dac_sample[lane].q !== 8'h00) begin
        sample_mismatches++;
        fail($sformatf("lane %0d sample %0d: DAC %0d, expected %0d", lane, n, observed, expected));
      end
    end
    if (mnr_dac_enable !== in_frame_any) begin
      fail($sformatf("DAC enable %0b, expected %0b", mnr_dac_enable, in_frame_any));
    end
    if (in_frame_any) begin
      if (first_frame_cycle < 0) begin
        first_frame_cycle = cycle;
        first_frame_lane  = int'((exp_launch - time_now) >> 6);
      end
      last_frame_cycle = cycle;
    end
  endfunction

  // Watch the ports at the end of every clock
  always @(posedge clk) begin
    check_clock();
    if (rst_n) begin
      if (tx_dma_byte_ready && dma_tx_byte_valid) begin
        bytes_taken++;
        void'(fifo.pop_front());
      end
      if (tx_sts_ready && sts_tx_valid) begin
        if (int'(sts_pulse) != bits_taken) bit_order_errors++;
        bits_taken++;
      end
      if (tx_seq_status.started) begin
        started_count++;
        started_cycle = cycle;
        if (tx_seq_status.timestamp !== exp_timestamp) begin
          fail($sformatf("timestamp %0h, expected %0h", tx_seq_status.timestamp, exp_timestamp));
        end
      end
      if (tx_seq_status.done) begin
        done_count++;
        done_cycle = cycle;
        done_underrun = tx_seq_status.underrun;
      end
      if (tx_seq_status.late) begin
        late_count++;
        late_cycle = cycle;
      end
      if (tx_seq_config_error) begin
        config_count++;
        config_cycle = cycle;
      end
      if (tx_seq_busy) busy_clocks++;
    end
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED %s: watchdog expired after %0d cycles", TestName, cycle);
      $fatal(1);
    end
  end

  // Present the payload bytes
  always @(negedge clk) begin
    dma_tx_byte_valid <= fifo.size() > 0 && cycle >= fifo_valid_cycle;
    dma_tx_byte <= fifo.size() > 0 ? fifo[0] : 8'h00;
  end

  task automatic wait_clocks(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic scenario_t frame(string name, int code_len, int length, longint difference);
    scenario_t sc;
    sc.name = name;
    sc.code_len = code_len;
    sc.pre_symbols = 16;
    sc.sts_pulses = 0;
    sc.message = 0;
    sc.reserved = 0;
    sc.length = length;
    sc.available = length;
    sc.difference = difference;
    sc.ant_delay = 0;
    sc.set_time = 1'b0;
    sc.time_start = 0;
    sc.abort_after = -1;
    sc.reset_after = -1;
    sc.reset_before = 1'b0;
    sc.byte_timed = 1'b0;
    sc.byte_lateness = 0;
    sc.outcome = OUTCOME_FRAME;
    return sc;
  endfunction

  // Run one arming from setup to the end of the frame
  task automatic run(scenario_t sc);
    longint arm_cycle;
    longint wait_limit;
    longint span;

    $display("[tx] scenario %s: L=%0d N=%0d P=%0d B=%0d of %0d d=%0d", sc.name, sc.code_len,
             sc.pre_symbols, sc.sts_pulses, sc.available, sc.length, sc.difference);
    scenario_errors   = 0;
    sample_mismatches = 0;
    wait_clocks(4);

    // Set the time base
    if (sc.set_time) begin
      time_load = 1'b1;
      time_load_value = TIME_WIDTH'(sc.time_start);
      wait_clocks(1);
      time_load = 1'b0;
      wait_clocks(2);
    end

    // Program the code and settings
    model = new();
    model.code_len = sc.code_len;
    model.pre_symbols = sc.pre_symbols;
    model.sts_pulses = sc.sts_pulses;
    model.polarity = new[sc.sts_pulses];
    foreach (model.polarity[p]) begin
      model.polarity[p] = KEYSTREAM_BITS[p/128][127-p%128] ? -1 : 1;
    end
    model.code  = new[sc.code_len];
    reg_tx_code = '0;
    for (int k = 0; k < sc.code_len && k < CODE_LEN_MAX; k++) begin
      int draw = (k == 0) ? 1 + 2 * $urandom_range(0, 1) : $urandom_range(0, 3);
      reg_tx_code[2*k+:2] = 2'(draw);
      model.code[k] = (draw == 1) ? 1 : (draw == 3) ? -1 : 0;
    end
    model.header_fields = (sc.reserved << 14) | (sc.message << 10) | sc.length;
    model.payload = new[sc.length];
    foreach (model.payload[j]) model.payload[j] = 8'($urandom);
    model.available_bytes = sc.available;
    if (sc.outcome == OUTCOME_FRAME) model.build();

    cfg = '0;
    cfg.code_len = CODE_LEN_WIDTH'(sc.code_len);
    cfg.pre_symbols = SYMBOL_COUNT_WIDTH'(sc.pre_symbols);
    cfg.sts_pulses = SYMBOL_COUNT_WIDTH'(sc.sts_pulses);
    cfg.tx_header = HEADER_FIELD_BITS'(model.header_fields);
    cfg.tx_ant_delay = 16'(sc.ant_delay);
    fifo.delete();
    for (int j = 0; j < (sc.byte_timed ? sc.length : sc.available); j++) begin
      fifo.push_back(model.payload[j]);
    end
    fifo_valid_cycle = sc.byte_timed ? 64'h7FFF_FFFF_FFFF_FFFF : 0;

    // Clear the observations
    bytes_taken = 0;
    bits_taken = 0;
    bit_order_errors = 0;
    first_frame_cycle = -1;
    last_frame_cycle = -1;
    started_cycle = -1;
    done_cycle = -1;
    late_cycle = -1;
    config_cycle = -1;
    started_count = 0;
    done_count = 0;
    late_count = 0;
    config_count = 0;
    busy_clocks = 0;
    exp_cut_cycle = 64'h7FFF_FFFF_FFFF_FFFF;

    // Optionally arm in the first clock after a reset
    if (sc.reset_before) begin
      rst_n = 1'b0;
      wait_clocks(3);
      rst_n = 1'b1;
    end

    // Arm, and time the first byte against the clock that sends its first period
    arm_cycle = cycle;
    if (sc.byte_timed) begin
      fifo_valid_cycle = arm_cycle + (sc.difference + 64 * longint'(model.payload_start)) / 192 -
          4 + sc.byte_lateness;
    end
    exp_launch = time_now + TIME_WIDTH'(sc.difference);
    span = longint'(sc.code_len) * longint'(sc.pre_symbols);
    span = 64 * 8 * (span + 8 * longint'(sc.code_len));
    exp_timestamp = exp_launch + TIME_WIDTH'(span) + TIME_WIDTH'(192) + TIME_WIDTH'(sc.ant_delay);
    exp_frame = sc.outcome == OUTCOME_FRAME;
    seq_tx_arm.arm = 1'b1;
    seq_tx_arm.launch_time = exp_launch;
    wait_clocks(1);
    seq_tx_arm = '0;

    // Wait for the end, cutting in with an abort or a reset
    wait_limit = arm_cycle + 64 + (sc.difference > 0 && sc.difference < 64'd1 << 30 ?
        sc.difference / 192 : 0) + (exp_frame ? longint'(model.frame_samples) / 3 : 0);
    while (cycle < wait_limit && done_count == 0) begin
      if (sc.abort_after >= 0 && cycle == arm_cycle + sc.abort_after) begin
        seq_tx_abort  = 1'b1;
        exp_cut_cycle = cycle + 1;
        wait_clocks(1);
        seq_tx_abort = 1'b0;
        break;
      end
      if (sc.reset_after >= 0 && cycle == arm_cycle + sc.reset_after) begin
        rst_n = 1'b0;
        exp_cut_cycle = cycle;
        wait_clocks(3);
        rst_n = 1'b1;
        break;
      end
      wait_clocks(1);
    end
    wait_clocks(16);

    // Judge the outcome
    case (sc.outcome)
      OUTCOME_FRAME: begin
        if (sc.abort_after >= 0 || sc.reset_after >= 0) begin
          if (done_count != 0) fail("done after a cut");
          if (tx_seq_busy) fail("busy after a cut");
          if (sc.abort_after >= 0 && busy_clocks != sc.abort_after) begin
            fail($sformatf("busy for %0d clocks, abort after %0d", busy_clocks, sc.abort_after));
          end
        end else begin
          if (started_count != 1) fail($sformatf("%0d started pulses", started_count));
          if (done_count != 1) fail($sformatf("%0d done pulses", done_count));
          if (started_cycle != first_frame_cycle) fail("started away from the first sample");
          if (done_cycle != last_frame_cycle + 1) fail("done away from the last sample");
          if (done_underrun != model.underrun) fail("underrun flag differs");
          if (bytes_taken != sc.available) begin
            fail($sformatf("%0d bytes taken, expected %0d", bytes_taken, sc.available));
          end
          if (bits_taken != sc.sts_pulses || bit_order_errors != 0) begin
            fail($sformatf(
                 "%0d keystream bits taken, expected %0d, %0d out of order",
                 bits_taken,
                 sc.sts_pulses,
                 bit_order_errors
                 ));
          end
          if (busy_clocks != done_cycle - arm_cycle) begin
            fail($sformatf("busy for %0d clocks, expected %0d", busy_clocks, done_cycle - arm_cycle
                 ));
          end
          $display("[tx]   lane %0d, first sample at cycle %0d, %0d samples, %0d bytes, %0d bits%s",
                   first_frame_lane, first_frame_cycle, model.end_sample, bytes_taken, bits_taken,
                   model.underrun ? string'(", underrun") : string'(""));
        end
        if (late_count != 0 || config_count != 0) fail("refusal on a good arm");
      end
      OUTCOME_LATE: begin
        if (late_count != 1 || late_cycle != arm_cycle + 1) fail("late not reported once");
        if (config_count != 0 || started_count != 0 || busy_clocks != 0) fail("late arm ran");
      end
      default: begin
        if (config_count != 1 || config_cycle != arm_cycle + 1) fail("config error not reported");
        if (late_count != 0 || started_count != 0 || busy_clocks != 0) fail("refused arm ran");
      end
    endcase
    exp_frame = 1'b0;
    $display("[tx] scenario %s %s (%0d sample mismatches)", sc.name,
             scenario_errors == 0 ? "passed" : "FAILED", sample_mismatches);
  endtask

  initial begin
    scenario_t sc;
    scenario_t list[$];

    // Assert reset after time zero so that the reset edge is seen
    #1 rst_n = 1'b0;
    void'($urandom(32'h4D4E_5258));
    cycle = 0;
    errors = 0;
    first_error = "";
    exp_frame = 1'b0;
    exp_cut_cycle = 64'h7FFF_FFFF_FFFF_FFFF;
    cfg = '0;
    reg_tx_code = '0;
    seq_tx_arm = '0;
    seq_tx_abort = 1'b0;

    // Check the model before it judges the design
    if (mnr_tx_frame_model::self_check() != 0) begin
      $display("TEST FAILED %s: reference model known answers", TestName);
      $fatal(1);
    end
    $display("[tx] model known answers passed");

    wait_clocks(5);
    rst_n = 1'b1;

    // Launch on each lane
    sc = frame("lane0", 127, 3, 192 * 40);
    sc.message = 5;
    list.push_back(sc);
    sc = frame("lane1", 127, 1, 192 * 40 + 64);
    sc.ant_delay = 1234;
    list.push_back(sc);
    sc = frame("lane2_reserved", 127, 0, 192 * 40 + 128);
    sc.reserved = 3;
    sc.message = 15;
    list.push_back(sc);
    sc = frame("short_code", 31, 5, 192 * 41 + 64);
    sc.message = 9;
    list.push_back(sc);

    // Late rule at the lead
    sc = frame("late_below", 127, 0, LeadUnits - 192);
    sc.outcome = OUTCOME_LATE;
    list.push_back(sc);
    sc = frame("late_one_sample", 127, 0, LeadUnits - 64);
    sc.outcome = OUTCOME_LATE;
    list.push_back(sc);
    sc = frame("late_negative", 127, 0, -192 * 5);
    sc.outcome = OUTCOME_LATE;
    list.push_back(sc);
    sc = frame("late_far_ahead", 127, 0, (64'd1 << 39) + 192);
    sc.outcome = OUTCOME_LATE;
    list.push_back(sc);
    list.push_back(frame("lead_exact", 127, 1, LeadUnits));
    list.push_back(frame("lead_exact_lane2", 31, 0, LeadUnits + 128));
    list.push_back(frame("lead_plus_one", 127, 0, LeadUnits + 192));

    // Time base wrap
    sc = frame("wrap_before_launch", 127, 2, 192 * 300 + 64);
    sc.set_time = 1'b1;
    sc.time_start = TimeModulus - 192 * 100;
    list.push_back(sc);
    sc = frame("wrap_in_frame", 31, 1, LeadUnits + 128);
    sc.set_time = 1'b1;
    sc.time_start = TimeModulus - 192 * 2000;
    sc.ant_delay = 65535;
    list.push_back(sc);

    // Underrun
    sc = frame("underrun_third_byte", 127, 4, 192 * 30);
    sc.available = 2;
    list.push_back(sc);
    sc = frame("underrun_first_byte", 31, 3, 192 * 30 + 128);
    sc.available = 0;
    list.push_back(sc);

    sc = frame("byte_just_in_time", 31, 2, 192 * 30 + 64);
    sc.byte_timed = 1'b1;
    list.push_back(sc);
    sc = frame("byte_one_clock_late", 31, 2, 192 * 30 + 128);
    sc.byte_timed = 1'b1;
    sc.byte_lateness = 1;
    sc.available = 0;
    list.push_back(sc);

    // Abort and reset
    sc = frame("abort_preamble", 127, 2, 192 * 30);
    sc.abort_after = 3000;
    list.push_back(sc);
    sc = frame("abort_waiting", 127, 2, 192 * 500);
    sc.abort_after = 100;
    list.push_back(sc);
    sc = frame("reset_header", 31, 2, 192 * 30);
    sc.reset_after = 4000;
    list.push_back(sc);

    sc = frame("arm_after_reset", 31, 1, LeadUnits + 64);
    sc.reset_before = 1'b1;
    list.push_back(sc);

    // Ranging sequence against the cryptography package
    sc = frame("sequence_128", 31, 2, 192 * 40 + 64);
    sc.sts_pulses = 128;
    list.push_back(sc);
    sc = frame("sequence_384_lane2", 127, 1, 192 * 40 + 128);
    sc.sts_pulses = 384;
    sc.message = 6;
    list.push_back(sc);
    sc = frame("sequence_4096", 127, 3, 192 * 45);
    sc.sts_pulses = 4096;
    list.push_back(sc);
    sc = frame("sequence_wrap", 31, 0, LeadUnits + 64);
    sc.sts_pulses = 256;
    sc.set_time = 1'b1;
    sc.time_start = TimeModulus - 192 * 8000;
    list.push_back(sc);
    sc = frame("sequence_underrun", 31, 3, 192 * 30);
    sc.sts_pulses = 128;
    sc.available = 1;
    list.push_back(sc);
    sc = frame("sequence_abort", 31, 1, 192 * 30);
    sc.sts_pulses = 512;
    sc.abort_after = 12000;
    list.push_back(sc);
    sc = frame("sequence_reset", 31, 1, 192 * 30);
    sc.sts_pulses = 256;
    sc.reset_after = 9000;
    list.push_back(sc);

    // Refused configurations
    sc = frame("config_sequence_step", 127, 0, 192 * 40);
    sc.sts_pulses = 200;
    sc.outcome = OUTCOME_CONFIG;
    list.push_back(sc);
    sc = frame("config_sequence_long", 127, 0, 192 * 40);
    sc.sts_pulses = 4096 + 128;
    sc.outcome = OUTCOME_CONFIG;
    list.push_back(sc);
    sc = frame("config_code_short", 30, 0, 192 * 40);
    sc.outcome = OUTCOME_CONFIG;
    list.push_back(sc);
    sc = frame("config_preamble_short", 127, 0, 192 * 40);
    sc.pre_symbols = 15;
    sc.outcome = OUTCOME_CONFIG;
    list.push_back(sc);

    // Longer payload after the errors
    sc = frame("payload_20", 31, 20, 192 * 50 + 64);
    sc.message = 3;
    list.push_back(sc);

    foreach (list[i]) run(list[i]);

    if (errors == 0) begin
      $display("TEST PASSED %s", TestName);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors, first: %s", TestName, errors, first_error);
      $fatal(1);
    end
  end

endmodule
