// CRC-16 checks

class mnr_model_crc;

  static function logic [15:0] update(logic [15:0] crc, bit data);
    bit feedback = crc[15] ^ data;
    crc = crc << 1;
    if (feedback) crc ^= 16'h1021;
    return crc;
  endfunction

  static function logic [15:0] header(logic [HEADER_FIELD_BITS-1:0] fields);
    logic [15:0] crc = 16'hFFFF;
    for (int b = 0; b < HEADER_FIELD_BITS; b++) crc = update(crc, fields[b]);
    return crc;
  endfunction

  static function logic [15:0] payload(byte unsigned bytes[$]);
    logic [15:0] crc = 16'hFFFF;
    foreach (bytes[n]) begin
      for (int b = 0; b < 8; b++) crc = update(crc, bytes[n][b]);
    end
    return crc;
  endfunction

endclass
