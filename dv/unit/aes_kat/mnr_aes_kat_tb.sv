// AES-128 core known answers

module mnr_aes_kat_tb;
  import mnr_pkg::*;
  import mnr_aes128_pkg::*;
  import mnr_model_pkg::*;

  localparam string TestName = "aes_kat";
  localparam longint WatchdogCycles = 200_000;
  localparam int Latency = 21;
  localparam int RandomBlocks = 300;

  `include "model_keystream_expected.svh"

  // FIPS-197 Appendix B, with the round 1 values and the last round key of Appendix A.1
  localparam aes_key_t FipsKeyB = 128'h2b7e151628aed2a6abf7158809cf4f3c;
  localparam aes_block_t FipsInputB = 128'h3243f6a8885a308d313198a2e0370734;
  localparam aes_block_t FipsOutputB = 128'h3925841d02dc09fbdc118597196a0b32;
  localparam aes_block_t FipsRound1Start = 128'h193de3bea0f4e22b9ac68d2ae9f84808;
  localparam aes_block_t FipsRound1Substituted = 128'hd42711aee0bf98f1b8b45de51e415230;
  localparam aes_block_t FipsRound2Start = 128'ha49c7ff2689f352b6b5bea43026a5049;
  localparam aes_key_t FipsRoundKey1 = 128'ha0fafe1788542cb123a339392a6c7605;
  localparam aes_key_t FipsRoundKey10 = 128'hd014f9a8c9ee2589e13f0cc8b6630ca6;

  // FIPS-197 Appendix C.1
  localparam aes_key_t FipsKeyC = 128'h000102030405060708090a0b0c0d0e0f;
  localparam aes_block_t FipsInputC = 128'h00112233445566778899aabbccddeeff;
  localparam aes_block_t FipsOutputC = 128'h69c4e0d86a7b0430d8cdb78070b4c55a;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic client_aes_start = 1'b0;
  logic client_aes_abort = 1'b0;
  aes_key_t client_aes_key = '0;
  aes_block_t client_aes_block = '0;
  logic aes_client_busy;
  logic aes_client_done;
  aes_block_t aes_client_block;

  mnr_aes128 u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .client_aes_start(client_aes_start),
      .client_aes_abort(client_aes_abort),
      .client_aes_key  (client_aes_key),
      .client_aes_block(client_aes_block),
      .aes_client_busy (aes_client_busy),
      .aes_client_done (aes_client_done),
      .aes_client_block(aes_client_block)
  );

  always #5 clk = ~clk;

  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  string first_error = "";
  mnr_model_aes model;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED %s: watchdog expired after %0d cycles", TestName, cycle);
      $fatal(1);
    end
  end

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (first_error == "") first_error = message;
      if (errors <= 10) $display("[aes] error at cycle %0d: %s", cycle, message);
    end
  endfunction

  // Inputs change and outputs are read one step after the clock edge
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // Drive one start and return the result and the clocks to done
  task automatic encrypt(input aes_key_t key, input aes_block_t block, output aes_block_t result,
                         output int clocks);
    client_aes_key   = key;
    client_aes_block = block;
    client_aes_start = 1'b1;
    tick();
    client_aes_start = 1'b0;
    client_aes_key = 'x;
    client_aes_block = 'x;
    clocks = 1;
    while (!aes_client_done && clocks < 4 * Latency) begin
      tick();
      clocks++;
    end
    result = aes_client_block;
  endtask

  task automatic known_answer(string name, aes_key_t key, aes_block_t block, aes_block_t expected);
    aes_block_t result;
    int clocks;
    encrypt(key, block, result, clocks);
    check(result == expected, $sformatf("%s: got %h, expected %h", name, result, expected));
    check(clocks == Latency, $sformatf("%s: done after %0d clocks", name, clocks));
    $display("[aes] %s: %h in %0d clocks", name, result, clocks);
  endtask

  // Appendix B round by round, sampled inside the core
  task automatic fips_rounds();
    client_aes_key   = FipsKeyB;
    client_aes_block = FipsInputB;
    client_aes_start = 1'b1;
    tick();
    client_aes_start = 1'b0;
    check(u_dut.state_q == FipsRound1Start, "Appendix B: state at the start of round 1");
    tick();
    check(u_dut.state_q == FipsRound1Substituted, "Appendix B: state after SubBytes of round 1");
    tick();
    check(u_dut.state_q == FipsRound2Start, "Appendix B: state at the start of round 2");
    check(u_dut.round_key_q == FipsRoundKey1, "Appendix A.1: round key 1");
    while (!aes_client_done) tick();
    check(aes_client_block == FipsOutputB, "Appendix B: output");
    check(u_dut.round_key_q == FipsRoundKey10, "Appendix A.1: round key 10");
    $display("[aes] Appendix B round 1, round 2 start and round keys 1 and 10 checked");
  endtask

  // Cryptography package blocks of the committed keystream case
  task automatic keystream_blocks();
    aes_block_t result;
    int clocks;
    for (int j = 0; j < $size(KEYSTREAM_BITS); j++) begin
      logic [COUNTER_WIDTH-1:0] counter = KEYSTREAM_COUNTER + COUNTER_WIDTH'(j);
      encrypt(KEYSTREAM_KEY, {KEYSTREAM_NONCE, counter}, result, clocks);
      check(result == KEYSTREAM_BITS[j], $sformatf(
            "keystream block %0d (counter %h): got %h", j, counter, result));
    end
    $display("[aes] %0d keystream blocks against the cryptography package, counter %h onward",
             $size(KEYSTREAM_BITS), KEYSTREAM_COUNTER);
  endtask

  // Every S-box entry against the field inverse and affine map of the model
  task automatic sbox_table();
    int mismatches = 0;
    for (int x = 0; x < AES_SBOX_ENTRIES; x++) begin
      if (SBOX[x] != model.sbox[x]) mismatches++;
    end
    check(mismatches == 0, $sformatf("%0d S-box entries differ from the model", mismatches));
    $display("[aes] S-box: %0d entries, %0d mismatches", AES_SBOX_ENTRIES, mismatches);
  endtask

  // Random blocks started in the done clock of the previous block
  task automatic random_back_to_back();
    aes_key_t key;
    aes_block_t block;
    aes_block_t expected;
    int mismatches = 0;
    int late = 0;
    int clocks;
    for (int n = 0; n < RandomBlocks; n++) begin
      key   = {$urandom, $urandom, $urandom, $urandom};
      block = {$urandom, $urandom, $urandom, $urandom};
      if (n % 3 == 0) block[COUNTER_WIDTH-1:0] = 32'hffff_ffff;
      expected = model.encrypt(key, block);
      client_aes_key = key;
      client_aes_block = block;
      client_aes_start = 1'b1;
      tick();
      client_aes_start = 1'b0;
      clocks = 1;
      while (!aes_client_done && clocks < 4 * Latency) begin
        tick();
        clocks++;
      end
      if (aes_client_block != expected) mismatches++;
      if (clocks != Latency) late++;
    end
    check(mismatches == 0, $sformatf(
          "%0d of %0d random blocks differ from the model", mismatches, RandomBlocks));
    check(late == 0, $sformatf("%0d random blocks not done after %0d clocks", late, Latency));
    $display("[aes] %0d random back-to-back blocks, %0d mismatches", RandomBlocks, mismatches);
  endtask

  // A start while busy is ignored
  task automatic start_while_busy();
    longint start_cycle;
    client_aes_key = FipsKeyC;
    client_aes_block = FipsInputC;
    client_aes_start = 1'b1;
    start_cycle = cycle;
    tick();
    client_aes_start = 1'b0;
    repeat (5) tick();
    client_aes_key   = FipsKeyB;
    client_aes_block = FipsInputB;
    client_aes_start = 1'b1;
    tick();
    client_aes_start = 1'b0;
    while (!aes_client_done && cycle - start_cycle < 4 * Latency) tick();
    check(aes_client_block == FipsOutputC && cycle - start_cycle == Latency, $sformatf(
          "start while busy: got %h after %0d clocks", aes_client_block, cycle - start_cycle));
    repeat (3) tick();
    check(!aes_client_busy && !aes_client_done, "start while busy: second block ran");
    $display("[aes] start while busy ignored");
  endtask

  // Abort at every clock of a block, then start in the next clock
  task automatic abort_sweep();
    aes_block_t result;
    int clocks;
    int bad = 0;
    for (int at = 0; at < Latency; at++) begin
      client_aes_key   = FipsKeyB;
      client_aes_block = FipsInputB;
      client_aes_start = 1'b1;
      client_aes_abort = (at == 0);
      tick();
      client_aes_start = 1'b0;
      client_aes_abort = 1'b0;
      if (at > 0) begin
        repeat (at - 1) tick();
        client_aes_abort = 1'b1;
        tick();
        client_aes_abort = 1'b0;
      end
      if (aes_client_busy || aes_client_done) bad++;
      encrypt(FipsKeyC, FipsInputC, result, clocks);
      if (result != FipsOutputC || clocks != Latency) bad++;
    end
    check(bad == 0, $sformatf("abort sweep: %0d failures", bad));
    $display("[aes] abort at clocks 0 to %0d of a block, restart in the next clock", Latency - 1);
  endtask

  // Reset in mid-block, start in the first clock after the release
  task automatic reset_mid_block();
    aes_block_t result;
    int clocks;
    client_aes_key   = FipsKeyB;
    client_aes_block = FipsInputB;
    client_aes_start = 1'b1;
    tick();
    client_aes_start = 1'b0;
    repeat (7) tick();
    rst_n = 1'b0;
    tick();
    check(!aes_client_busy && !aes_client_done, "reset: core not idle");
    tick();
    rst_n = 1'b1;
    encrypt(FipsKeyC, FipsInputC, result, clocks);
    check(result == FipsOutputC && clocks == Latency, $sformatf(
          "start after reset: got %h after %0d clocks", result, clocks));
    $display("[aes] reset in mid-block, start in the first clock after the release");
  endtask

  // Result stays on the port while idle
  task automatic result_held();
    aes_block_t result;
    int clocks;
    int changes = 0;
    encrypt(FipsKeyB, FipsInputB, result, clocks);
    client_aes_key   = ~FipsKeyB;
    client_aes_block = ~FipsInputB;
    for (int n = 0; n < 50; n++) begin
      tick();
      if (aes_client_block != FipsOutputB) changes++;
    end
    check(changes == 0, "result changed while idle");
    $display("[aes] result held for 50 idle clocks");
  endtask

  initial begin
    $display("[aes] building the model S-box");
    model = new();
    #1 rst_n = 1'b0;
    repeat (3) tick();
    rst_n = 1'b1;
    tick();

    sbox_table();
    known_answer("FIPS-197 Appendix B", FipsKeyB, FipsInputB, FipsOutputB);
    known_answer("FIPS-197 Appendix C.1", FipsKeyC, FipsInputC, FipsOutputC);
    fips_rounds();
    keystream_blocks();
    random_back_to_back();
    start_while_busy();
    abort_sweep();
    reset_mid_block();
    result_held();

    if (errors == 0) begin
      $display("[aes] %0d checks", checks);
      $display("TEST PASSED %s", TestName);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d of %0d checks failed, first: %s", TestName, errors, checks,
               first_error);
      $fatal(1);
    end
  end

endmodule
