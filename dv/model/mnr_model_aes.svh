// AES-128 block cipher

class mnr_model_aes;

  byte unsigned sbox[256];

  function new();
    build_sbox();
  endfunction

  static function byte unsigned xtime(byte unsigned value);
    return (value[7]) ? byte'((value << 1) ^ 8'h1B) : byte'(value << 1);
  endfunction

  static function byte unsigned multiply(byte unsigned a, byte unsigned b);
    byte unsigned product = 0;
    for (int n = 0; n < 8; n++) begin
      if (b[n]) product ^= a;
      a = xtime(a);
    end
    return product;
  endfunction

  static function byte unsigned rotate(byte unsigned value, int count);
    return byte'((value << count) | (value >> (8 - count)));
  endfunction

  // Derive the S-box from the field inverse and the affine map
  function void build_sbox();
    for (int x = 0; x < 256; x++) begin
      byte unsigned inverse = 0;
      if (x != 0) begin
        for (int y = 1; y < 256; y++) begin
          if (multiply(byte'(x), byte'(y)) == 1) inverse = byte'(y);
        end
      end
      sbox[x] = inverse ^ rotate(inverse, 1) ^ rotate(inverse, 2) ^ rotate(inverse, 3) ^
          rotate(inverse, 4) ^ 8'h63;
    end
  endfunction

  // Byte 0 of the key, the block and the result sits in bits 127:120
  function logic [127:0] encrypt(logic [127:0] key, logic [127:0] block);
    byte unsigned round_key[11][16];
    byte unsigned state[16];
    byte unsigned shifted[16];
    byte unsigned rcon = 8'h01;

    // Expand the key
    for (int n = 0; n < 16; n++) round_key[0][n] = key[127-8*n-:8];
    for (int r = 1; r <= 10; r++) begin
      byte unsigned word[4];
      for (int n = 0; n < 4; n++) word[n] = sbox[round_key[r-1][12+((n+1)%4)]];
      word[0] ^= rcon;
      rcon = xtime(rcon);
      for (int n = 0; n < 16; n++) begin
        if (n < 4) round_key[r][n] = round_key[r-1][n] ^ word[n];
        else round_key[r][n] = round_key[r-1][n] ^ round_key[r][n-4];
      end
    end

    // Run the rounds
    for (int n = 0; n < 16; n++) state[n] = block[127-8*n-:8] ^ round_key[0][n];
    for (int r = 1; r <= 10; r++) begin
      for (int n = 0; n < 16; n++) state[n] = sbox[state[n]];
      for (int n = 0; n < 16; n++) shifted[n] = state[(n%4)+4*(((n/4)+(n%4))%4)];
      state = shifted;
      if (r != 10) begin
        for (int c = 0; c < 4; c++) begin
          byte unsigned a0 = state[4*c], a1 = state[4*c+1], a2 = state[4*c+2], a3 = state[4*c+3];
          state[4*c]   = xtime(a0) ^ (xtime(a1) ^ a1) ^ a2 ^ a3;
          state[4*c+1] = a0 ^ xtime(a1) ^ (xtime(a2) ^ a2) ^ a3;
          state[4*c+2] = a0 ^ a1 ^ xtime(a2) ^ (xtime(a3) ^ a3);
          state[4*c+3] = (xtime(a0) ^ a0) ^ a1 ^ a2 ^ xtime(a3);
        end
      end
      for (int n = 0; n < 16; n++) state[n] ^= round_key[r][n];
    end

    for (int n = 0; n < 16; n++) encrypt[127-8*n-:8] = state[n];
  endfunction

endclass
