// Viterbi decoder testbench

module mnr_viterbi_decode_tb;
  import mnr_pkg::*;
  import mnr_rx_viterbi_pkg::*;

  localparam int MAX_CLOCKS = 3_000_000;
  localparam int FRAME_CLOCK_LIMIT = 1_000_000;
  localparam int PAIR_SPACING = 85;
  localparam int MIN_SPACING = 63;
  localparam int DEPTH = 64;
  localparam int BIT_LATENCY = 99;
  localparam int FLUSH_AFTER_PAIR = 224;
  localparam int FLUSH_AFTER_END = 126;
  localparam int EARLY_SPACING = 20;
  localparam int AMPLITUDE = 16;
  localparam longint INFINITE_PENALTY = 64'd1 << 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  logic frame_end = 1'b0;
  logic abort = 1'b0;
  logic soft_valid = 1'b0;
  vit_soft_pair_t soft_pair = '0;
  logic busy;
  logic overrun;
  logic bit_valid;
  logic bit_value;
  logic bit_last;

  mnr_rx_viterbi u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_vit_start        (start),
      .ctl_vit_end          (frame_end),
      .ctl_vit_abort        (abort),
      .dem_vit_soft_valid_p0(soft_valid),
      .dem_vit_soft_p0      (soft_pair),
      .vit_ctl_busy         (busy),
      .vit_ctl_overrun      (overrun),
      .vit_pack_bit_valid   (bit_valid),
      .vit_pack_bit         (bit_value),
      .vit_pack_bit_last    (bit_last)
  );

  always #1 clk = ~clk;

  // Frame under test
  bit data_bits[$];
  int first_soft[$];
  int second_soft[$];

  // Observed at the ports
  int cycle = 0;
  int pair_cycles[$];
  int end_cycle;
  bit out_bits[$];
  int out_cycles[$];
  int out_lasts[$];
  int overruns = 0;
  int errors = 0;
  int restart_bits = 0;
  int early_pair = -1;
  int abort_cycle = -1;
  bit last_before = 1'b0;

  function automatic void begin_record();
    restart_bits += out_bits.size();
    pair_cycles = {};
    out_bits = {};
    out_cycles = {};
    out_lasts = {};
    overruns = 0;
    end_cycle = -1;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors < 30) $display("[viterbi] clock %0d: %s", cycle, message);
  endfunction

  // Port monitor
  always @(posedge clk) begin
    cycle++;
    if (!rst_n && (bit_valid || busy)) fail("output or busy in reset");

    // Begin a new record at a start. A bit in the clock of the start belongs to the old frame.
    if (rst_n && start) begin_record();
    if (rst_n && soft_valid) pair_cycles.push_back(cycle);
    if (rst_n && frame_end) end_cycle = cycle;
    if (rst_n && abort) abort_cycle = cycle;
    if (bit_valid && !(rst_n && start)) begin
      out_bits.push_back(bit_value);
      out_cycles.push_back(cycle);
      if (bit_last) out_lasts.push_back(out_bits.size() - 1);
    end else if (bit_last) begin
      fail("last without valid");
    end
    if (overrun) overruns++;
    if (last_before && busy) fail("busy after the last bit");
    last_before = bit_valid && bit_last;
  end

  initial begin
    #(2 * MAX_CLOCKS);
    $display("TEST FAILED viterbi_decode: watchdog after %0d clocks", MAX_CLOCKS);
    $fatal(1);
  end

  // K = 7 encoder, newest bit on the generator MSB, zero start
  function automatic void encode(input bit bits[$], output bit coded_first[$],
                                 output bit coded_second[$]);
    logic [6:0] window = '0;
    coded_first  = {};
    coded_second = {};
    foreach (bits[k]) begin
      window = {bits[k], window[6:1]};
      coded_first.push_back(^(window & 7'o171));
      coded_second.push_back(^(window & 7'o133));
    end
  endfunction

  // CRC-16 0x1021, one bit at a time, no reflection
  function automatic logic [15:0] crc_step(logic [15:0] crc, bit value);
    bit feedback = crc[15] ^ value;
    crc = {crc[14:0], 1'b0};
    if (feedback) crc ^= 16'h1021;
    return crc;
  endfunction

  // Payload bytes bit 0 first, frame check bit 15 first, six zero tail bits
  function automatic void build_frame(int bytes);
    logic [15:0] crc = 16'hFFFF;
    data_bits = {};
    for (int b = 0; b < bytes; b++) begin
      logic [7:0] value = 8'($urandom);
      for (int k = 0; k < 8; k++) begin
        data_bits.push_back(value[k]);
        crc = crc_step(crc, value[k]);
      end
    end
    for (int k = 15; k >= 0; k--) data_bits.push_back(crc[k]);
    repeat (6) data_bits.push_back(1'b0);
  endfunction

  // Any bits, then the tail
  function automatic void build_stream(int steps);
    data_bits = {};
    for (int k = 0; k < steps; k++) data_bits.push_back((k < steps - 6) ? 1'($urandom) : 1'b0);
  endfunction

  function automatic bit frame_check_ok(bit bits[$], int bytes);
    logic [15:0] crc = 16'hFFFF;
    logic [15:0] received;
    for (int k = 0; k < 8 * bytes; k++) crc = crc_step(crc, bits[k]);
    for (int k = 0; k < 16; k++) received[15-k] = bits[8*bytes+k];
    return crc == received;
  endfunction

  function automatic real gaussian();
    real u1 = (real'($urandom_range(1_000_000)) + 1.0) / 1_000_002.0;
    real u2 = real'($urandom_range(1_000_000)) / 1_000_001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic int quantize(real value);
    int level = $rtoi(value + 1000.5) - 1000;
    if (level > 31) return 31;
    if (level < -31) return -31;
    return level;
  endfunction

  // Soft values through a channel with noise of the given sigma
  function automatic void make_soft(real sigma);
    bit coded_first [$];
    bit coded_second[$];
    encode(data_bits, coded_first, coded_second);
    first_soft  = {};
    second_soft = {};
    foreach (coded_first[k]) begin
      first_soft.push_back(quantize((coded_first[k] ? -AMPLITUDE : AMPLITUDE) + sigma * gaussian()
                           ));
      second_soft.push_back(quantize((coded_second[k] ? -AMPLITUDE : AMPLITUDE) + sigma * gaussian()
                            ));
    end
  endfunction

  // Flip the sign of single soft values at scattered steps
  function automatic int flip_scattered(int gap_low, int gap_high);
    int flips = 0;
    for (
        int k = int'($urandom_range(gap_high, gap_low));
        k < first_soft.size() - 6;
        k += int'($urandom_range(gap_high, gap_low))
    ) begin
      if ($urandom % 2 == 1) first_soft[k] = -first_soft[k];
      else second_soft[k] = -second_soft[k];
      flips++;
    end
    return flips;
  endfunction

  // Soft values drawn uniformly, unrelated to the code
  function automatic void make_uniform(int steps, int low, int high);
    first_soft  = {};
    second_soft = {};
    data_bits   = {};
    for (int k = 0; k < steps; k++) begin
      first_soft.push_back(int'($urandom_range(high - low)) + low);
      second_soft.push_back(int'($urandom_range(high - low)) + low);
    end
  endfunction

  // Reference decoder with unbounded metrics and an infinite start penalty
  function automatic int branch_cost(bit coded, int value);
    int clamped = (value < -31) ? -31 : value;
    return coded ? 31 + clamped : 31 - clamped;
  endfunction

  function automatic void reference_decode(output bit decoded[$]);
    int steps = first_soft.size();
    longint metric[64];
    longint next[64];
    logic [63:0] decisions[$];
    decoded = {};
    foreach (metric[s]) metric[s] = (s == 0) ? 0 : INFINITE_PENALTY;
    for (int n = 0; n < steps; n++) begin
      logic [63:0] word;
      int best = 0;
      for (int s = 0; s < 64; s++) begin
        longint candidate[2];
        for (int p = 0; p < 2; p++) begin
          int previous = ((s << 1) & 63) | p;
          logic [6:0] window = {s[5], 6'(previous)};
          candidate[p] = metric[previous] + longint'(branch_cost(^(window & 7'o171), first_soft[n]))
              + longint'(branch_cost(^(window & 7'o133), second_soft[n]));
        end
        word[s] = candidate[1] < candidate[0];
        next[s] = word[s] ? candidate[1] : candidate[0];
      end
      metric = next;
      decisions.push_back(word);
      for (int s = 1; s < 64; s++) if (metric[s] < metric[best]) best = s;
      if (n >= DEPTH) begin
        int state = best;
        for (int k = n; k > n - DEPTH; k--) state = ((state << 1) & 63) | int'(decisions[k][state]);
        decoded.push_back(state[5]);
      end
    end
    if (steps > 0) begin
      int state = 0;
      int oldest = (steps > DEPTH) ? steps - DEPTH : 0;
      bit tail[$];
      for (int k = steps - 1; k >= oldest; k--) begin
        tail.push_front(state[5]);
        state = ((state << 1) & 63) | int'(decisions[k][state]);
      end
      foreach (tail[k]) decoded.push_back(tail[k]);
    end
  endfunction

  function automatic vit_soft_pair_t pair_at(int index);
    vit_soft_pair_t pair;
    pair.g0 = VIT_SOFT_WIDTH'(first_soft[index]);
    pair.g1 = VIT_SOFT_WIDTH'(second_soft[index]);
    return pair;
  endfunction

  task automatic wait_idle(string name);
    int waited = 0;
    while (busy && waited < FRAME_CLOCK_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (busy) fail($sformatf("%s: still busy after %0d clocks", name, waited));
    repeat (3) @(posedge clk);
  endtask

  // Drive the start, the pairs and the end
  task automatic drive_frame(int spacing_low, int spacing_high, int end_gap, int start_gap = 0);
    int steps = first_soft.size();
    start <= 1'b1;
    if (start_gap > 0) begin
      @(posedge clk);
      start <= 1'b0;
      repeat (start_gap - 1) @(posedge clk);
    end
    if (steps > 0) begin
      soft_valid <= 1'b1;
      soft_pair  <= pair_at(0);
    end
    if (steps == 1 && end_gap == 0) frame_end <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    soft_valid <= 1'b0;
    frame_end <= 1'b0;
    for (int k = 1; k < steps; k++) begin
      if (k == early_pair) repeat (EARLY_SPACING - 1) @(posedge clk);
      else repeat (int'($urandom_range(spacing_high, spacing_low)) - 1) @(posedge clk);
      soft_valid <= 1'b1;
      soft_pair  <= pair_at(k);
      if (k == steps - 1 && end_gap == 0) frame_end <= 1'b1;
      @(posedge clk);
      soft_valid <= 1'b0;
      frame_end  <= 1'b0;
      if (k % 2000 == 0) $display("[viterbi]   %0d of %0d steps sent", k, steps);
    end
    if (end_gap > 0 || steps <= 1) begin
      repeat (end_gap > 0 ? end_gap - 1 : 0) @(posedge clk);
      if (end_gap > 0 || steps == 0) begin
        frame_end <= 1'b1;
        @(posedge clk);
        frame_end <= 1'b0;
      end
    end
  endtask

  // Start a frame and send only its first pairs
  task automatic drive_partial(int pairs);
    start <= 1'b1;
    for (int k = 0; k < pairs; k++) begin
      if (k > 0) repeat (PAIR_SPACING - 1) @(posedge clk);
      soft_valid <= 1'b1;
      soft_pair  <= pair_at(k);
      @(posedge clk);
      start <= 1'b0;
      soft_valid <= 1'b0;
    end
  endtask

  task automatic wait_bits(int count);
    int waited = 0;
    while (out_bits.size() < count && waited < FRAME_CLOCK_LIMIT) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // Expect no bit after an abort
  task automatic expect_quiet(string name, int clocks);
    int late = 0;
    repeat (clocks) begin
      @(posedge clk);
      if (busy) fail($sformatf("%s: busy", name));
    end
    foreach (out_cycles[k]) if (out_cycles[k] > abort_cycle) late++;
    if (late != 0) fail($sformatf("%s: %0d bits came out", name, late));
    if (overruns != 0) fail($sformatf("%s: %0d overruns", name, overruns));
    $display("[viterbi] %s: idle and quiet for %0d clocks", name, clocks);
  endtask

  // Compare bits, last flag and timing
  task automatic check_frame(string name, bit want[$], bit check_timing);
    int steps = first_soft.size();
    int mismatches = 0;
    int last_due;
    if (out_bits.size() != want.size())
      fail($sformatf("%s: %0d bits out, expected %0d", name, out_bits.size(), want.size()));
    for (int k = 0; k < want.size() && k < out_bits.size(); k++) begin
      if (out_bits[k] != want[k]) begin
        mismatches++;
        if (mismatches <= 3)
          fail($sformatf("%s: bit %0d is %0d, expected %0d", name, k, out_bits[k], want[k]));
      end
    end
    if (mismatches > 0) fail($sformatf("%s: %0d bits differ", name, mismatches));
    if (steps > 0 && (out_lasts.size() != 1 || out_lasts[0] != steps - 1))
      fail($sformatf(
           "%s: %0d last flags, first on bit %0d",
           name,
           out_lasts.size(),
           out_lasts.size() > 0 ? out_lasts[0] : -1
           ));
    if (steps == 0 && out_lasts.size() != 0)
      fail($sformatf("%s: last flag in an empty frame", name));
    if (overruns != 0) fail($sformatf("%s: %0d overruns", name, overruns));
    if (check_timing && steps > 0 && steps <= DEPTH && out_cycles.size() == steps) begin
      last_due = pair_cycles[steps-1] + FLUSH_AFTER_PAIR;
      if (end_cycle + FLUSH_AFTER_END > last_due) last_due = end_cycle + FLUSH_AFTER_END;
      if (out_cycles[steps-1] > last_due)
        fail($sformatf(
             "%s: last bit at clock %0d, later than %0d", name, out_cycles[steps-1], last_due));
    end
    if (check_timing && steps > DEPTH && out_cycles.size() == steps) begin
      for (int m = 0; m < steps - DEPTH; m++) begin
        if (out_cycles[m] != pair_cycles[m+DEPTH] + BIT_LATENCY) begin
          fail($sformatf(
               "%s: bit %0d after %0d clocks, expected %0d",
               name,
               m,
               out_cycles[m] - pair_cycles[m+DEPTH],
               BIT_LATENCY
               ));
          break;
        end
      end
      last_due = pair_cycles[steps-1] + FLUSH_AFTER_PAIR;
      if (end_cycle + FLUSH_AFTER_END > last_due) last_due = end_cycle + FLUSH_AFTER_END;
      if (out_cycles[steps-1] != last_due)
        fail($sformatf(
             "%s: last bit at clock %0d, expected %0d", name, out_cycles[steps-1], last_due));
      for (int k = steps - DEPTH + 1; k < steps; k++)
      if (out_cycles[k] != out_cycles[k-1] + 1)
        fail($sformatf("%s: flushed bits not back to back", name));
    end
  endtask

  // Run one frame against the reference
  task automatic run_frame(string name, int spacing_low, int spacing_high, int end_gap,
                           bit expect_clean, int start_gap = 0);
    bit reference[$];
    int steps;
    int bit_errors = 0;
    steps = first_soft.size();
    reference_decode(reference);
    drive_frame(spacing_low, spacing_high, end_gap, start_gap);
    wait_idle(name);
    check_frame(name, reference, 1);
    foreach (data_bits[k]) if (k >= out_bits.size() || out_bits[k] != data_bits[k]) bit_errors++;
    if (expect_clean && bit_errors != 0)
      fail($sformatf("%s: %0d decoded bits wrong", name, bit_errors));
    if (data_bits.size() == 0)
      $display(
          "[viterbi] %s: %0d steps, %0d bits out, equal to the reference",
          name,
          steps,
          out_bits.size()
      );
    else
      $display(
          "[viterbi] %s: %0d steps, %0d bits out, %0d differ from the sent bits",
          name,
          steps,
          out_bits.size(),
          bit_errors
      );
  endtask

  initial begin
    automatic int seed = 1;
    int bytes;
    logic [15:0] check;
    bit reference[$];
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("[viterbi] seed %0d", seed);

    // Check the testbench CRC against the value for "123456789"
    check = 16'hFFFF;
    for (int c = 0; c < 9; c++) begin
      logic [7:0] character;
      character = 8'h31 + 8'(c);
      for (int b = 7; b >= 0; b--) check = crc_step(check, character[b]);
    end
    if (check != 16'h29B1) fail($sformatf("testbench CRC %h, expected 29B1", check));

    // Check the testbench encoder against its impulse response 11 10 11 11 00 01 11
    begin
      automatic bit impulse[$] = '{1, 0, 0, 0, 0, 0, 0};
      bit coded_first[$];
      bit coded_second[$];
      automatic string response = "";
      encode(impulse, coded_first, coded_second);
      foreach (coded_first[k])
      response = {response, $sformatf("%0d%0d ", coded_first[k], coded_second[k])};
      if (response != "11 10 11 11 00 01 11 ") fail({"testbench encoder response ", response});
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Decode error-free frames
    $display("[viterbi] clean frames");
    for (int k = 0; k < 8; k++) begin
      bytes = (k == 0) ? 0 : int'($urandom % 25);
      build_frame(bytes);
      make_soft(0.0);
      run_frame($sformatf("clean %0d bytes", bytes), PAIR_SPACING, PAIR_SPACING + 2, k % 3, 1);
      if (!frame_check_ok(out_bits, bytes))
        fail($sformatf("clean %0d bytes: frame check failed", bytes));
    end

    // Decode lengths around the depth
    $display("[viterbi] lengths around the depth");
    begin
      automatic int lengths[] = '{1, 5, 6, 7, 58, 63, 64, 65, 66, 70, 128, 129};
      foreach (lengths[k]) begin
        build_stream(lengths[k]);
        make_soft(0.0);
        run_frame($sformatf("%0d steps", lengths[k]), PAIR_SPACING, PAIR_SPACING, 1 + 7 * k, 1);
      end
    end

    // Correct sign errors at least 12 steps apart
    $display("[viterbi] scattered errors");
    for (int k = 0; k < 4; k++) begin
      int flips;
      bytes = 10 + int'($urandom % 20);
      build_frame(bytes);
      make_soft(0.0);
      flips = flip_scattered(12, 20);
      run_frame($sformatf("%0d bytes, %0d flipped soft values", bytes, flips), PAIR_SPACING,
                PAIR_SPACING + 3, 2, 1);
    end

    // Match the reference under noise
    $display("[viterbi] noise against the reference decoder");
    begin
      automatic real sigmas[] = '{6.0, 10.0, 10.0, 14.0, 20.0};
      foreach (sigmas[k]) begin
        bytes = 20 + int'($urandom % 30);
        build_frame(bytes);
        make_soft(sigmas[k]);
        run_frame($sformatf("%0d bytes, sigma %0.0f", bytes, sigmas[k]), PAIR_SPACING,
                  PAIR_SPACING + 2, 5, 0);
      end
    end

    // Match the reference on uniform soft values, with -32 and with many ties
    $display("[viterbi] uniform soft values");
    make_uniform(300, -32, 31);
    run_frame("uniform -32 to 31", PAIR_SPACING, PAIR_SPACING, 1, 0);
    make_uniform(300, -1, 1);
    run_frame("uniform -1 to 1", PAIR_SPACING, PAIR_SPACING, 1, 0);
    make_uniform(200, 0, 0);
    run_frame("all zero", PAIR_SPACING, PAIR_SPACING, 1, 0);

    // Decode at the minimum spacing, and after a start alone
    $display("[viterbi] minimum spacing");
    build_frame(12);
    make_soft(8.0);
    run_frame("spacing 63", MIN_SPACING, MIN_SPACING, 0, 0);
    build_frame(3);
    make_soft(0.0);
    run_frame("start 40 clocks before the first pair", PAIR_SPACING, PAIR_SPACING, 3, 1, 40);

    // Provoke overruns
    $display("[viterbi] overruns");
    build_stream(140);
    make_soft(0.0);
    drive_frame(MIN_SPACING - 1, MIN_SPACING - 1, 1);
    wait_idle("spacing 62");
    if (overruns == 0 || out_bits.size() + overruns != 140)
      fail($sformatf(
           "spacing 62: %0d bits and %0d overruns from 140 steps", out_bits.size(), overruns));
    if (out_lasts.size() != 1 || out_lasts[0] != out_bits.size() - 1) fail("spacing 62: last flag");
    $display("[viterbi] spacing 62: %0d bits out and %0d overruns from 140 steps", out_bits.size(),
             overruns);
    build_stream(90);
    make_soft(0.0);
    early_pair = 30;
    drive_frame(PAIR_SPACING, PAIR_SPACING, 1);
    early_pair = -1;
    wait_idle("early pair");
    if (overruns != 1 || out_bits.size() != 89)
      fail($sformatf(
           "early pair: %0d bits and %0d overruns from 90 steps", out_bits.size(), overruns));
    $display("[viterbi] pair %0d clocks after the previous one: %0d bits out and %0d overrun",
             EARLY_SPACING, out_bits.size(), overruns);
    overruns = 0;
    soft_valid <= 1'b1;
    @(posedge clk);
    soft_valid <= 1'b0;
    repeat (3) @(posedge clk);
    if (overruns != 1 || busy) fail("pair while idle: no overrun, or busy");
    $display("[viterbi] pair while idle: %0d overrun", overruns);

    // Restart in mid-frame with the first pair of the next frame
    $display("[viterbi] restarts");
    build_frame(20);
    make_soft(0.0);
    drive_partial(100);
    build_frame(15);
    make_soft(6.0);
    restart_bits = 0;
    run_frame("restart in mid-frame", PAIR_SPACING, PAIR_SPACING + 1, 0, 1);
    // Expect the bits of the last two steps to be lost in the traceback
    if (restart_bits != 100 - DEPTH - 2)
      fail($sformatf("%0d bits before the restart", restart_bits));

    // Restart during the flush and before it
    build_frame(12);
    make_soft(0.0);
    drive_frame(PAIR_SPACING, PAIR_SPACING, 1);
    wait_bits(first_soft.size() - 30);
    build_frame(9);
    make_soft(0.0);
    run_frame("restart during the flush", PAIR_SPACING, PAIR_SPACING, 1, 1);
    build_frame(12);
    make_soft(0.0);
    drive_frame(PAIR_SPACING, PAIR_SPACING, 0);
    repeat (20) @(posedge clk);
    build_frame(7);
    make_soft(0.0);
    run_frame("restart before the flush", PAIR_SPACING, PAIR_SPACING, 2, 1, 5);

    // Abort in mid-frame, with a pair, in the flush and with a start
    $display("[viterbi] aborts");
    build_frame(20);
    make_soft(0.0);
    drive_partial(90);
    repeat (50) @(posedge clk);
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    expect_quiet("abort in mid-frame", 300);
    build_frame(20);
    make_soft(0.0);
    drive_partial(90);
    repeat (PAIR_SPACING - 1) @(posedge clk);
    abort <= 1'b1;
    soft_valid <= 1'b1;
    soft_pair <= pair_at(90);
    @(posedge clk);
    abort <= 1'b0;
    soft_valid <= 1'b0;
    expect_quiet("abort with a pair", 300);
    build_frame(12);
    make_soft(0.0);
    drive_frame(PAIR_SPACING, PAIR_SPACING, 1);
    wait_bits(first_soft.size() - 20);
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    expect_quiet("abort in the flush", 300);
    abort <= 1'b1;
    start <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    start <= 1'b0;
    expect_quiet("abort with a start", 20);
    build_frame(5);
    make_soft(0.0);
    run_frame("after the aborts", PAIR_SPACING, PAIR_SPACING, 1, 1);

    // Reset in mid-frame, then start in the first clock after it
    $display("[viterbi] reset");
    build_frame(20);
    make_soft(0.0);
    drive_partial(120);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    build_frame(11);
    make_soft(4.0);
    rst_n <= 1'b1;
    run_frame("first clock after a reset", PAIR_SPACING, PAIR_SPACING + 2, 0, 1);

    // Decode an empty frame, and ignore an end with a start
    $display("[viterbi] empty frame and end with start");
    make_uniform(0, 0, 0);
    run_frame("empty frame", PAIR_SPACING, PAIR_SPACING, 10, 1);
    start <= 1'b1;
    frame_end <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    frame_end <= 1'b0;
    repeat (300) begin
      @(posedge clk);
      if (!busy) begin
        fail("end with start ended the frame");
        break;
      end
    end
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    expect_quiet("end with start ignored, then abort", 10);

    // Decode a frame of 1,023 bytes
    $display("[viterbi] long frame");
    build_frame(PAYLOAD_BYTES_MAX);
    make_soft(0.0);
    run_frame("1023 bytes", PAIR_SPACING, PAIR_SPACING + 1, 0, 1);
    if (!frame_check_ok(out_bits, PAYLOAD_BYTES_MAX)) fail("1023 bytes: frame check failed");

    if (errors != 0) begin
      $display("TEST FAILED viterbi_decode: %0d mismatches", errors);
      $fatal(1);
    end
    $display("TEST PASSED viterbi_decode");
    $finish;
  end

endmodule
