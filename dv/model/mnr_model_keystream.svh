// Sequence keystream

class mnr_model_keystream;

  mnr_model_aes aes;

  function new();
    aes = new();
  endfunction

  function logic [127:0] block(logic [127:0] key, logic [95:0] nonce, logic [31:0] counter0,
                               int index);
    logic [31:0] counter = counter0 + 32'(index);
    return aes.encrypt(key, {nonce, counter});
  endfunction

  function void polarities(logic [127:0] key, logic [95:0] nonce, logic [31:0] counter0, int pulses,
                           ref int polarity[$]);
    logic [127:0] bits = '0;
    polarity.delete();
    for (int p = 0; p < pulses; p++) begin
      if (p % STS_PULSES_PER_BLOCK == 0)
        bits = block(key, nonce, counter0, p / STS_PULSES_PER_BLOCK);
      polarity.push_back(bits[127-(p%STS_PULSES_PER_BLOCK)] ? -1 : 1);
    end
  endfunction

endclass
