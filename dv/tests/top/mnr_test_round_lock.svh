// Loss of lock in a round message

class mnr_test_round_lock extends mnr_test_round_base;
  localparam int SLIPPED_MESSAGE = 1;
  localparam int PREAMBLE_SYMBOLS = 32;
  localparam int DATA_RECORD_PERIODS = 8;
  localparam int TAIL_SAMPLES = 4096;
  localparam int PREDICT_MARGIN_CLOCKS = 40;
  localparam int STATUS_PAYLOAD_OK = 2;
  localparam int STATUS_LOCK_LOST = 7;
  localparam int RECORD_LOCK_LOST = 15;

  string place = "sequence";
  real turns = 0.5;
  real step_ppm = 0.0;
  int offset = 1;
  int length = 16;

  function new(string name, mnr_tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    void'($value$plusargs("place=%s", place));
    void'($value$plusargs("turns=%f", turns));
    void'($value$plusargs("step_ppm=%f", step_ppm));
    void'($value$plusargs("offset=%d", offset));
    void'($value$plusargs("length=%d", length));
    if (!track_loops()) mnr_tb_log::fail("the loss of lock needs the tracking loops (+track=1)");
    if (place != "sequence" && place != "header" && place != "payload")
      mnr_tb_log::fail($sformatf("+place=%s is not sequence, header or payload", place));
    read_plan();
    if (place == "sequence" && sts_pulses == 0)
      mnr_tb_log::fail("a slip in the sequence needs +sts above 0");

    // The main instance initiates, so that its tracking probe sees the receive of the response
    initiator_unit = 0;
    pre_symbols = PREAMBLE_SYMBOLS;
    payload_len = length;
    connect();
    if (sts_pulses != 0) commit_keys($urandom());
    draw_distance();
    slipped_round();

    // A clean round must follow
    env.adc.channel.clear_steps();
    info("clean round after the loss");
    one_round(-1, "clean round");
  endtask

  // Sample of the response, counted from its launch, from which the carrier steps
  function longint slip_sample(mnr_model_pkg::mnr_model_frame frame);
    case (place)
      "sequence":
      return env.board.tx_model.sequence_start(
          frame
      ) + longint'(offset) * STS_PULSES_PER_BLOCK * STS_PULSE_SPACING;
      "header":
      return env.board.tx_model.header_start(
          frame
      ) + longint'(offset) * HEADER_PERIODS_PER_BIT * DATA_PERIOD_SAMPLES;
      default:
      return env.board.tx_model.payload_start(
          frame
      ) + longint'(offset) * DATA_RECORD_PERIODS * DATA_PERIOD_SAMPLES;
    endcase
  endfunction

  // Step the carrier of the response on the way to the initiator. The step is placed from the
  // clock in which the responder's DAC enable rises, so it can lie a few samples off the nominal
  // sample. The model runs on the stream that was driven, so that does not matter.
  task automatic place_slip();
    mnr_tb_env responder = side(1);
    mnr_model_pkg::mnr_model_frame frame = message_frame(1, SLIPPED_MESSAGE);
    real rate = step_ppm * 1.0e-6 * env.adc.channel.carrier_hz / mnr_tb_channel::SAMPLE_RATE_HZ;
    longint start;
    while (responder.dac.open_frame == null && !round_over) @(posedge responder.sys.clk);
    if (round_over) return;
    start = 3 * longint'(responder.dac.open_frame.first_cycle);
    env.adc.channel.add_phase_step(start + slip_sample(frame),
                                   start + env.board.tx_model.frame_samples(frame
                                   ) + longint'(TAIL_SAMPLES), turns, rate);
    info($sformatf(
         "response leaves the responder in its clock %0d, carrier steps by %0.3f turn and %0.1f ppm from %s sample %0d",
         responder.dac.open_frame.first_cycle,
         turns,
         step_ppm,
         place,
         slip_sample(
             frame
         )
         ));
  endtask

  task automatic slipped_round();
    logic [31:0] start_counts[2][NUM_COUNTERS];
    logic [31:0] counters[2];
    logic [31:0] irq[2];
    longint unsigned start_cycle;

    plan_round();
    info($sformatf(
         "%s round, L %0d, N %0d, P %0d, LENGTH %0d, distance %.4f samples, response slips in the %s",
         double_sided ? "double-sided" : "single-sided",
         code_len,
         pre_symbols,
         sts_pulses,
         payload_len,
         distance,
         place
         ));
    configure(0);
    configure(1);
    set_channel();
    for (int index = 0; index < 2; index++) begin
      mnr_tb_env target = side(index);
      target.read_counters(start_counts[index]);
      target.read(REG_COUNTER, counters[index]);
      round_base[index] = counters[index];
      target.dac.clear();
    end
    mnr_tb_track_log::clear();
    round_over = 0;
    fork
      place_slip();
    join_none
    run_both(round_clocks(), irq, start_cycle);
    round_over = 1;
    if (!irq[0][IRQ_ROUND_DONE] || !irq[1][IRQ_ROUND_DONE]) begin
      error($sformatf("slip: ROUND_DONE missing (IRQ_STATUS 0x%02h and 0x%02h)", irq[0], irq[1]));
      recover_both("slip");
      return;
    end
    env.wait_clocks(20);
    check_slipped(irq, start_counts);
    recover_both("slip");
  endtask

  // Compare the clocks of trk_ctl_lock_lost with the model's, both counted from the acquisition
  // load
  function void compare_losses(mnr_model_pkg::mnr_model_rx_result expected);
    string seen = "";
    string predicted = "";
    longint shift;
    bit same;
    if (mnr_tb_track_log::loads.size() == 0 || expected.load_clocks.size() == 0) begin
      error("slip: no acquisition load to count the losses of lock from");
      return;
    end
    shift = longint'(mnr_tb_track_log::loads[0].cycle) - expected.load_clocks[0];
    same  = mnr_tb_track_log::lock_losses.size() == expected.lock_loss_clocks.size();
    foreach (mnr_tb_track_log::lock_losses[n]) begin
      longint clock = longint'(mnr_tb_track_log::lock_losses[n]) - shift;
      seen = {seen, $sformatf(" %0d", clock)};
      if (n < expected.lock_loss_clocks.size() && clock != expected.lock_loss_clocks[n]) same = 0;
    end
    foreach (expected.lock_loss_clocks[n])
    predicted = {predicted, $sformatf(" %0d", expected.lock_loss_clocks[n])};
    info($sformatf(
         "slip: losses of lock in clocks%s, model%s",
         (seen == "") ? " none" : seen,
         (predicted == "") ? " none" : predicted
         ));
    if (!same) error("slip: the losses of lock differ from the model");
  endfunction

  // Bits 15:8 of record word 1 against the expected flags
  task automatic expect_flags(int index, int message, logic [7:0] flags, string what);
    mnr_test_record_t record;
    read_record(index, message, record);
    if (record.flags[15:8] != flags)
      error($sformatf(
            "%s, %s record %0d: flags 0x%02h, expected 0x%02h",
            what,
            (index == 0) ? "initiator" : "responder",
            message,
            record.flags[15:8],
            flags
            ));
  endtask

  task automatic check_slipped(logic [31:0] irq[2], logic [31:0] start_counts[2][NUM_COUNTERS]);
    mnr_model_pkg::mnr_model_rx_result expected;
    mnr_test_record_t response;
    logic [31:0] wanted_status;
    logic [31:0] status;
    logic [7:0] flags;
    logic [7:0] received = 8'h0D | 8'(sts_pulses != 0) << 4;
    int increments[NUM_COUNTERS];
    bit payload_loss = 0;
    bit failed;
    longint available;

    // Predict the initiator's receive of the response, short of the present
    find_response_window();
    available = longint'(env.sys.cycle) - longint'(rx_cycle) - longint'(PREDICT_MARGIN_CLOCKS);
    if (model_clocks > available) model_clocks = available;
    expected = model_at(delim_limit);
    info($sformatf(
         "slip: model %0d losses of lock, %0d sequence and %0d data records, header %s, %s, TS_VALID %0d",
         expected.lock_losses,
         expected.sequence_records,
         expected.data_records,
         string'(expected.header_done ? (expected.header_ok ? "good" : "bad") : "not decided"),
         string'(expected.tamper ? "TAMPER" : "no flag"),
         expected.ts_valid
         ));
    info($sformatf(
         "slip: %0d losses of lock from the initiator's tracking unit",
         mnr_tb_track_log::lock_losses.size()
         ));

    // The model ends at the header result, so a loss in the payload is taken from the tracking
    // unit's report, and one before the header from the model
    if (place == "payload") begin
      if (!expected.header_ok || expected.lock_lost)
        error("slip: the model does not receive a good header before the payload slip");
      if (mnr_tb_track_log::lock_losses.size() == 0)
        error("slip: no loss of lock in the payload, so the stimulus does not make the case");
      payload_loss = mnr_tb_track_log::lock_losses.size() != 0;
    end else begin
      if (!expected.lock_lost)
        error("slip: the model loses no lock before the header result on this stimulus");
      compare_losses(expected);
    end
    failed = !(expected.confirmed && expected.header_ok);

    // Record of the response against the model, and against RX_STATUS of the same receive
    flags  = expected.record_flags(payload_loss);
    expect_flags(0, SLIPPED_MESSAGE, flags, "slip");
    read_record(0, SLIPPED_MESSAGE, response);
    env.read(REG_RX_STATUS, status);
    info($sformatf(
         "slip: response record flags 0x%02h, stamp 0x%010h, RX_STATUS 0x%02h",
         response.flags[15:8],
         response.stamp,
         status[7:0]
         ));
    if (response.flags[RECORD_LOCK_LOST] != status[STATUS_LOCK_LOST])
      error($sformatf(
            "slip: record LOCK_LOST %0d and RX_STATUS.LOCK_LOST %0d differ",
            response.flags[RECORD_LOCK_LOST],
            status[STATUS_LOCK_LOST]
            ));
    wanted_status = {
      24'd0, flags[7], expected.ts_valid, flags[6:4], flags[3], flags[2], expected.confirmed
    };
    if (status[7:0] != wanted_status[7:0])
      error($sformatf("slip: RX_STATUS 0x%02h, expected 0x%02h", status[7:0], wanted_status[7:0]));
    if (expected.ts_valid) begin
      if (response.stamp != expected.timestamp)
        error($sformatf(
              "slip: record stamp 0x%010h, model 0x%010h", response.stamp, expected.timestamp));
      if (response.quality != expected.fp_power)
        error($sformatf(
              "slip: record quality 0x%08h, model 0x%08h", response.quality, expected.fp_power));
      if (response.angle[15:0] != 16'(expected.angle) ||
          response.angle[25:16] != TAP_WIDTH'(expected.fp_tap))
        error($sformatf(
              "slip: record word 3 0x%08h, model angle 0x%04h and tap %0d",
              response.angle,
              16'(expected.angle),
              expected.fp_tap
              ));
    end

    // Every other record
    expect_flags(0, 0, 8'h03, "slip");
    expect_flags(1, 0, received, "slip");
    expect_flags(1, 1, 8'h03, "slip");
    if (double_sided) begin
      expect_flags(0, 2, failed ? 8'h00 : 8'h03, "slip");
      expect_flags(1, 2, failed ? 8'h00 : received, "slip");
    end else begin
      expect_flags(0, 2, 8'h00, "slip");
      expect_flags(1, 2, 8'h00, "slip");
    end
    expect_flags(0, 3, 8'h00, "slip");
    expect_flags(1, 3, 8'h00, "slip");

    // Round status, interrupts and counters of the initiator
    if (failed)
      env.expect_reg(REG_ROUND_STATUS,
                     32'h4 | 32'(SLIPPED_MESSAGE) << 4 | 32'(CNT_HEADER_ERROR) << 8,
                     "slip, initiator: ROUND_STATUS");
    else
      env.expect_reg(REG_ROUND_STATUS, 32'h2 | 32'(messages() - 1) << 4,
                     "slip, initiator: ROUND_STATUS");
    if ((irq[0] & ~(32'h1 << IRQ_RX_TIMESTAMP)) != (32'h1 << IRQ_ROUND_DONE | 32'h1 << IRQ_ERROR))
      error($sformatf("slip, initiator: IRQ_STATUS 0x%02h without ROUND_DONE and ERROR", irq[0]));
    increments = '{default: 0};
    increments[CNT_LOCK_LOST] = int'(flags[7]);
    increments[CNT_HEADER_ERROR] = int'(failed);
    increments[CNT_PAYLOAD_ERROR] = int'(!failed && !flags[3]);
    increments[CNT_TAMPER] = int'(!failed && expected.tamper);
    increments[CNT_DELIM_TIMEOUT] = expected.delim_timeouts;
    env.expect_counters(start_counts[0], increments, "slip, initiator");

    // The responder completes, or waits in vain for the final message
    increments = '{default: 0};
    if (double_sided && failed) begin
      peer.expect_reg(REG_ROUND_STATUS, 32'h4 | 32'h2 << 4 | 32'(CNT_RX_TIMEOUT) << 8,
                      "slip, responder: ROUND_STATUS");
      increments[CNT_RX_TIMEOUT] = 1;
    end else
      peer.expect_reg(REG_ROUND_STATUS, 32'h2 | 32'(messages() - 1) << 4,
                      "slip, responder: ROUND_STATUS");
    peer.expect_counters(start_counts[1], increments, "slip, responder");
  endtask
endclass
