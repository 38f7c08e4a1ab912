// Receive result testbench

`include "mnr_tb_log.svh"

module mnr_rx_result_tb;
  import mnr_pkg::*;
  import mnr_rx_sts_pkg::*;

  localparam string TestName = "rx_result";
  localparam int RATE_WIDTH = 32;
  localparam int NEVER = -1;
  localparam int RUN_CLOCKS = 160;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Result collection under test
  logic [PAYLOAD_LENGTH_WIDTH:0] cfg_result_buf_len;
  logic seq_result_enable;
  logic seq_result_reacquire;
  mnr_rx_event_t ctl_result_event;
  logic [SYMBOL_COUNT_WIDTH-1:0] ctl_result_frames;
  logic ctl_result_unverified;
  logic delim_result_confirm;
  logic sts_result_start;
  logic acq_result_rate_load;
  logic [RATE_WIDTH-1:0] acq_result_carrier_rate;
  logic [RATE_WIDTH-1:0] trk_result_clock_rate;
  logic signed [15:0] trk_result_correction;
  logic agc_result_unverified;
  mnr_fp_result_t fp_result_data;
  mnr_header_result_t hdr_result_data;
  logic pay_result_done;
  logic pay_result_ok;
  logic chk_result_done;
  logic chk_result_late;
  logic chk_result_early;
  logic chk_result_weak;
  logic [TAP_WIDTH-1:0] chk_result_tap;
  logic [STS_POWER_WIDTH-1:0] chk_result_power;
  logic result_fp_known;
  logic result_dump_sequence;
  mnr_rx_event_t result_seq_event;
  mnr_rx_result_t result_seq_result;

  mnr_rx_result #(
      .RATE_WIDTH(RATE_WIDTH)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_result_buf_len     (cfg_result_buf_len),
      .seq_result_enable      (seq_result_enable),
      .seq_result_reacquire   (seq_result_reacquire),
      .ctl_result_event       (ctl_result_event),
      .ctl_result_frames      (ctl_result_frames),
      .ctl_result_unverified  (ctl_result_unverified),
      .delim_result_confirm   (delim_result_confirm),
      .sts_result_start       (sts_result_start),
      .acq_result_rate_load   (acq_result_rate_load),
      .acq_result_carrier_rate(acq_result_carrier_rate),
      .trk_result_clock_rate  (trk_result_clock_rate),
      .trk_result_correction  (trk_result_correction),
      .agc_result_unverified  (agc_result_unverified),
      .fp_result_data         (fp_result_data),
      .hdr_result_data        (hdr_result_data),
      .pay_result_done        (pay_result_done),
      .pay_result_ok          (pay_result_ok),
      .chk_result_done        (chk_result_done),
      .chk_result_late        (chk_result_late),
      .chk_result_early       (chk_result_early),
      .chk_result_weak        (chk_result_weak),
      .chk_result_tap         (chk_result_tap),
      .chk_result_power       (chk_result_power),
      .result_fp_known        (result_fp_known),
      .result_dump_sequence   (result_dump_sequence),
      .result_seq_event       (result_seq_event),
      .result_seq_result      (result_seq_result)
  );

  // Clocks of the inputs, counted from the first enabled clock
  typedef struct {
    string name;
    bit with_sequence;
    int fp_done;
    int check_done;
    bit check_late;
    int header_done;
    bit header_crc_ok;
    int payload_done;
    int lock_event;
    int enable_fall;
    int notch_mark;
  } scenario_t;

  // Outcome of one receive as the rules give it
  typedef struct {
    int ts_clock;
    int valid_clock;
    int header_end_clock;
    bit header_end_ok;
    bit header_ok;
    bit header_kept;
    bit payload_ok;
    bit lock_lost;
    bit unverified;
    bit sts_checked;
    int lock_count;
  } outcome_t;

  localparam logic [HEADER_FIELD_BITS-1:0] HeaderFields = 16'h0C2A;

  function automatic scenario_t base_scenario(string name);
    scenario_t setting;
    setting.name = name;
    setting.with_sequence = 0;
    setting.fp_done = 20;
    setting.check_done = NEVER;
    setting.check_late = 0;
    setting.header_done = 40;
    setting.header_crc_ok = 1;
    setting.payload_done = 100;
    setting.lock_event = NEVER;
    setting.enable_fall = NEVER;
    setting.notch_mark = NEVER;
    return setting;
  endfunction

  // Apply the loss rules of the specification to the input clocks
  function automatic outcome_t expect_outcome(scenario_t s);
    outcome_t o;
    int header_seen;
    bit lock_taken;
    o.ts_clock = NEVER;
    o.valid_clock = NEVER;
    o.header_end_clock = NEVER;
    o.header_end_ok = 0;
    o.header_ok = 0;
    o.header_kept = 0;
    o.payload_ok = 0;
    o.lock_lost = 0;
    o.unverified = 0;
    o.sts_checked = 0;
    o.lock_count = 0;

    // Timestamp group when the first path and any check are done
    o.ts_clock = s.with_sequence ? (s.fp_done > s.check_done ? s.fp_done : s.check_done) : s.fp_done;
    if (s.with_sequence && s.check_done == NEVER) o.ts_clock = NEVER;
    if (s.enable_fall != NEVER && o.ts_clock >= s.enable_fall) o.ts_clock = NEVER;

    // Header group without a loss
    header_seen = s.header_done;
    if (s.header_done != NEVER && !s.header_crc_ok) o.valid_clock = s.header_done;
    else if (s.payload_done != NEVER) o.valid_clock = s.payload_done;
    if (o.valid_clock != NEVER && o.ts_clock != NEVER && o.valid_clock < o.ts_clock)
      o.valid_clock = o.ts_clock;
    if (o.ts_clock == NEVER) o.valid_clock = NEVER;
    if (s.enable_fall != NEVER && o.valid_clock >= s.enable_fall) o.valid_clock = NEVER;
    o.header_end_clock = s.header_done;
    if (s.enable_fall != NEVER && o.header_end_clock >= s.enable_fall) o.header_end_clock = NEVER;
    o.header_end_ok = s.header_crc_ok;
    o.header_ok = s.header_crc_ok;
    if (o.header_end_clock == NEVER) o.header_end_ok = 0;
    o.header_kept = 1;
    o.payload_ok = s.header_crc_ok && s.payload_done != NEVER;

    // A loss counts while enabled in its clock and the header group is open
    lock_taken = s.lock_event != NEVER &&
        (s.enable_fall == NEVER || s.lock_event < s.enable_fall) &&
        (o.valid_clock == NEVER || s.lock_event <= o.valid_clock);
    if (lock_taken) begin
      o.lock_count = 1;
      o.lock_lost  = 1;
      o.payload_ok = 0;
      if (header_seen == NEVER || s.lock_event <= header_seen) begin
        int end_clock;

        // The header end waits for the timestamp group, or for a header result before it
        end_clock = s.lock_event;
        if (o.ts_clock == NEVER || o.ts_clock > s.lock_event) begin
          end_clock = o.ts_clock;
          if (header_seen != NEVER && (end_clock == NEVER || header_seen < end_clock))
            end_clock = header_seen;
          if (s.enable_fall != NEVER && end_clock != NEVER && end_clock >= s.enable_fall)
            end_clock = NEVER;
          if (end_clock != o.ts_clock) o.ts_clock = NEVER;
        end
        o.header_end_clock = end_clock;
        o.header_end_ok = 0;
        o.header_ok = 0;
        o.header_kept = 0;
        o.valid_clock = end_clock;
      end
    end
    if (o.ts_clock != NEVER) begin
      o.unverified  = s.notch_mark != NEVER && s.notch_mark <= o.ts_clock;
      o.sts_checked = s.with_sequence && !o.unverified;
    end
    return o;
  endfunction

  // Drive one receive and collect what the unit publishes
  int clock_index;
  int ts_seen;
  int valid_seen;
  int header_end_seen;
  bit header_end_ok_seen;
  int lock_count_seen;
  int enable_drop_at;
  mnr_rx_result_t ts_result;
  mnr_rx_result_t valid_result;

  task automatic drive_clock(scenario_t s);
    ctl_result_event = '0;
    ctl_result_event.lock_lost = clock_index == s.lock_event;
    delim_result_confirm = clock_index == 2;
    sts_result_start = s.with_sequence && clock_index == 2;
    ctl_result_unverified = s.notch_mark != NEVER && clock_index >= s.notch_mark;
    fp_result_data = '0;
    fp_result_data.done = clock_index == s.fp_done;
    fp_result_data.timestamp = TIME_WIDTH'(40'h12_3456_789A);
    chk_result_done = clock_index == s.check_done;
    chk_result_late = s.check_late;
    hdr_result_data = '0;
    hdr_result_data.done = clock_index == s.header_done;
    hdr_result_data.crc_ok = s.header_crc_ok;
    hdr_result_data.fields = HeaderFields;
    pay_result_done = clock_index == s.payload_done;
    pay_result_ok = 1'b1;
    if ((s.enable_fall != NEVER && clock_index >= s.enable_fall) ||
        (enable_drop_at != NEVER && clock_index >= enable_drop_at)) begin
      seq_result_enable = 1'b0;
    end
  endtask

  task automatic observe_clock();
    if (!seq_result_enable) return;
    if (result_seq_result.ts_valid) begin
      if (ts_seen != NEVER) mnr_tb_log::error(TestName, "second timestamp group");
      ts_seen   = clock_index;
      ts_result = result_seq_result;
    end
    if (result_seq_result.valid) begin
      if (valid_seen != NEVER) mnr_tb_log::error(TestName, "second header group");
      valid_seen   = clock_index;
      valid_result = result_seq_result;
    end
    if (result_seq_event.header_done) begin
      header_end_seen = clock_index;
      header_end_ok_seen = result_seq_event.header_ok;

      // The sequencer ends the receive on a failed header, so the enable falls
      if (!result_seq_event.header_ok) enable_drop_at = clock_index + 1;
    end
    if (result_seq_result.lock_lost_event) lock_count_seen++;
  endtask

  // Sample the outputs of each clock at its edge, before the registers move
  bit running = 1'b0;

  always @(posedge clk) begin
    if (running) observe_clock();
  end

  task automatic run_scenario(scenario_t s);
    outcome_t want;
    want = expect_outcome(s);
    mnr_tb_log::info(TestName, $sformatf("scenario %s", s.name));
    ts_seen = NEVER;
    valid_seen = NEVER;
    header_end_seen = NEVER;
    header_end_ok_seen = 0;
    lock_count_seen = 0;
    enable_drop_at = NEVER;
    ts_result = '0;
    valid_result = '0;

    // Enable and run
    @(negedge clk);
    seq_result_enable = 1'b1;
    running = 1'b1;
    for (clock_index = 0; clock_index < RUN_CLOCKS; clock_index++) begin
      drive_clock(s);
      @(negedge clk);
    end
    running = 1'b0;
    seq_result_enable = 1'b0;
    ctl_result_event = '0;
    fp_result_data = '0;
    hdr_result_data = '0;
    pay_result_done = 1'b0;
    chk_result_done = 1'b0;
    repeat (4) @(negedge clk);

    // Compare with the rules
    if (ts_seen != want.ts_clock)
      mnr_tb_log::error(
          TestName, $sformatf(
          "%s: timestamp group in clock %0d, expected %0d", s.name, ts_seen, want.ts_clock));
    if (valid_seen != want.valid_clock)
      mnr_tb_log::error(
          TestName, $sformatf(
          "%s: header group in clock %0d, expected %0d", s.name, valid_seen, want.valid_clock));
    if (header_end_seen != want.header_end_clock || header_end_ok_seen != want.header_end_ok)
      mnr_tb_log::error(TestName, $sformatf(
                        "%s: header end in clock %0d ok %0b, expected %0d ok %0b",
                        s.name,
                        header_end_seen,
                        header_end_ok_seen,
                        want.header_end_clock,
                        want.header_end_ok
                        ));
    if (lock_count_seen != want.lock_count)
      mnr_tb_log::error(
          TestName, $sformatf(
          "%s: LOCK_LOST counted %0d times, expected %0d", s.name, lock_count_seen, want.lock_count
          ));
    if (valid_seen != NEVER) begin
      if (valid_result.header_ok != want.header_ok || valid_result.payload_ok != want.payload_ok ||
          valid_result.lock_lost != want.lock_lost)
        mnr_tb_log::error(TestName, $sformatf(
                          "%s: HEADER_OK %0b PAYLOAD_OK %0b LOCK_LOST %0b, expected %0b %0b %0b",
                          s.name,
                          valid_result.header_ok,
                          valid_result.payload_ok,
                          valid_result.lock_lost,
                          want.header_ok,
                          want.payload_ok,
                          want.lock_lost
                          ));
      if (valid_result.header != (want.header_kept ? HeaderFields : '0))
        mnr_tb_log::error(TestName, $sformatf("%s: RX_HEADER 0x%04h", s.name, valid_result.header));
    end
    if (ts_seen != NEVER && (ts_result.unverified != want.unverified ||
                             ts_result.sts_checked != want.sts_checked))
      mnr_tb_log::error(TestName, $sformatf(
                        "%s: UNVERIFIED %0b STS_CHECKED %0b, expected %0b %0b",
                        s.name,
                        ts_result.unverified,
                        ts_result.sts_checked,
                        want.unverified,
                        want.sts_checked
                        ));
    if (ts_seen != NEVER && ts_result.tamper != (want.sts_checked && s.check_late))
      mnr_tb_log::error(TestName, $sformatf("%s: TAMPER %0b", s.name, ts_result.tamper));
    mnr_tb_log::info(TestName, $sformatf(
                     "%s: timestamp %0d, header group %0d, header end %0d, LOCK_LOST %0d, %0d errors so far",
                     s.name,
                     ts_seen,
                     valid_seen,
                     header_end_seen,
                     lock_count_seen,
                     mnr_tb_log::error_count
                     ));
  endtask

  // Return to acquisition after a header error, then a second frame
  // Frame 1 publishes its timestamp in clock 20 and fails its header in clock
  // 40, with a notch mark and a late loss of lock. The return in clock 41 must
  // publish nothing and carry nothing over, and frame 2 is received whole.
  localparam int ReturnClock = 41;

  int return_ts[$];
  int return_valid[$];
  int return_lock_events;
  mnr_rx_result_t return_last_ts;
  mnr_rx_result_t return_last_valid;
  bit returning = 1'b0;

  function automatic string clock_list(int clocks[$]);
    string text = "";
    foreach (clocks[k]) text = {text, (k == 0) ? "" : " ", $sformatf("%0d", clocks[k])};
    return (clocks.size() == 0) ? "none" : text;
  endfunction

  always @(posedge clk) begin
    if (returning && seq_result_enable) begin
      if (result_seq_result.ts_valid) begin
        return_ts.push_back(clock_index);
        return_last_ts = result_seq_result;
      end
      if (result_seq_result.valid) begin
        return_valid.push_back(clock_index);
        return_last_valid = result_seq_result;
      end
      if (result_seq_result.lock_lost_event) return_lock_events++;
    end
  end

  task automatic run_return();
    string ts_text;
    string valid_text;
    mnr_tb_log::info(TestName, "scenario header_error_return");
    return_ts.delete();
    return_valid.delete();
    return_lock_events = 0;

    // Drive both frames
    @(negedge clk);
    seq_result_enable = 1'b1;
    returning = 1'b1;
    for (clock_index = 0; clock_index < RUN_CLOCKS; clock_index++) begin
      ctl_result_event = '0;
      ctl_result_event.lock_lost = clock_index == ReturnClock;
      seq_result_reacquire = clock_index == ReturnClock;
      delim_result_confirm = clock_index == 2 || clock_index == 60;
      ctl_result_unverified = clock_index >= 10 && clock_index <= ReturnClock;
      fp_result_data = '0;
      fp_result_data.done = clock_index == 20 || clock_index == 80;
      fp_result_data.timestamp = TIME_WIDTH'(40'h12_3456_789A);
      hdr_result_data = '0;
      hdr_result_data.done = clock_index == 40 || clock_index == 100;
      hdr_result_data.crc_ok = clock_index != 40;
      hdr_result_data.fields = HeaderFields;
      pay_result_done = clock_index == 120;
      pay_result_ok = 1'b1;
      @(negedge clk);
    end
    returning = 1'b0;
    seq_result_enable = 1'b0;
    seq_result_reacquire = 1'b0;
    ctl_result_event = '0;
    ctl_result_unverified = 1'b0;
    fp_result_data = '0;
    hdr_result_data = '0;
    pay_result_done = 1'b0;
    repeat (4) @(negedge clk);

    // Compare with the rules
    ts_text = clock_list(return_ts);
    valid_text = clock_list(return_valid);
    if (return_ts.size() != 2 || return_ts[0] != 20 || return_ts[1] != 80)
      mnr_tb_log::error(
          TestName, {"header_error_return: timestamp groups in clocks ", ts_text, ", expected 20 80"
          });
    if (return_valid.size() != 2 || return_valid[0] != 40 || return_valid[1] != 120)
      mnr_tb_log::error(
          TestName, {
          "header_error_return: header groups in clocks ", valid_text, ", expected 40 120"});
    if (return_lock_events != 0)
      mnr_tb_log::error(TestName, $sformatf(
                        "header_error_return: LOCK_LOST counted %0d times", return_lock_events));
    if (return_last_ts.unverified)
      mnr_tb_log::error(TestName, "header_error_return: UNVERIFIED carried into the second frame");
    if (!return_last_valid.header_ok || !return_last_valid.payload_ok ||
        return_last_valid.lock_lost)
      mnr_tb_log::error(TestName, $sformatf(
                        "header_error_return: HEADER_OK %0b PAYLOAD_OK %0b LOCK_LOST %0b",
                        return_last_valid.header_ok,
                        return_last_valid.payload_ok,
                        return_last_valid.lock_lost
                        ));
    mnr_tb_log::info(TestName, $sformatf(
                     "header_error_return: timestamps %s, header groups %s, %0d errors so far",
                     ts_text,
                     valid_text,
                     mnr_tb_log::error_count
                     ));
  endtask

  initial begin
    scenario_t setting;
    mnr_tb_log::test_name = TestName;
    cfg_result_buf_len = '1;
    seq_result_enable = 1'b0;
    seq_result_reacquire = 1'b0;
    ctl_result_event = '0;
    ctl_result_frames = 13'd40;
    ctl_result_unverified = 1'b0;
    delim_result_confirm = 1'b0;
    sts_result_start = 1'b0;
    acq_result_rate_load = 1'b0;
    acq_result_carrier_rate = '0;
    trk_result_clock_rate = '0;
    trk_result_correction = '0;
    agc_result_unverified = 1'b0;
    fp_result_data = '0;
    hdr_result_data = '0;
    pay_result_done = 1'b0;
    pay_result_ok = 1'b0;
    chk_result_done = 1'b0;
    chk_result_late = 1'b0;
    chk_result_early = 1'b0;
    chk_result_weak = 1'b0;
    chk_result_tap = '0;
    chk_result_power = '0;
    mnr_tb_log::info(TestName, "reset");
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;

    // Frames without a loss
    setting = base_scenario("clean");
    run_scenario(setting);

    setting = base_scenario("header_error");
    setting.header_crc_ok = 0;
    run_scenario(setting);

    // A loss before the header result ends the header at once
    setting = base_scenario("loss_in_sequence");
    setting.with_sequence = 1;
    setting.check_done = 80;
    setting.header_done = 90;
    setting.payload_done = 120;
    setting.lock_event = 30;
    run_scenario(setting);

    setting = base_scenario("loss_in_sequence_header_first");
    setting.with_sequence = 1;
    setting.check_done = 80;
    setting.header_done = 60;
    setting.lock_event = 30;
    run_scenario(setting);

    setting = base_scenario("loss_in_sequence_tamper");
    setting.with_sequence = 1;
    setting.check_done = 80;
    setting.check_late = 1;
    setting.header_done = 90;
    setting.lock_event = 79;
    run_scenario(setting);

    setting = base_scenario("loss_before_first_path");
    setting.fp_done = 50;
    setting.header_done = 60;
    setting.lock_event = 30;
    run_scenario(setting);

    setting = base_scenario("loss_in_sequence_with_check_in_clock");
    setting.with_sequence = 1;
    setting.check_done = 30;
    setting.lock_event = 30;
    run_scenario(setting);

    setting = base_scenario("loss_in_header");
    setting.lock_event = 32;
    run_scenario(setting);

    setting = base_scenario("loss_with_header_result");
    setting.lock_event = 40;
    run_scenario(setting);

    setting = base_scenario("loss_with_failed_header_result");
    setting.header_crc_ok = 0;
    setting.lock_event = 40;
    run_scenario(setting);

    // A loss after a good header ends the frame with the payload
    setting = base_scenario("loss_in_payload");
    setting.lock_event = 41;
    run_scenario(setting);

    setting = base_scenario("loss_with_payload_result");
    setting.lock_event = 100;
    run_scenario(setting);

    setting = base_scenario("loss_after_header_group");
    setting.lock_event = 101;
    run_scenario(setting);

    // The enable falls in the clock of the passed loss
    setting = base_scenario("loss_with_enable_low");
    setting.enable_fall = 32;
    setting.lock_event = 32;
    run_scenario(setting);

    // Notch request marks before and after the timestamp group
    setting = base_scenario("notch_mark_with_sequence");
    setting.with_sequence = 1;
    setting.check_done = 30;
    setting.check_late = 1;
    setting.notch_mark = 10;
    run_scenario(setting);

    setting = base_scenario("notch_mark_after_timestamp");
    setting.with_sequence = 1;
    setting.check_done = 30;
    setting.notch_mark = 31;
    run_scenario(setting);

    // A header error inside the window returns to acquisition
    run_return();

    mnr_tb_log::finish();
  end

endmodule
