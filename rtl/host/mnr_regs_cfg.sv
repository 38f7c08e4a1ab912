// Configuration registers

module mnr_regs_cfg
  import mnr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       regs_cfg_write,
    input logic [AXIL_ADDR_WIDTH-1:0] regs_cfg_address,
    input logic [AXIL_DATA_WIDTH-1:0] regs_cfg_data,

    output mnr_cfg_t cfg_regs_cfg
);

  // Configuration reset values
  localparam mnr_cfg_t CFG_RESET = '{
      dc_enable: 1'b1,
      code_len: CODE_LEN_WIDTH'(CODE_LEN_MAX),
      pre_symbols: SYMBOL_COUNT_WIDTH'(64),
      rx_window: 16'd1024,
      rx_delim_limit: SYMBOL_COUNT_WIDTH'(4112),
      rx_buf_len: (PAYLOAD_LENGTH_WIDTH + 1)'(PAYLOAD_BYTES_MAX),
      rf_gain: RF_GAIN_WIDTH'(32),
      rf_settle: 16'd64,
      dc_shift: 4'd10,
      blank_hold: 8'd8,
      acq_block: 6'd8,
      acq_shift: 3'd4,
      acq_threshold: 25'h400,
      acq_alpha: 16'h0400,
      clock_ratio: 16'd8179,
      p_ref: TAP_WIDTH'(64),
      sts_offset: TAP_WIDTH'(96),
      delim_shift: 5'd12,
      delim_beta: 8'd160,
      rake_shift: 5'd0,
      payload_shift: 5'd9,
      fp_shift: 5'd8,
      fp_noise_log2: 3'd5,
      fp_window: TAP_WIDTH'(64),
      fp_noise_offset: TAP_WIDTH'(256),
      fp_noise_factor: 8'd64,
      fp_peak_fraction: 8'd128,
      tamper_late_taps: 8'd4,
      tamper_early_taps: 8'd2,
      tamper_power_fraction: 8'd64,
      tamper_early_fraction: 8'd16,
      agc_window: 4'd8,
      agc_clip_run: 4'd4,
      agc_clip_level: 8'd8,
      agc_low: 16'd1024,
      agc_high: 16'd4096,
      bus_timeout: 16'd4096,
      track_enable: 1'b1,
      carrier_kp_shift: 5'd4,
      carrier_ki_shift: 5'd8,
      clock_kp_shift: 5'd6,
      clock_ki_shift: 5'd14,
      seq_carrier_kp_shift: 5'd0,
      seq_carrier_ki_shift: 5'd3,
      seq_clock_kp_shift: 5'd4,
      seq_clock_ki_shift: 5'd10,
      notch_enable: '1,
      notch_mu_shift: 4'd6,
      notch_freq_shift: 4'd8,
      notch_find_level: 8'd80,
      notch_lose_level: 8'd32,
      round_rx_window: 16'd16,
      default: '0
  };

  mnr_cfg_t cfg_q;

  // Apply a register write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= CFG_RESET;
    end else if (regs_cfg_write) begin
      case (regs_cfg_address)
        REG_OP_CTRL: begin
          cfg_q.tx_delayed    <= regs_cfg_data[0];
          cfg_q.rx_delayed    <= regs_cfg_data[1];
          cfg_q.dump_enable   <= regs_cfg_data[2];
          cfg_q.tamper_policy <= regs_cfg_data[3];
          cfg_q.dc_enable     <= regs_cfg_data[4];
          cfg_q.cfar_enable   <= regs_cfg_data[5];
          cfg_q.agc_enable    <= regs_cfg_data[6];
        end
        REG_CODE_LEN:          cfg_q.code_len <= regs_cfg_data[CODE_LEN_WIDTH-1:0];
        REG_PRE_SYMBOLS:       cfg_q.pre_symbols <= regs_cfg_data[SYMBOL_COUNT_WIDTH-1:0];
        REG_STS_PULSES:        cfg_q.sts_pulses <= regs_cfg_data[SYMBOL_COUNT_WIDTH-1:0];
        REG_TX_HEADER: begin
          cfg_q.tx_header <= {2'b00, regs_cfg_data[HEADER_FIELD_BITS-3:0]};
        end
        REG_TX_TIME_LO:        cfg_q.tx_time[31:0] <= regs_cfg_data;
        REG_TX_TIME_HI:        cfg_q.tx_time[TIME_WIDTH-1:32] <= regs_cfg_data[7:0];
        REG_RX_TIME_LO:        cfg_q.rx_time[31:0] <= regs_cfg_data;
        REG_RX_TIME_HI:        cfg_q.rx_time[TIME_WIDTH-1:32] <= regs_cfg_data[7:0];
        REG_TX_ANT_DELAY:      cfg_q.tx_ant_delay <= regs_cfg_data[15:0];
        REG_RX_ANT_DELAY:      cfg_q.rx_ant_delay <= regs_cfg_data[15:0];
        REG_RX_WINDOW:         cfg_q.rx_window <= regs_cfg_data[15:0];
        REG_RX_DELIM_LIMIT:    cfg_q.rx_delim_limit <= regs_cfg_data[SYMBOL_COUNT_WIDTH-1:0];
        REG_RX_BUF_LEN:        cfg_q.rx_buf_len <= regs_cfg_data[PAYLOAD_LENGTH_WIDTH:0];
        REG_RF_GAIN:           cfg_q.rf_gain <= regs_cfg_data[RF_GAIN_WIDTH-1:0];
        REG_RF_SETTLE:         cfg_q.rf_settle <= regs_cfg_data[15:0];
        REG_DC_SHIFT:          cfg_q.dc_shift <= regs_cfg_data[3:0];
        REG_BLANK: begin
          cfg_q.blank_level <= regs_cfg_data[8:0];
          cfg_q.blank_hold  <= regs_cfg_data[23:16];
        end
        REG_ACQ_CONFIG: begin
          cfg_q.acq_block <= regs_cfg_data[5:0];
          cfg_q.acq_shift <= regs_cfg_data[10:8];
        end
        REG_ACQ_THRESHOLD:     cfg_q.acq_threshold <= regs_cfg_data[24:0];
        REG_ACQ_ALPHA:         cfg_q.acq_alpha <= regs_cfg_data[15:0];
        REG_CARRIER_RATE:      cfg_q.carrier_rate <= regs_cfg_data;
        REG_CLOCK_RATIO:       cfg_q.clock_ratio <= regs_cfg_data[15:0];
        REG_CLOCK_RATE:        cfg_q.clock_rate <= regs_cfg_data;
        REG_P_REF:             cfg_q.p_ref <= regs_cfg_data[TAP_WIDTH-1:0];
        REG_STS_OFFSET:        cfg_q.sts_offset <= regs_cfg_data[TAP_WIDTH-1:0];
        REG_DELIM_CONFIG: begin
          cfg_q.delim_shift <= regs_cfg_data[4:0];
          cfg_q.delim_beta  <= regs_cfg_data[15:8];
        end
        REG_RAKE_SHIFT: begin
          cfg_q.rake_shift    <= regs_cfg_data[4:0];
          cfg_q.payload_shift <= regs_cfg_data[12:8];
        end
        REG_FP_CONFIG: begin
          cfg_q.fp_shift      <= regs_cfg_data[4:0];
          cfg_q.fp_noise_log2 <= regs_cfg_data[10:8];
          cfg_q.fp_window     <= regs_cfg_data[25:16];
        end
        REG_FP_NOISE_OFFSET:   cfg_q.fp_noise_offset <= regs_cfg_data[TAP_WIDTH-1:0];
        REG_FP_THRESHOLD: begin
          cfg_q.fp_noise_factor  <= regs_cfg_data[7:0];
          cfg_q.fp_peak_fraction <= regs_cfg_data[15:8];
        end
        REG_ANGLE_OFFSET:      cfg_q.angle_offset <= regs_cfg_data[15:0];
        REG_TAMPER_CONFIG: begin
          cfg_q.tamper_late_taps      <= regs_cfg_data[7:0];
          cfg_q.tamper_early_taps     <= regs_cfg_data[15:8];
          cfg_q.tamper_power_fraction <= regs_cfg_data[23:16];
          cfg_q.tamper_early_fraction <= regs_cfg_data[31:24];
        end
        REG_AGC_CONFIG: begin
          cfg_q.agc_window     <= regs_cfg_data[3:0];
          cfg_q.agc_clip_run   <= regs_cfg_data[11:8];
          cfg_q.agc_clip_level <= regs_cfg_data[23:16];
        end
        REG_AGC_LEVELS: begin
          cfg_q.agc_low  <= regs_cfg_data[15:0];
          cfg_q.agc_high <= regs_cfg_data[31:16];
        end
        REG_TRACK_CONFIG: begin
          cfg_q.carrier_kp_shift <= regs_cfg_data[4:0];
          cfg_q.carrier_ki_shift <= regs_cfg_data[12:8];
          cfg_q.clock_kp_shift   <= regs_cfg_data[20:16];
          cfg_q.clock_ki_shift   <= regs_cfg_data[28:24];
          cfg_q.track_enable     <= regs_cfg_data[31];
        end
        REG_TRACK_SEQUENCE: begin
          cfg_q.seq_carrier_kp_shift <= regs_cfg_data[4:0];
          cfg_q.seq_carrier_ki_shift <= regs_cfg_data[12:8];
          cfg_q.seq_clock_kp_shift   <= regs_cfg_data[20:16];
          cfg_q.seq_clock_ki_shift   <= regs_cfg_data[28:24];
        end
        REG_NOTCH_CONFIG: begin
          cfg_q.notch_enable     <= regs_cfg_data[NOTCHES_PER_ANTENNA-1:0];
          cfg_q.notch_mu_shift   <= regs_cfg_data[11:8];
          cfg_q.notch_freq_shift <= regs_cfg_data[15:12];
        end
        REG_NOTCH_LEVEL: begin
          cfg_q.notch_find_level <= regs_cfg_data[7:0];
          cfg_q.notch_lose_level <= regs_cfg_data[23:16];
        end
        REG_ROUND_CTRL: begin
          cfg_q.round_responder    <= regs_cfg_data[0];
          cfg_q.round_double_sided <= regs_cfg_data[1];
        end
        REG_ROUND_REPLY_DELAY: cfg_q.round_reply_delay <= regs_cfg_data;
        REG_ROUND_RX_DELAY:    cfg_q.round_rx_delay <= regs_cfg_data;
        REG_ROUND_RX_WINDOW:   cfg_q.round_rx_window <= regs_cfg_data[15:0];
        REG_ROUND_BUF_STRIDE:  cfg_q.round_buf_stride <= regs_cfg_data[15:0];
        REG_DUMP_ADDR_LO:      cfg_q.dump_addr[31:0] <= regs_cfg_data;
        REG_DUMP_ADDR_HI:      cfg_q.dump_addr[63:32] <= regs_cfg_data;
        REG_RX_BUF_ADDR_LO:    cfg_q.rx_buf_addr[31:0] <= regs_cfg_data;
        REG_RX_BUF_ADDR_HI:    cfg_q.rx_buf_addr[63:32] <= regs_cfg_data;
        REG_TX_BUF_ADDR_LO:    cfg_q.tx_buf_addr[31:0] <= regs_cfg_data;
        REG_TX_BUF_ADDR_HI:    cfg_q.tx_buf_addr[63:32] <= regs_cfg_data;
        REG_BUS_TIMEOUT:       cfg_q.bus_timeout <= regs_cfg_data[15:0];
        default:               ;
      endcase
    end
  end

  assign cfg_regs_cfg = cfg_q;

endmodule
