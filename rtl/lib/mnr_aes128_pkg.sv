// AES-128 tables and round functions

package mnr_aes128_pkg;

  localparam int AES_BLOCK_WIDTH = 128;
  localparam int AES_KEY_WIDTH = 128;
  localparam int AES_WORD_WIDTH = 32;
  localparam int AES_BYTE_WIDTH = 8;
  localparam int AES_BYTES = AES_BLOCK_WIDTH / AES_BYTE_WIDTH;
  localparam int AES_ROWS = 4;
  localparam int AES_COLUMNS = 4;
  localparam int AES_ROUNDS = 10;
  localparam int AES_ROUND_WIDTH = 4;
  localparam int AES_SBOX_ENTRIES = 1 << AES_BYTE_WIDTH;

  typedef logic [AES_BYTE_WIDTH-1:0] aes_byte_t;
  typedef logic [AES_BLOCK_WIDTH-1:0] aes_block_t;
  typedef logic [AES_KEY_WIDTH-1:0] aes_key_t;
  typedef logic [AES_WORD_WIDTH-1:0] aes_word_t;

  // Low byte of the field polynomial x^8 + x^4 + x^3 + x + 1
  localparam aes_byte_t FIELD_REDUCTION = 8'h1b;

  // Round constant of round 1, doubled in the field every round
  localparam aes_byte_t FIRST_ROUND_CONSTANT = 8'h01;

  // S-box of FIPS-197, entry 16x + y
  // Two lines hold one row of the standard's table. The formatter is off here
  // because it would put every entry on a line of its own.
  // verilog_format: off
  localparam aes_byte_t SBOX[AES_SBOX_ENTRIES] = '{
      8'h63, 8'h7c, 8'h77, 8'h7b, 8'hf2, 8'h6b, 8'h6f, 8'hc5,
      8'h30, 8'h01, 8'h67, 8'h2b, 8'hfe, 8'hd7, 8'hab, 8'h76,
      8'hca, 8'h82, 8'hc9, 8'h7d, 8'hfa, 8'h59, 8'h47, 8'hf0,
      8'had, 8'hd4, 8'ha2, 8'haf, 8'h9c, 8'ha4, 8'h72, 8'hc0,
      8'hb7, 8'hfd, 8'h93, 8'h26, 8'h36, 8'h3f, 8'hf7, 8'hcc,
      8'h34, 8'ha5, 8'he5, 8'hf1, 8'h71, 8'hd8, 8'h31, 8'h15,
      8'h04, 8'hc7, 8'h23, 8'hc3, 8'h18, 8'h96, 8'h05, 8'h9a,
      8'h07, 8'h12, 8'h80, 8'he2, 8'heb, 8'h27, 8'hb2, 8'h75,
      8'h09, 8'h83, 8'h2c, 8'h1a, 8'h1b, 8'h6e, 8'h5a, 8'ha0,
      8'h52, 8'h3b, 8'hd6, 8'hb3, 8'h29, 8'he3, 8'h2f, 8'h84,
      8'h53, 8'hd1, 8'h00, 8'hed, 8'h20, 8'hfc, 8'hb1, 8'h5b,
      8'h6a, 8'hcb, 8'hbe, 8'h39, 8'h4a, 8'h4c, 8'h58, 8'hcf,
      8'hd0, 8'hef, 8'haa, 8'hfb, 8'h43, 8'h4d, 8'h33, 8'h85,
      8'h45, 8'hf9, 8'h02, 8'h7f, 8'h50, 8'h3c, 8'h9f, 8'ha8,
      8'h51, 8'ha3, 8'h40, 8'h8f, 8'h92, 8'h9d, 8'h38, 8'hf5,
      8'hbc, 8'hb6, 8'hda, 8'h21, 8'h10, 8'hff, 8'hf3, 8'hd2,
      8'hcd, 8'h0c, 8'h13, 8'hec, 8'h5f, 8'h97, 8'h44, 8'h17,
      8'hc4, 8'ha7, 8'h7e, 8'h3d, 8'h64, 8'h5d, 8'h19, 8'h73,
      8'h60, 8'h81, 8'h4f, 8'hdc, 8'h22, 8'h2a, 8'h90, 8'h88,
      8'h46, 8'hee, 8'hb8, 8'h14, 8'hde, 8'h5e, 8'h0b, 8'hdb,
      8'he0, 8'h32, 8'h3a, 8'h0a, 8'h49, 8'h06, 8'h24, 8'h5c,
      8'hc2, 8'hd3, 8'hac, 8'h62, 8'h91, 8'h95, 8'he4, 8'h79,
      8'he7, 8'hc8, 8'h37, 8'h6d, 8'h8d, 8'hd5, 8'h4e, 8'ha9,
      8'h6c, 8'h56, 8'hf4, 8'hea, 8'h65, 8'h7a, 8'hae, 8'h08,
      8'hba, 8'h78, 8'h25, 8'h2e, 8'h1c, 8'ha6, 8'hb4, 8'hc6,
      8'he8, 8'hdd, 8'h74, 8'h1f, 8'h4b, 8'hbd, 8'h8b, 8'h8a,
      8'h70, 8'h3e, 8'hb5, 8'h66, 8'h48, 8'h03, 8'hf6, 8'h0e,
      8'h61, 8'h35, 8'h57, 8'hb9, 8'h86, 8'hc1, 8'h1d, 8'h9e,
      8'he1, 8'hf8, 8'h98, 8'h11, 8'h69, 8'hd9, 8'h8e, 8'h94,
      8'h9b, 8'h1e, 8'h87, 8'he9, 8'hce, 8'h55, 8'h28, 8'hdf,
      8'h8c, 8'ha1, 8'h89, 8'h0d, 8'hbf, 8'he6, 8'h42, 8'h68,
      8'h41, 8'h99, 8'h2d, 8'h0f, 8'hb0, 8'h54, 8'hbb, 8'h16
  };
  // verilog_format: on

  // Byte n sits in bits 127 - 8n down to 120 - 8n
  function automatic aes_byte_t get_byte(aes_block_t block, int index);
    return block[AES_BLOCK_WIDTH-1-AES_BYTE_WIDTH*index-:AES_BYTE_WIDTH];
  endfunction

  function automatic aes_byte_t xtime(aes_byte_t value);
    return {value[AES_BYTE_WIDTH-2:0], 1'b0} ^ (value[AES_BYTE_WIDTH-1] ? FIELD_REDUCTION : '0);
  endfunction

  function automatic aes_block_t sub_bytes(aes_block_t block);
    aes_block_t result;
    for (int n = 0; n < AES_BYTES; n++) begin
      result[AES_BLOCK_WIDTH-1-AES_BYTE_WIDTH*n-:AES_BYTE_WIDTH] = SBOX[get_byte(block, n)];
    end
    return result;
  endfunction

  // Row r moves left by r columns
  function automatic aes_block_t shift_rows(aes_block_t block);
    aes_block_t result;
    for (int column = 0; column < AES_COLUMNS; column++) begin
      for (int row = 0; row < AES_ROWS; row++) begin
        result[AES_BLOCK_WIDTH-1-AES_BYTE_WIDTH*(AES_ROWS*column+row)-:AES_BYTE_WIDTH] =
            get_byte(block, AES_ROWS * ((column + row) % AES_COLUMNS) + row);
      end
    end
    return result;
  endfunction

  function automatic aes_block_t mix_columns(aes_block_t block);
    aes_block_t result;
    for (int column = 0; column < AES_COLUMNS; column++) begin
      aes_byte_t a[AES_ROWS];
      aes_byte_t doubled[AES_ROWS];
      for (int row = 0; row < AES_ROWS; row++) begin
        a[row] = get_byte(block, AES_ROWS * column + row);
        doubled[row] = xtime(a[row]);
      end

      // Multiply by {02 03 01 01} and its rotations
      for (int row = 0; row < AES_ROWS; row++) begin
        result[AES_BLOCK_WIDTH-1-AES_BYTE_WIDTH*(AES_ROWS*column+row)-:AES_BYTE_WIDTH] =
            doubled[row] ^ doubled[(row+1)%AES_ROWS] ^ a[(row+1)%AES_ROWS] ^
            a[(row+2)%AES_ROWS] ^ a[(row+3)%AES_ROWS];
      end
    end
    return result;
  endfunction

  // RotWord, SubWord and the round constant applied to the last key word
  function automatic aes_word_t key_word(aes_key_t round_key, aes_byte_t round_constant);
    aes_word_t result;
    for (int row = 0; row < AES_ROWS; row++) begin
      result[AES_WORD_WIDTH-1-AES_BYTE_WIDTH*row-:AES_BYTE_WIDTH] =
          SBOX[get_byte(round_key, AES_ROWS*(AES_COLUMNS-1)+(row+1)%AES_ROWS)];
    end
    result[AES_WORD_WIDTH-1-:AES_BYTE_WIDTH] ^= round_constant;
    return result;
  endfunction

  function automatic aes_key_t expand_key(aes_key_t round_key, aes_word_t word);
    aes_key_t  result;
    aes_word_t previous;
    previous = word;
    for (int column = 0; column < AES_COLUMNS; column++) begin
      previous = previous ^ round_key[AES_KEY_WIDTH-1-AES_WORD_WIDTH*column-:AES_WORD_WIDTH];
      result[AES_KEY_WIDTH-1-AES_WORD_WIDTH*column-:AES_WORD_WIDTH] = previous;
    end
    return result;
  endfunction

endpackage
