// Transmit frame reference model

package mnr_tx_frame_model_pkg;

  // Air format tables, typed from the specification
  localparam int DelimPattern[8] = '{-1, 1, -1, -1, 1, 1, 1, -1};
  localparam int SpreadPattern[16] = '{1, 1, 1, -1, 1, 1, -1, -1, 1, -1, 1, -1, -1, -1, -1, 1};
  localparam int PulseShape[7] = '{-8, 0, 38, 63, 38, 0, -8};
  localparam int Generator0 = 'o171;
  localparam int Generator1 = 'o133;
  localparam int CrcPolynomial = 'h1021;

  class mnr_tx_frame_model;
    int code_len;
    int pre_symbols;
    int sts_pulses;
    int polarity[];
    int code[];
    int header_fields;
    byte unsigned payload[];
    int available_bytes;

    int pulses[];
    int wave[];
    int frame_samples;
    int payload_start;
    int end_sample;
    bit underrun;
    int header_crc;
    int frame_check;

    // CRC-16 over bits in transmission order
    static function int crc16(bit bits[$], int init);
      int crc = init;
      foreach (bits[i]) begin
        bit top = 1'(crc >> 15) ^ bits[i];
        crc = (crc << 1) & 'hFFFF;
        if (top) crc = crc ^ CrcPolynomial;
      end
      return crc;
    endfunction

    // Rate 1/2 encoder, input bit and six previous bits, newest on the MSB
    static function void encode(bit in_bits[$], ref bit coded[$]);
      coded.delete();
      for (int i = 0; i < in_bits.size(); i++) begin
        bit out0 = 0;
        bit out1 = 0;
        for (int age = 0; age < 7; age++) begin
          bit value = (i - age >= 0) ? in_bits[i-age] : 1'b0;
          out0 ^= value & 1'(Generator0 >> (6 - age));
          out1 ^= value & 1'(Generator1 >> (6 - age));
        end
        coded.push_back(out0);
        coded.push_back(out1);
      end
    endfunction

    // Build the pulse train and the shaped waveform
    function void build();
      bit header_bits[$];
      bit field_bits[$];
      bit data_bits[$];
      bit in_bits[$];
      bit coded[$];
      int symbol_samples = 8 * code_len;
      int sequence_samples = 128 * sts_pulses;
      int position;
      int fields_sent = header_fields & 'h3FFF;

      frame_samples = symbol_samples * (pre_symbols + 12) + sequence_samples + 32 * 1024 +
          128 * 2 * (8 * payload.size() + 22);
      pulses = new[frame_samples];
      foreach (pulses[n]) pulses[n] = 0;

      for (int symbol = 0; symbol < pre_symbols + 8; symbol++) begin
        int sign = (symbol < pre_symbols) ? 1 : DelimPattern[symbol-pre_symbols];
        for (int k = 0; k < code_len; k++) begin
          pulses[symbol*symbol_samples+8*k] = sign * code[k];
        end
      end
      position = symbol_samples * (pre_symbols + 12);

      // Ranging sequence, one pulse every 128 samples
      for (int p = 0; p < sts_pulses; p++) begin
        pulses[position] = polarity[p];
        position += 128;
      end

      for (int i = 0; i < 16; i++) field_bits.push_back(1'(fields_sent >> i));
      header_crc  = crc16(field_bits, 'hFFFF);
      header_bits = field_bits;
      for (int i = 15; i >= 0; i--) header_bits.push_back(1'(header_crc >> i));
      foreach (header_bits[b]) begin
        for (int period = 0; period < 8; period++) begin
          for (int k = 0; k < 16; k++) begin
            pulses[position+8*k] = (header_bits[b] ? -1 : 1) * SpreadPattern[k];
          end
          position += 128;
        end
      end
      payload_start = position;

      foreach (payload[j]) for (int i = 0; i < 8; i++) data_bits.push_back(1'(payload[j] >> i));
      frame_check = crc16(data_bits, 'hFFFF);
      in_bits = data_bits;
      for (int i = 15; i >= 0; i--) in_bits.push_back(1'(frame_check >> i));
      for (int i = 0; i < 6; i++) in_bits.push_back(1'b0);
      encode(in_bits, coded);
      foreach (coded[c]) begin
        for (int k = 0; k < 16; k++) begin
          pulses[position+8*k] = (coded[c] ? -1 : 1) * SpreadPattern[k];
        end
        position += 128;
      end

      // A missing byte ends the frame at its first data period
      underrun   = available_bytes < payload.size();
      end_sample = underrun ? payload_start + 16 * 128 * available_bytes : frame_samples;
      for (int n = end_sample; n < frame_samples; n++) pulses[n] = 0;

      wave = new[end_sample + 8];
      foreach (wave[n]) begin
        wave[n] = 0;
        for (int tap = 0; tap < 7; tap++) begin
          if (n - tap >= 0 && n - tap < end_sample) wave[n] += PulseShape[tap] * pulses[n-tap];
        end
      end
    endfunction

    function int sample (longint n);
      if (n < 0 || n >= longint'(wave.size())) return 0;
      return wave[n];
    endfunction

    // Known answers worked out by hand from the specification
    static function int self_check();
      bit bits[$];
      bit coded[$];
      string text = "123456789";
      int errors = 0;
      bit impulse_expected[14] = '{1, 1, 1, 0, 1, 1, 1, 1, 0, 0, 0, 1, 1, 1};

      for (int c = 0; c < text.len(); c++) begin
        for (int i = 7; i >= 0; i--) bits.push_back(1'(text[c] >> i));
      end
      if (crc16(bits, 'hFFFF) != 'h29B1) errors++;
      if (crc16(bits, 0) != 'h31C3) errors++;

      bits.delete();
      bits.push_back(1'b1);
      for (int i = 0; i < 6; i++) bits.push_back(1'b0);
      encode(bits, coded);
      foreach (impulse_expected[i]) if (coded[i] != impulse_expected[i]) errors++;
      return errors;
    endfunction

  endclass

endpackage
