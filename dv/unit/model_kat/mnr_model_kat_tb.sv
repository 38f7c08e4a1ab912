// Model known-answer test

module mnr_model_kat_tb;

  import mnr_pkg::*;
  import mnr_model_pkg::*;

  `include "model_keystream_expected.svh"

  localparam int WATCHDOG_CLOCKS = 10000;

  logic clk = 0;
  int clocks = 0;
  int checks = 0;
  int failures = 0;
  string first_failure = "";

  always #1 clk = ~clk;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG_CLOCKS) begin
      $display("TEST FAILED model_kat: watchdog after %0d clocks", clocks);
      $fatal(1);
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (first_failure == "") first_failure = what;
      $display("[model_kat] FAIL %s", what);
    end
  endfunction

  // Compare package constants with the air tables
  task automatic test_package();
    for (int i = 0; i < DELIM_SYMBOLS; i++)
      check(DELIM_NEGATIVE[i] == (MODEL_DELIM[i] < 0), $sformatf("DELIM_NEGATIVE bit %0d", i));
    for (int k = 0; k < DATA_PULSES; k++)
      check(SPREAD_NEGATIVE[k] == (MODEL_SPREAD[k] < 0), $sformatf("SPREAD_NEGATIVE bit %0d", k));
    check(CRC_POLY == 16'h1021 && HEADER_CRC_INIT == 16'hFFFF && PAYLOAD_CRC_INIT == 16'hFFFF,
          "CRC constants");
    check(CONV_G0 == 7'o171 && CONV_G1 == 7'o133, "encoder generators");
    check(TX_LEAD_CLOCKS == MODEL_LEAD_CLOCKS && TX_ARM_CLOCKS == MODEL_ARM_CLOCKS,
          "transmit lead");
    check(PULSE_GROUP_DELAY_UNITS == UNITS_PER_SAMPLE * MODEL_PULSE_PEAK, "group delay");
    $display("[model_kat] package constants checked");
  endtask

  // CRC values from polynomial division
  // The frame check values were computed with Python's binascii.crc_hqx from
  // 0xFFFF over each byte reversed, because the air sends bit 0 first.
  task automatic test_crc();
    byte unsigned digits[$] = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    byte unsigned pair  [$] = '{8'hA5, 8'h3C};
    byte unsigned none  [$];
    check(mnr_model_crc::header(16'h0000) == 16'h1D0F, "header CRC of 0x0000");
    check(mnr_model_crc::header(16'h0123) == 16'h5617, "header CRC of 0x0123");
    check(mnr_model_crc::header(16'h3FFF) == 16'h3063, "header CRC of 0x3FFF");
    check(mnr_model_crc::header(16'h02A5) == 16'hB740, "header CRC of 0x02A5");
    check(mnr_model_crc::payload(digits) == 16'h89F6, "frame check of '123456789'");
    check(mnr_model_crc::payload(pair) == 16'h085B, "frame check of A5 3C");
    check(mnr_model_crc::payload(none) == 16'hFFFF, "frame check of no bytes");
    $display("[model_kat] CRC checked");
  endtask

  // Impulse response of the encoder
  task automatic test_encoder();
    bit input_bits[$] = '{1, 0, 0, 0, 0, 0, 0, 0};
    bit coded[$];
    bit expected[$] = '{1, 1, 1, 0, 1, 1, 1, 1, 0, 0, 0, 1, 1, 1, 0, 0};
    mnr_model_encoder::encode(input_bits, coded);
    check(coded == expected, "encoder impulse response");
    $display("[model_kat] encoder checked");
  endtask

  // Single impulse through the FIR
  task automatic test_fir();
    mnr_model_tx tx = new();
    int expected[16] = '{0, 0, 0, 0, 0, 0, 0, 8, 0, -38, -63, -38, 0, 8, 0, 0};
    tx.impulse = new[16];
    foreach (tx.impulse[n]) tx.impulse[n] = 0;
    tx.impulse[7] = -1;
    tx.shape();
    foreach (expected[n]) check(int'(tx.shaped[n]) == expected[n], $sformatf("FIR output %0d", n));
    $display("[model_kat] FIR checked");
  endtask

  // Delimiter metric against ones, delimiter and silence
  task automatic test_delimiter_metric();
    longint decisions[$];
    longint peak = 0;
    int peak_at = -1;
    longint others = 0;
    repeat (12) decisions.push_back(1);
    for (int i = 0; i < DELIM_SYMBOLS; i++) decisions.push_back(longint'(MODEL_DELIM[i]));
    repeat (12) decisions.push_back(0);
    foreach (decisions[s]) begin
      longint metric = mnr_model_air::delimiter_metric(decisions, s);
      if (metric > peak) begin
        peak = metric;
        peak_at = s;
      end
    end
    foreach (decisions[s]) begin
      longint metric = mnr_model_air::delimiter_metric(decisions, s);
      if (s != peak_at && s >= DELIM_SYMBOLS - 1 && (metric > others || -metric > others))
        others = (metric < 0) ? -metric : metric;
    end
    check(peak == 8 && peak_at == 19, $sformatf("delimiter peak %0d at %0d", peak, peak_at));
    check(others <= 2, $sformatf("delimiter sidelobe %0d", others));
    $display("[model_kat] delimiter metric checked");
  endtask

  // AES-128 and the keystream
  task automatic test_aes();
    mnr_model_aes aes = new();
    mnr_model_keystream keystream = new();
    int polarity[$];
    check(aes.sbox[8'h00] == 8'h63 && aes.sbox[8'h53] == 8'hED, "S-box entries");
    check(aes.encrypt(128'h000102030405060708090a0b0c0d0e0f, 128'h00112233445566778899aabbccddeeff
          ) == 128'h69c4e0d86a7b0430d8cdb78070b4c55a, "AES-128 known answer");
    keystream.polarities(KEYSTREAM_KEY, KEYSTREAM_NONCE, KEYSTREAM_COUNTER, KEYSTREAM_PULSES,
                         polarity);
    for (int p = 0; p < KEYSTREAM_PULSES; p++) begin
      int expected = (KEYSTREAM_BITS[p/128][127-(p%128)] == 1'b1) ? -1 : 1;
      if (polarity[p] != expected) begin
        check(0, $sformatf("keystream pulse %0d", p));
        break;
      end
    end
    check(polarity.size() == KEYSTREAM_PULSES, "keystream length");
    $display("[model_kat] AES and keystream checked against %0d reference bits", KEYSTREAM_PULSES);
  endtask

  // Conditioning and derotation of simple inputs
  task automatic test_front();
    mnr_model_frame frame = new();
    mnr_model_conditioner dc;
    mnr_model_conditioner blank;
    mnr_model_derotator derotator = new(32'sh4000_0000);
    mnr_iq8_t [NUM_LANES-1:0] raw;
    mnr_iq8_t [NUM_LANES-1:0] out;
    mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] pair;
    mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] turned;

    // Remove a constant offset
    frame.cfg.dc_shift = 4;
    dc = new(frame.cfg);
    foreach (raw[l]) raw[l] = '{i: 8'sd10, q: -8'sd4};
    out = dc.run(raw);
    check(out[0].i == 10 && out[2].q == -4, "DC removal starts from zero");
    out = dc.run(raw);
    check(out[0].i == 8 && out[0].q == -3, "DC removal after one clock");
    repeat (300) out = dc.run(raw);
    check(out[1].i == 0 && out[1].q == 0, "DC removal converges");

    // Blank a pulse and its hold
    frame.cfg.dc_enable = 0;
    frame.cfg.blank_level = 50;
    frame.cfg.blank_hold = 2;
    blank = new(frame.cfg);
    raw = '0;
    raw[1].i = 8'sd60;
    raw[2].i = 8'sd5;
    out = blank.run(raw);
    check(out[1].i == 0 && out[2].i == 0, "blanked sample and hold");
    raw = '0;
    raw[0].i = 8'sd7;
    raw[1].i = 8'sd9;
    out = blank.run(raw);
    check(out[0].i == 0 && out[1].i == 9, "hold ends after two samples");
    frame.cfg.blank_level = 0;
    blank = new(frame.cfg);
    raw[0].i = -8'sd128;
    out = blank.run(raw);
    check(out[0].i == -8'sd127 && blank.clipped[0] && !blank.clipped[1],
          "requantization and clip flag");

    // Rotate by a quarter turn per sample
    pair = '0;
    foreach (pair[a, l]) pair[a][l].i = 8'sd100;
    turned = derotator.run(pair);
    check(turned[0][0].i == 100 && turned[0][0].q == 0, "derotator lane 0");
    check(turned[1][1].i == 0 && turned[1][1].q == -100, "derotator lane 1");
    check(turned[0][2].i == -100 && turned[0][2].q == 0, "derotator lane 2");
    turned = derotator.run(pair);
    check(turned[0][0].i == 0 && turned[0][0].q == 100, "derotator phase advance");
    $display("[model_kat] conditioning and derotation checked");
  endtask

  // Launch, lateness and timestamp
  task automatic test_tx_timing();
    mnr_model_tx tx = new();
    mnr_model_frame frame = new();
    mnr_model_dac_clock_t clocks[$];
    logic [TIME_WIDTH-1:0] now = 40'hFF_FFFF_FF40;
    logic [TIME_WIDTH-1:0] launch;

    frame.cfg.code_len = 31;
    frame.cfg.pre_symbols = 16;
    frame.cfg.tx_ant_delay = 16'd100;
    repeat (31) frame.code.push_back(1);
    check(tx.frame_samples(frame) == 45344, "frame length, L = 31, N = 16, no payload");
    check(tx.is_late(now, mnr_model_math::time_add(now, 2687)), "late at 2687 units");
    check(!tx.is_late(now, mnr_model_math::time_add(now, 2688)), "on time at 2688 units");
    check(tx.is_late(now, mnr_model_math::time_add(now, longint'(1) << 39)), "late at 2^39 ahead");
    check(!tx.is_late(now, mnr_model_math::time_add(now, (longint'(1) << 39) - 1)),
          "on time below 2^39");

    // Delayed launch across the wrap
    frame.cfg.tx_delayed = 1;
    frame.cfg.tx_time = 40'h00_0000_0A40;
    launch = tx.launch_time(frame, now);
    check(tx.tx_timestamp(frame, launch) == 40'h00_0000_0A40 + 64 * 248 * 24 + 192 + 100,
          "transmit timestamp");
    tx.predict_tx_samples(frame, now, clocks);
    check(clocks.size() > 0 && clocks[0].time_base == 40'h00_0000_09C0,
          "first DAC clock across the wrap");
    check(clocks.size() > 0 && clocks[0].sample[1].i == 0 && clocks[0].sample[2].i == -8,
          "first pulse lane");
    check(clocks.size() > 0 && clocks[1].sample[1].i == 38 && clocks[1].sample[2].i == 63,
          "first pulse peak");

    // Immediate launch
    frame.cfg.tx_delayed = 0;
    check(tx.launch_time(frame, now) == mnr_model_math::time_add(now, 2688),
          "immediate launch time");
    $display("[model_kat] transmit timing checked");
  endtask

  // Placement of the header pulses
  task automatic test_tx_frame();
    mnr_model_tx tx = new();
    mnr_model_frame frame = new();
    bit header[$];
    longint start;
    int pulses = 0;
    frame.cfg.code_len = 31;
    frame.cfg.pre_symbols = 16;
    frame.cfg.tx_header = 16'hC123;
    for (int k = 0; k < 31; k++) frame.code.push_back((k % 3 == 0) ? -1 : 1);
    tx.impulses(frame);
    tx.header_bits(frame, header);
    start = tx.header_start(frame);
    check(header[14] == 0 && header[15] == 0, "reserved header bits sent as zero");
    for (int b = 0; b < HEADER_BITS; b++) begin
      for (int k = 0; k < DATA_PULSES; k++) begin
        longint n = start + b * 1024 + SAMPLES_PER_ELEMENT * k;
        if (int'(tx.impulse[n]) != (header[b] ? -1 : 1) * MODEL_SPREAD[k])
          check(0, $sformatf("header bit %0d pulse %0d", b, k));
      end
    end
    for (longint n = 0; n < 248 * 16; n++) if (tx.impulse[n] != 0) pulses++;
    check(pulses == 31 * 16, "preamble pulse count");
    check(tx.impulse[248*16] == -tx.impulse[0] && tx.impulse[248*17] == tx.impulse[0],
          "delimiter signs");
    for (longint n = 248 * 24; n < start; n++) if (tx.impulse[n] != 0) check(0, "silent guard");
    $display("[model_kat] transmit frame checked");
  endtask

  // Register side effects
  task automatic test_registers();
    mnr_model_regs regs = new();
    logic [31:0] data;
    mnr_events_t events = '0;
    check(regs.read(REG_ID, data) == RESP_OKAY && data == 32'h4D4E5255, "ID");
    check(regs.read(REG_PRE_SYMBOLS, data) == RESP_OKAY && data == 64, "PRE_SYMBOLS reset");
    check(regs.read(REG_FP_CONFIG, data) == RESP_OKAY && data == 32'h0040_0508, "FP_CONFIG reset");
    check(regs.read(12'h054, data) == RESP_SLVERR && data == 0, "unmapped read");
    check(regs.write(12'h054, 1) == RESP_SLVERR, "unmapped write");
    check(regs.write(REG_ID, 0) == RESP_OKAY && regs.read(REG_ID, data
          ) == RESP_OKAY && data == 32'h4D4E5255, "read-only write ignored");
    void'(regs.write(REG_CODE_LEN, 32'hFFFF_FFFF));
    void'(regs.read(REG_CODE_LEN, data));
    check(data == 32'h7F, "undefined bits read zero");
    void'(regs.write(REG_ACQ_ALPHA, 32'h0000_1234, 4'b0010));
    void'(regs.read(REG_ACQ_ALPHA, data));
    check(data == 32'h1200, "byte strobes");

    // Write-only key and commit
    void'(regs.write(REG_KEY0, 32'h0011_2233));
    void'(regs.write(REG_NONCE0 + 8, 32'hCAFE_F00D));
    void'(regs.write(REG_COUNTER_BASE, 32'd500));
    void'(regs.read(REG_KEY0, data));
    check(data == 0, "key reads zero");
    check(regs.key == '0, "key inactive before commit");
    void'(regs.clock_edge(1, REG_CMD, 32'h20, 4'hF, '0, '0, 32));
    check(regs.key[127:96] == 32'h0011_2233 && regs.nonce[31:0] == 32'hCAFE_F00D,
          "commit copies shadow");
    void'(regs.read(REG_COUNTER, data));
    check(data == 500, "commit wins over advance");
    void'(regs.clock_edge(0, 0, 0, 0, '0, '0, 32));
    void'(regs.read(REG_COUNTER, data));
    check(data == 532, "counter advance");

    // Interrupt status
    void'(regs.write(REG_IRQ_ENABLE, 32'hFF));
    void'(regs.clock_edge(0, 0, 0, 0, '0, 6'b000011, 0));
    check(regs.irq(), "interrupt level");
    void'(regs.clock_edge(1, REG_IRQ_STATUS, 32'h3, 4'hF, '0, 6'b000001, 0));
    void'(regs.read(REG_IRQ_STATUS, data));
    check(data == 32'h1, "set wins over write one to clear");
    void'(regs.write(REG_IRQ_STATUS, 32'h1));
    void'(regs.read(REG_IRQ_STATUS, data));
    check(data == 0 && !regs.irq(), "write one to clear");

    // Event counters
    events.tamper = 1;
    void'(regs.clock_edge(0, 0, 0, 0, events, '0, 0));
    void'(regs.read(REG_COUNTER0 + 4 * 4, data));
    check(data == 1, "tamper counter");
    void'(regs.read(REG_IRQ_STATUS, data));
    check(data[IRQ_ERROR], "error interrupt on an event");
    regs.counters[4] = 32'hFFFF_FFFF;
    void'(regs.clock_edge(0, 0, 0, 0, events, '0, 0));
    check(regs.counters[4] == 32'hFFFF_FFFF, "counter saturates");
    void'(regs.clock_edge(1, REG_CMD, 32'h10, 4'hF, events, '0, 0));
    void'(regs.read(REG_COUNTER0 + 4 * 4, data));
    check(data == 0, "clear wins over an event");

    // Time capture
    regs.set_time(40'hAB_1234_5678);
    void'(regs.read(REG_TIME_LO, data));
    check(data == 32'h1234_5678, "TIME_LO");
    regs.set_time(40'hCD_0000_0000);
    void'(regs.read(REG_TIME_HI, data));
    check(data == 32'hAB, "TIME_HI captured by TIME_LO");
    $display("[model_kat] registers checked");
  endtask

  // Write-first and zero-write rules
  task automatic test_engine();
    mnr_model_engine engine = new(31);
    mnr_iq15_t y;
    mnr_model_complex_t d;
    y.i = 15'sd160;
    y.q = -15'sd48;
    engine.word[5] = '1;
    engine.acquire(5, y, 4, ACQ_WRITE_ZERO);
    d = engine.d(5);
    check(d.i == 0 && d.q == 0 && engine.previous(5).i == 10 && engine.previous(5).q == -3,
          "acquisition write");
    engine.acquire(5, y, 4, ACQ_ADD);
    d = engine.d(5);
    check(d.i == 109 && d.q == 0, "acquisition accumulate");
    engine.acquire(5, y, 4, ACQ_WRITE_FIRST);
    d = engine.d(5);
    check(d.i == 109 && d.q == 0, "acquisition block restart");
    y.i = 15'sd16383;
    engine.acquire(6, y, 0, ACQ_WRITE_ZERO);
    check(engine.previous(6).i == 255, "acquisition limit");
    engine.estimate(5, y, 1);
    check(engine.h(5).i == 16383 && engine.h(5).q == -48 && engine.word[5][63:54] == 0,
          "estimator write");
    engine.estimate(5, y, 0);
    check(engine.h(5).i == 32766 && engine.h(5).q == -96, "estimator add");
    engine.clear(6);
    check(engine.word[6] == 0, "zero write");

    // Check the frame shift, taken from the frame before and common to every tap
    engine = new(31);
    y.i = 15'sd4095;
    y.q = -15'sd4104;
    engine.start_frame();
    engine.observe(y, 4);
    engine.acquire(3, y, 4, ACQ_WRITE_ZERO);
    check(engine.frame_shift == 0 && engine.previous(3).i == 128 && engine.previous(3).q == -128,
          "first frame, u of 256 and -256 take their own shift of 1");
    engine.start_frame();
    check(engine.frame_shift == 1, "u of 256 and -256 give e = 1");
    y.i = 15'sd160;
    y.q = -15'sd48;
    engine.acquire(7, y, 4, ACQ_WRITE_ZERO);
    check(engine.previous(7).i == 5 && engine.previous(7).q == -2,
          "small tap takes the frame shift");
    engine.observe(y, 4);
    engine.start_frame();
    check(engine.frame_shift == 0, "u of 10 and -3 give e = 0");
    y.i = 15'sd16383;
    y.q = 15'sd100;
    engine.acquire(9, y, 0, ACQ_WRITE_ZERO);
    check(engine.previous(9).i == 255 && engine.previous(9).q == 1,
          "a sample past the frame shift takes its own shift of 6");
    y.i = -15'sd300;
    y.q = 15'sd0;
    engine.acquire(10, y, 0, ACQ_WRITE_ZERO);
    check(engine.previous(10).i == -150 && engine.previous(10).q == 0, "u of -300 takes e_s = 1");
    y.i = 15'sd255;
    y.q = -15'sd256;
    engine.observe(y, 0);
    engine.start_frame();
    check(engine.frame_shift == 0, "u of 255 and -256 give e = 0");
    y.i = 15'sd16383;
    y.q = -15'sd16384;
    engine.observe(y, 0);
    engine.start_frame();
    check(engine.frame_shift == 6, "full-scale u gives e = 6");
    engine.acquire(8, y, 0, ACQ_WRITE_ZERO);
    check(engine.previous(8).i == 255 && engine.previous(8).q == -255, "full scale shifted by 6");
    engine.start_frame();
    check(engine.frame_shift == 0, "a frame without samples gives e = 0");
    $display("[model_kat] engine checked");
  endtask

  // Skips and repeats of the labeller
  task automatic test_labeller();
    mnr_model_labeller fast = new(31, 32'sh0100_0000);
    mnr_model_labeller slow = new(31, -32'sh0100_0000);
    mnr_model_label_t labels[NUM_LANES];
    int last = 0;
    for (int k = 0; k < 1000; k++) fast.run(40'(192 * k), labels);
    check(fast.skips == 12, $sformatf("skips %0d", fast.skips));
    last = labels[2].frame * 248 + labels[2].tap;
    check(last == 2999 + 12, $sformatf("label after skips %0d", last));
    for (int k = 0; k < 1000; k++) slow.run(40'(192 * k), labels);
    check(slow.repeats == 12, $sformatf("repeats %0d", slow.repeats));
    last = labels[2].frame * 248 + labels[2].tap;
    check(last == 2999 - 12, $sformatf("label after repeats %0d", last));
    check(fast.boundary(1) == 64 * 247, "boundary after a skip");
    $display("[model_kat] labeller checked");
  endtask

  initial begin
    $display("[model_kat] start");
    test_package();
    @(posedge clk);
    test_crc();
    @(posedge clk);
    test_encoder();
    @(posedge clk);
    test_fir();
    @(posedge clk);
    test_delimiter_metric();
    @(posedge clk);
    test_aes();
    @(posedge clk);
    test_front();
    @(posedge clk);
    test_tx_timing();
    @(posedge clk);
    test_tx_frame();
    @(posedge clk);
    test_registers();
    @(posedge clk);
    test_engine();
    @(posedge clk);
    test_labeller();
    @(posedge clk);
    $display("[model_kat] %0d checks, %0d failed", checks, failures);
    if (failures == 0) begin
      $display("TEST PASSED model_kat");
      $finish;
    end else begin
      $display("TEST FAILED model_kat: %s", first_failure);
      $fatal(1);
    end
  end

endmodule
