// Sequence keystream generator test

module mnr_sts_keystream_tb;
  import mnr_pkg::*;
  import mnr_aes128_pkg::*;
  import mnr_model_pkg::*;

  localparam string TestName = "sts_keystream";
  localparam longint WatchdogCycles = 2_000_000;
  localparam int NonceWidth = 96;
  localparam int PulseWidth = 13;
  localparam int PulsePeriodClocks = STS_PULSE_SPACING / NUM_LANES;
  localparam int FirstBitClocks = 23;
  localparam int SweepClocks = FirstBitClocks + 4;
  localparam int KeyWords = 4;
  localparam int NonceWords = 3;
  localparam logic [COUNTER_WIDTH-1:0] MessageBlocks = COUNTER_WIDTH'(STS_BLOCKS_PER_MESSAGE);

  `include "model_keystream_expected.svh"

  typedef enum {
    READY_OFF,
    READY_RATE,
    READY_BURST,
    READY_RANDOM
  } ready_mode_t;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b1;
  aes_key_t                     regs_sts_key;
  logic     [   NonceWidth-1:0] regs_sts_nonce;
  logic     [COUNTER_WIDTH-1:0] regs_sts_counter;
  logic                         seq_sts_capture = 1'b0;
  logic                         seq_sts_abort = 1'b0;
  logic                         client_sts_ready = 1'b0;
  logic                         sts_client_valid;
  logic                         sts_client_bit;
  logic     [   PulseWidth-1:0] sts_client_pulse;

  mnr_sts_keystream u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_sts_key    (regs_sts_key),
      .regs_sts_nonce  (regs_sts_nonce),
      .regs_sts_counter(regs_sts_counter),
      .seq_sts_capture (seq_sts_capture),
      .seq_sts_abort   (seq_sts_abort),
      .client_sts_ready(client_sts_ready),
      .sts_client_valid(sts_client_valid),
      .sts_client_bit  (sts_client_bit),
      .sts_client_pulse(sts_client_pulse)
  );

  always #5 clk = ~clk;

  // Key registers with their shadows, commit and stored counter
  logic write_key = 1'b0;
  logic write_nonce = 1'b0;
  logic write_base = 1'b0;
  logic [1:0] write_word = '0;
  logic [AXIL_DATA_WIDTH-1:0] write_data = '0;
  logic commit = 1'b0;
  logic advance = 1'b0;
  logic [COUNTER_WIDTH-1:0] counter_base;

  mnr_key u_key (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_key_write_key  (write_key),
      .regs_key_write_nonce(write_nonce),
      .regs_key_write_base (write_base),
      .regs_key_word       (write_word),
      .regs_key_data       (write_data),
      .regs_key_mask       ('1),
      .regs_key_commit     (commit),
      .seq_key_capture     (seq_sts_capture),
      .seq_key_advance     (advance),
      .seq_key_amount      (MessageBlocks),
      .key_sts_key         (regs_sts_key),
      .key_sts_nonce       (regs_sts_nonce),
      .key_sts_counter     (regs_sts_counter),
      .key_regs_base       (counter_base)
  );

  mnr_model_keystream model;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  string first_error = "";

  // Frame as seen by the monitor
  bit frame_active = 1'b0;
  aes_key_t frame_key;
  logic [NonceWidth-1:0] frame_nonce;
  logic [COUNTER_WIDTH-1:0] frame_counter;
  longint capture_cycle;
  longint first_valid_cycle;
  int expected_polarity[$];
  bit received[$];
  int taken = 0;
  int stalls = 0;
  int late_first_bits = 0;

  ready_mode_t ready_mode = READY_OFF;
  int rate_count = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (first_error == "") first_error = message;
      if (errors <= 10) $display("[sts] error at cycle %0d: %s", cycle, message);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED %s: watchdog expired after %0d cycles", TestName, cycle);
      $fatal(1);
    end
  end

  // Requests of the client
  always @(posedge clk) begin
    unique case (ready_mode)
      READY_OFF: client_sts_ready <= 1'b0;
      READY_BURST: client_sts_ready <= 1'b1;
      READY_RANDOM: client_sts_ready <= 1'($urandom_range(1, 0));
      READY_RATE: begin
        if (rate_count == 0) begin
          client_sts_ready <= 1'b1;
          rate_count <= PulsePeriodClocks - 1;
        end else begin
          rate_count <= rate_count - 1;
          if (sts_client_valid && client_sts_ready) client_sts_ready <= 1'b0;
        end
      end
      default: client_sts_ready <= 1'b0;
    endcase
  end

  // Check every transfer against the model and follow captures and aborts
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_active = 1'b0;
      if (sts_client_valid) check(1'b0, "bit offered in reset");
    end else begin
      if (sts_client_valid && !frame_active) begin
        check(1'b0, $sformatf("bit offered with no frame (pulse %0d)", sts_client_pulse));
      end
      if (sts_client_valid && frame_active && first_valid_cycle < 0) begin
        first_valid_cycle = cycle;
        if (cycle - capture_cycle != FirstBitClocks) late_first_bits++;
      end
      if (sts_client_valid && client_sts_ready && frame_active) begin
        if (taken >= STS_PULSES_MAX) begin
          check(1'b0, "bit offered beyond the last pulse of a message");
        end else begin
          check(sts_client_pulse == PulseWidth'(taken), $sformatf(
                "pulse index %0d, expected %0d", sts_client_pulse, taken));
          check((sts_client_bit ? -1 : 1) == expected_polarity[taken], $sformatf(
                "pulse %0d: bit %0d differs from the model", taken, sts_client_bit));
          received.push_back(sts_client_bit);
          taken++;
        end
      end
      if (client_sts_ready && !sts_client_valid && frame_active && taken > 0 &&
          taken < STS_PULSES_MAX) begin
        stalls++;
      end

      if (seq_sts_abort) begin
        frame_active = 1'b0;
      end else if (seq_sts_capture) begin
        frame_active = 1'b1;
        frame_key = regs_sts_key;
        frame_nonce = regs_sts_nonce;
        frame_counter = regs_sts_counter;
        capture_cycle = cycle;
        first_valid_cycle = -1;
        taken = 0;
        stalls = 0;
        received.delete();
        model.polarities(frame_key, frame_nonce, frame_counter, STS_PULSES_MAX, expected_polarity);
      end
    end
  end

  // Inputs change one step after the clock edge
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // Write the shadows one word a clock, word 0 holding the first bytes
  task automatic load_shadow(aes_key_t key, logic [NonceWidth-1:0] nonce,
                             logic [COUNTER_WIDTH-1:0] counter);
    for (int word = 0; word < KeyWords; word++) begin
      write_key  = 1'b1;
      write_word = 2'(word);
      write_data = key[AES_BLOCK_WIDTH-1-AXIL_DATA_WIDTH*word-:AXIL_DATA_WIDTH];
      tick();
    end
    write_key = 1'b0;
    for (int word = 0; word < NonceWords; word++) begin
      write_nonce = 1'b1;
      write_word  = 2'(word);
      write_data  = nonce[NonceWidth-1-AXIL_DATA_WIDTH*word-:AXIL_DATA_WIDTH];
      tick();
    end
    write_nonce = 1'b0;
    write_base  = 1'b1;
    write_data  = counter;
    tick();
    write_base = 1'b0;
  endtask

  task automatic advance_counter();
    advance = 1'b1;
    tick();
    advance = 1'b0;
  endtask

  task automatic commit_values(aes_key_t key, logic [NonceWidth-1:0] nonce,
                               logic [COUNTER_WIDTH-1:0] counter);
    load_shadow(key, nonce, counter);
    commit = 1'b1;
    tick();
    commit = 1'b0;
  endtask

  task automatic capture();
    seq_sts_capture = 1'b1;
    tick();
    seq_sts_capture = 1'b0;
  endtask

  task automatic abort();
    seq_sts_abort = 1'b1;
    tick();
    seq_sts_abort = 1'b0;
  endtask

  function automatic aes_key_t random_key();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic logic [NonceWidth-1:0] random_nonce();
    return {$urandom, $urandom, $urandom};
  endfunction

  // Wait for a number of transfers in the current frame
  task automatic wait_taken(string name, int count);
    longint limit = cycle + longint'(count) * (PulsePeriodClocks + 2) + 400;
    while (taken < count && cycle < limit) tick();
    check(taken >= count, $sformatf("%s: %0d of %0d bits arrived", name, taken, count));
  endtask

  task automatic finish_frame(string name, int count, bit expect_no_stall);
    wait_taken(name, count);
    ready_mode = READY_OFF;
    repeat (2) tick();
    check(late_first_bits == 0, $sformatf(
          "%s: first bit not %0d clocks after the capture", name, FirstBitClocks));
    if (expect_no_stall) begin
      check(stalls == 0, $sformatf("%s: %0d clocks waited after the first bit", name, stalls));
    end
    $display("[sts] %s: %0d bits, first bit %0d clocks after capture, %0d clocks waited", name,
             taken, first_valid_cycle - capture_cycle, stalls);
    late_first_bits = 0;
  endtask

  // Committed case from the cryptography package, at the sequence rate
  task automatic file_case();
    int mismatches = 0;
    commit_values(KEYSTREAM_KEY, KEYSTREAM_NONCE, KEYSTREAM_COUNTER);
    capture();
    ready_mode = READY_RATE;
    finish_frame("cryptography case at one request per 42 clocks", KEYSTREAM_PULSES, 1'b1);
    for (int p = 0; p < KEYSTREAM_PULSES; p++) begin
      if (received[p] != KEYSTREAM_BITS[p/STS_PULSES_PER_BLOCK][STS_PULSES_PER_BLOCK-1-
          p%STS_PULSES_PER_BLOCK])
        mismatches++;
    end
    check(received.size() >= KEYSTREAM_PULSES && mismatches == 0, $sformatf(
          "%0d bits differ from the cryptography package", mismatches));
    $display("[sts] %0d bits against the cryptography package, %0d mismatches", KEYSTREAM_PULSES,
             mismatches);
  endtask

  // A whole message in one burst, across the counter wrap, then nothing more
  task automatic full_message_burst();
    int extra = 0;
    commit_values(random_key(), random_nonce(), 32'hffff_fff0);
    capture();
    ready_mode = READY_BURST;
    wait_taken("whole message in a burst", STS_PULSES_MAX);
    for (int n = 0; n < 300; n++) begin
      tick();
      if (sts_client_valid) extra++;
    end
    ready_mode = READY_OFF;
    check(extra == 0, "bits offered after the last pulse of the message");
    check(stalls == 0, $sformatf("burst: %0d clocks waited after the first bit", stalls));
    $display("[sts] whole message of %0d bits from counter fffffff0, %0d clocks waited, %0d extra",
             taken, stalls, extra);
    tick();
  endtask

  task automatic random_case(string name, logic [COUNTER_WIDTH-1:0] counter, ready_mode_t mode,
                             int count, bit expect_no_stall);
    commit_values(random_key(), random_nonce(), counter);
    capture();
    ready_mode = mode;
    finish_frame(name, count, expect_no_stall);
  endtask

  // Capture in the clock of a commit takes the values from before it
  task automatic capture_with_commit();
    aes_key_t first_key = random_key();
    aes_key_t second_key = random_key();
    aes_key_t third_key = random_key();
    commit_values(first_key, random_nonce(), $urandom);
    repeat (3) tick();
    load_shadow(second_key, random_nonce(), $urandom);
    commit = 1'b1;
    seq_sts_capture = 1'b1;
    tick();
    commit = 1'b0;
    seq_sts_capture = 1'b0;
    check(frame_key == first_key, "capture in the commit clock: frame did not take the old key");
    ready_mode = READY_BURST;
    finish_frame("capture in the commit clock", 300, 1'b1);

    capture();
    check(frame_key == second_key, "next frame did not take the committed key");
    ready_mode = READY_BURST;
    finish_frame("next frame after the commit", 300, 1'b1);

    commit_values(third_key, random_nonce(), $urandom);
    capture();
    check(frame_key == third_key, "capture after a commit did not take the new key");
    ready_mode = READY_RATE;
    finish_frame("capture in the clock after a commit", 200, 1'b1);
  endtask

  // A second capture at every clock of the first block restarts the stream
  task automatic capture_sweep();
    aes_key_t second_key;
    for (int delay = 1; delay <= SweepClocks; delay++) begin
      second_key = random_key();
      commit_values(random_key(), random_nonce(), $urandom);
      load_shadow(second_key, random_nonce(), $urandom);
      commit = 1'b1;
      seq_sts_capture = 1'b1;
      tick();
      commit = 1'b0;
      seq_sts_capture = 1'b0;
      ready_mode = READY_BURST;
      repeat (delay - 1) tick();
      capture();
      check(frame_key == second_key, "restart did not take the committed key");
      finish_frame($sformatf("restart %0d clocks after a capture", delay), 160, 1'b1);
    end

    // Restart in the middle of a block at the sequence rate
    commit_values(random_key(), random_nonce(), $urandom);
    capture();
    ready_mode = READY_RATE;
    wait_taken("first frame of a restart at the sequence rate", 150);
    commit_values(random_key(), random_nonce(), $urandom);
    capture();
    finish_frame("restart at pulse 150 at the sequence rate", 200, 1'b1);
  endtask

  // Abort at every clock of the first block, then capture in the next clock
  task automatic abort_sweep();
    int offered;
    for (int delay = 0; delay <= SweepClocks; delay++) begin
      commit_values(random_key(), random_nonce(), $urandom);
      capture();
      ready_mode = READY_BURST;
      repeat (delay) tick();
      abort();
      check(!sts_client_valid, $sformatf("bit offered in the clock after an abort at %0d", delay));
      capture();
      finish_frame($sformatf("capture after an abort at clock %0d", delay + 1), 140, 1'b1);
    end

    // Abort wins over a capture in the same clock
    commit_values(random_key(), random_nonce(), $urandom);
    capture();
    ready_mode = READY_BURST;
    repeat (40) tick();
    seq_sts_abort   = 1'b1;
    seq_sts_capture = 1'b1;
    tick();
    seq_sts_abort = 1'b0;
    seq_sts_capture = 1'b0;
    offered = 0;
    for (int n = 0; n < 100; n++) begin
      tick();
      if (sts_client_valid) offered++;
    end
    ready_mode = READY_OFF;
    check(offered == 0, "abort with a capture in the same clock left the unit running");
    $display("[sts] abort together with a capture: idle for 100 clocks");

    // Abort in mid-stream at the sequence rate
    commit_values(random_key(), random_nonce(), $urandom);
    capture();
    ready_mode = READY_RATE;
    wait_taken("frame before a mid-stream abort", 200);
    abort();
    offered = 0;
    for (int n = 0; n < 200; n++) begin
      tick();
      if (sts_client_valid) offered++;
    end
    ready_mode = READY_OFF;
    check(offered == 0, "bits offered after a mid-stream abort");
    $display("[sts] abort at pulse %0d at the sequence rate: idle for 200 clocks", taken);
  endtask

  // Run one frame of a given length at the sequence rate and check its counter
  task automatic counter_frame(string name, logic [COUNTER_WIDTH-1:0] expected, int count);
    capture();
    check(frame_counter == expected, $sformatf(
          "%s: frame took counter %08h, expected %08h", name, frame_counter, expected));
    ready_mode = READY_RATE;
    finish_frame(name, count, 1'b1);
  endtask

  task automatic check_counter(string name, logic [COUNTER_WIDTH-1:0] expected);
    check(regs_sts_counter == expected, $sformatf(
          "%s: stored counter %08h, expected %08h", name, regs_sts_counter, expected));
    $display("[sts] %s: stored counter %08h", name, regs_sts_counter);
  endtask

  // Stored counter across frames, commits and advances
  task automatic counter_rules();
    logic [COUNTER_WIDTH-1:0] base = 32'hffff_fff0;
    logic [COUNTER_WIDTH-1:0] next_base;
    aes_key_t next_key = random_key();

    // Advance after a frame, across the counter wrap
    commit_values(random_key(), random_nonce(), base);
    counter_frame("counter: first frame", base, 130);
    advance_counter();
    check_counter("counter: advance after a frame", base + MessageBlocks);
    base = base + MessageBlocks;

    // A commit during a frame cancels that frame's advance
    capture();
    ready_mode = READY_RATE;
    wait_taken("counter: frame with a commit inside", 40);
    next_base = $urandom;
    load_shadow(next_key, random_nonce(), next_base);
    commit = 1'b1;
    tick();
    commit = 1'b0;
    check(frame_counter == base && frame_key != next_key,
          "counter: frame with a commit inside did not keep its own values");
    finish_frame("counter: frame with a commit inside", 120, 1'b1);
    advance_counter();
    check_counter("counter: advance after a commit inside the frame", next_base);
    base = next_base;
    counter_frame("counter: frame after the cancelled advance", base, 130);
    check(frame_key == next_key, "counter: frame after the commit did not take the new key");
    advance_counter();
    base = base + MessageBlocks;

    // A commit in the capture clock also cancels the advance
    next_base = $urandom;
    load_shadow(random_key(), random_nonce(), next_base);
    commit = 1'b1;
    seq_sts_capture = 1'b1;
    tick();
    commit = 1'b0;
    seq_sts_capture = 1'b0;
    check(frame_counter == base, "counter: capture in the commit clock took the new counter");
    ready_mode = READY_RATE;
    finish_frame("counter: capture in the commit clock", 130, 1'b1);
    advance_counter();
    check_counter("counter: advance after a capture in the commit clock", next_base);
    base = next_base;

    // A commit in the clock before the capture keeps the advance
    next_base = $urandom;
    commit_values(random_key(), random_nonce(), next_base);
    counter_frame("counter: capture in the clock after a commit", next_base, 130);
    advance_counter();
    check_counter("counter: advance after a capture following a commit", next_base + MessageBlocks);
    base = next_base + MessageBlocks;

    // A commit in the advance clock wins
    counter_frame("counter: frame before a commit in the advance clock", base, 130);
    next_base = $urandom;
    load_shadow(random_key(), random_nonce(), next_base);
    commit  = 1'b1;
    advance = 1'b1;
    tick();
    commit  = 1'b0;
    advance = 1'b0;
    check_counter("counter: commit in the advance clock", next_base);
    base = next_base;

    // A commit in the clock after the advance replaces the advanced counter
    counter_frame("counter: frame before a commit after the advance", base, 130);
    next_base = $urandom;
    load_shadow(random_key(), random_nonce(), next_base);
    advance_counter();
    commit = 1'b1;
    tick();
    commit = 1'b0;
    check_counter("counter: commit in the clock after the advance", next_base);
    base = next_base;

    // A frame without an advance leaves no advance for the next frame to lose
    counter_frame("counter: frame without a sequence", base, 10);
    next_base = $urandom;
    commit_values(random_key(), random_nonce(), next_base);
    counter_frame("counter: frame after a commit between frames", next_base, 130);
    advance_counter();
    check_counter("counter: advance after a commit between frames", next_base + MessageBlocks);
  endtask

  // Reset in mid-traffic, capture in the first clock after the release
  task automatic reset_in_traffic();
    int offered = 0;
    commit_values(random_key(), random_nonce(), $urandom);
    capture();
    ready_mode = READY_BURST;
    wait_taken("frame before the reset", 300);
    rst_n = 1'b0;
    repeat (3) begin
      tick();
      if (sts_client_valid) offered++;
    end
    rst_n = 1'b1;
    check(offered == 0, "bits offered in reset");
    capture();
    check(frame_key == '0 && frame_counter == '0, "registers not at their reset values");
    finish_frame("capture in the first clock after a reset", 300, 1'b1);
  endtask

  initial begin
    $display("[sts] building the model");
    model = new();
    #1 rst_n = 1'b0;
    repeat (3) tick();
    rst_n = 1'b1;

    file_case();
    full_message_burst();
    random_case("random key at one request per 42 clocks", $urandom, READY_RATE, 700, 1'b1);
    random_case("counter ffffffff at one request per 42 clocks", 32'hffff_ffff, READY_RATE, 400,
                1'b1);
    random_case("random backpressure", $urandom, READY_RANDOM, 1500, 1'b0);
    random_case("counter 0 in a burst", 32'h0000_0000, READY_BURST, 1024, 1'b1);
    capture_with_commit();
    capture_sweep();
    abort_sweep();
    counter_rules();
    reset_in_traffic();

    if (errors == 0) begin
      $display("[sts] %0d checks", checks);
      $display("TEST PASSED %s", TestName);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d of %0d checks failed, first: %s", TestName, errors, checks,
               first_error);
      $fatal(1);
    end
  end

endmodule
