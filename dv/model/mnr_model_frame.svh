// Frame description

class mnr_model_frame;

  mnr_cfg_t cfg;
  int code[$];
  byte unsigned payload[$];
  logic [127:0] key;
  logic [95:0] nonce;
  logic [31:0] counter;

  function new();
    cfg = '0;
    cfg.dc_enable = 1'b1;
    cfg.code_len = 7'd127;
    cfg.pre_symbols = 13'd64;
    cfg.rx_window = 16'd1024;
    cfg.rx_delim_limit = 13'd4112;
    cfg.rx_buf_len = 11'd1023;
    cfg.rf_gain = 6'd32;
    cfg.rf_settle = 16'd64;
    cfg.dc_shift = 4'd10;
    cfg.blank_hold = 8'd8;
    cfg.acq_block = 6'd8;
    cfg.acq_shift = 3'd4;
    cfg.acq_threshold = 25'h400;
    cfg.acq_alpha = 16'h0400;
    cfg.clock_ratio = 16'd8179;
    cfg.p_ref = 10'd64;
    cfg.sts_offset = 10'd96;
    cfg.delim_shift = 5'd12;
    cfg.delim_beta = 8'd160;
    cfg.rake_shift = 5'd0;
    cfg.fp_shift = 5'd8;
    cfg.fp_noise_log2 = 3'd5;
    cfg.fp_window = 10'd64;
    cfg.fp_noise_offset = 10'd256;
    cfg.fp_noise_factor = 8'd64;
    cfg.fp_peak_fraction = 8'd128;
    cfg.tamper_late_taps = 8'd4;
    cfg.tamper_early_taps = 8'd2;
    cfg.tamper_power_fraction = 8'd64;
    cfg.tamper_early_fraction = 8'd16;
    cfg.agc_window = 4'd8;
    cfg.carrier_kp_shift = 5'd4;
    cfg.carrier_ki_shift = 5'd8;
    cfg.clock_kp_shift = 5'd6;
    cfg.clock_ki_shift = 5'd14;
    cfg.seq_carrier_kp_shift = 5'd1;
    cfg.seq_carrier_ki_shift = 5'd3;
    cfg.seq_clock_kp_shift = 5'd4;
    cfg.seq_clock_ki_shift = 5'd10;
    cfg.bus_timeout = 16'd4096;
    key = '0;
    nonce = '0;
    counter = '0;
  endfunction

  function int code_len();
    return int'(cfg.code_len);
  endfunction

  function int pre_symbols();
    return int'(cfg.pre_symbols);
  endfunction

  function int sts_pulses();
    return int'(cfg.sts_pulses);
  endfunction

  function int payload_len();
    return int'(cfg.tx_header[PAYLOAD_LENGTH_WIDTH-1:0]);
  endfunction

  function int symbol_samples();
    return SAMPLES_PER_ELEMENT * code_len();
  endfunction

  // Decode the two-bit code fields
  function void code_from_words(logic [31:0] words[8]);
    code.delete();
    for (int k = 0; k < code_len(); k++) begin
      logic [1:0] field = words[k/16][2*(k%16)+:2];
      code.push_back((field == 2'd1) ? 1 : (field == 2'd3) ? -1 : 0);
    end
  endfunction

endclass
