// Register read map

module mnr_regs_map
  import mnr_pkg::*;
#(
    localparam int CODE_WORDS = 8,
    localparam int CODE_STORE_BITS = CODE_WORDS * AXIL_DATA_WIDTH,
    localparam int NUM_NOTCHES = NUM_ANTENNAS * NOTCHES_PER_ANTENNA
) (
    input logic [AXIL_ADDR_WIDTH-1:0] regs_map_address,

    input mnr_seq_state_t           seq_map_state,
    input logic                     seq_map_busy,
    input logic                     seq_map_tx_active,
    input logic                     seq_map_rx_active,
    input mnr_round_status_t        seq_map_round_status,
    input logic                     dma_map_timeout_pending,
    input logic              [31:0] timebase_map_now,

    input logic [7:0] regs_map_time_high,
    input mnr_cfg_t regs_map_cfg,
    input logic [CODE_STORE_BITS-1:0] regs_map_code,
    // The count pulse of a loss of lock goes to the counters only.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_rx_result_t regs_map_rx_result,
    // verilator lint_on UNUSEDSIGNAL
    input logic [TIME_WIDTH-1:0] regs_map_tx_timestamp,
    input mnr_record_t [ROUND_MESSAGES_MAX-1:0] regs_map_records,

    input logic [NUM_IRQS-1:0] irq_map_status,
    input logic [NUM_IRQS-1:0] irq_map_enable,
    input logic [NUM_COUNTERS-1:0][COUNTER_WIDTH-1:0] counters_map_value,
    input logic [COUNTER_WIDTH-1:0] key_map_base,
    input logic [COUNTER_WIDTH-1:0] key_map_counter,
    input mnr_notch_status_t [NUM_NOTCHES-1:0] rx_map_notch_status,

    output logic [AXIL_DATA_WIDTH-1:0] map_regs_image,
    output logic                       map_regs_known
);
  localparam logic [AXIL_DATA_WIDTH-1:0] ID_VALUE = 32'h4D4E_5255;
  localparam int NONCE_WIDTH = 96;
  localparam int NUM_NONCE_WORDS = NONCE_WIDTH / AXIL_DATA_WIDTH;
  localparam int ADDRESS_LOW = 2;
  localparam int REGISTER_STRIDE = 4;
  localparam logic [AXIL_ADDR_WIDTH-1:0] REG_NONCE_LAST = REG_NONCE0 +
      12'(REGISTER_STRIDE * (NUM_NONCE_WORDS - 1));
  localparam logic [AXIL_ADDR_WIDTH-1:0] REG_CODE_LAST = REG_CODE0 + 12'(REGISTER_STRIDE * (CODE_WORDS - 1));
  localparam logic [AXIL_ADDR_WIDTH-1:0] REG_COUNTER_LAST = REG_COUNTER0 +
      12'(REGISTER_STRIDE * (NUM_COUNTERS - 1));
  localparam logic [AXIL_ADDR_WIDTH-1:0] REG_RECORD_LAST = REG_RECORD0 +
      12'(REGISTER_STRIDE * (RECORD_WORDS * ROUND_MESSAGES_MAX - 1));
  localparam logic [AXIL_ADDR_WIDTH-1:0] REG_NOTCH_LAST = REG_NOTCH_STATUS0 +
      12'(REGISTER_STRIDE * (NUM_NOTCHES - 1));

  // Address map
  function automatic logic register_known(input logic [AXIL_ADDR_WIDTH-1:0] address);
    case (address)
      REG_ID, REG_CMD, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_TIME_LO, REG_TIME_HI,
      REG_OP_CTRL, REG_CODE_LEN, REG_PRE_SYMBOLS, REG_STS_PULSES, REG_TX_HEADER, REG_TX_TIME_LO,
      REG_TX_TIME_HI, REG_RX_TIME_LO, REG_RX_TIME_HI, REG_TX_ANT_DELAY, REG_RX_ANT_DELAY,
      REG_RX_WINDOW, REG_RX_DELIM_LIMIT, REG_RX_BUF_LEN, REG_RF_GAIN, REG_RF_SETTLE,
      REG_DC_SHIFT, REG_BLANK, REG_ACQ_CONFIG, REG_ACQ_THRESHOLD, REG_ACQ_ALPHA,
      REG_CARRIER_RATE, REG_CLOCK_RATIO, REG_CLOCK_RATE, REG_P_REF, REG_STS_OFFSET,
      REG_DELIM_CONFIG, REG_RAKE_SHIFT, REG_FP_CONFIG, REG_FP_NOISE_OFFSET, REG_FP_THRESHOLD,
      REG_ANGLE_OFFSET, REG_TAMPER_CONFIG, REG_AGC_CONFIG, REG_AGC_LEVELS, REG_TRACK_CONFIG,
      REG_NOTCH_CONFIG, REG_NOTCH_LEVEL, REG_DUMP_ADDR_LO, REG_DUMP_ADDR_HI,
      REG_RX_BUF_ADDR_LO, REG_RX_BUF_ADDR_HI, REG_TX_BUF_ADDR_LO, REG_TX_BUF_ADDR_HI,
      REG_BUS_TIMEOUT, REG_TRACK_SEQUENCE, REG_ROUND_CTRL, REG_ROUND_REPLY_DELAY, REG_ROUND_RX_DELAY,
      REG_ROUND_RX_WINDOW, REG_ROUND_BUF_STRIDE, REG_COUNTER_BASE, REG_COUNTER, REG_RX_STATUS,
      REG_RX_TS_LO, REG_RX_TS_HI, REG_RX_HEADER, REG_RX_FIRST_PATH, REG_RX_PEAK_POWER,
      REG_RX_NOISE_POWER, REG_RX_FRAMES, REG_RX_ANGLE, REG_RX_CARRIER_RATE,
      REG_RX_STS_FIRST_PATH, REG_RX_STS_POWER, REG_RX_FP_POWER, REG_RX_FIT_RESIDUAL,
      REG_RX_TIMING_CORRECTION, REG_RX_CLOCK_RATE, REG_TX_TS_LO, REG_TX_TS_HI, REG_ROUND_STATUS:
      return 1'b1;
      default: begin
        return (address >= REG_KEY0 && address <= REG_NONCE_LAST) ||
            (address >= REG_CODE0 && address <= REG_CODE_LAST) ||
            (address >= REG_COUNTER0 && address <= REG_COUNTER_LAST) ||
            (address >= REG_NOTCH_STATUS0 && address <= REG_NOTCH_LAST) ||
            (address >= REG_RECORD0 && address <= REG_RECORD_LAST);
      end
    endcase
  endfunction

  // Record words: timestamp low, timestamp high and flags, quality, angle and tap
  function automatic logic [AXIL_DATA_WIDTH-1:0] record_word(input mnr_record_t record,
                                                             input logic [1:0] word);
    logic [AXIL_DATA_WIDTH-1:0] image;
    image = '0;
    unique case (word)
      2'd0: image = record.timestamp[31:0];
      2'd1: begin
        image[7:0] = record.timestamp[TIME_WIDTH-1:32];
        image[8]   = record.valid;
        image[9]   = record.transmit;
        image[10]  = record.header_ok;
        image[11]  = record.payload_ok;
        image[12]  = record.sts_checked;
        image[13]  = record.tamper;
        image[14]  = record.unverified;
        image[15]  = record.lock_lost;
      end
      2'd2: image = record.quality;
      default: begin
        image[15:0] = record.angle;
        image[16+:TAP_WIDTH] = record.fp_tap;
      end
    endcase
    return image;
  endfunction

  // Read value of the addressed register
  always_comb begin
    map_regs_image = '0;
    case (regs_map_address)
      REG_ID: map_regs_image = ID_VALUE;
      REG_STATUS: begin
        map_regs_image[3:0] = seq_map_state;
        map_regs_image[4]   = seq_map_busy;
        map_regs_image[5]   = dma_map_timeout_pending;
        map_regs_image[6]   = seq_map_tx_active;
        map_regs_image[7]   = seq_map_rx_active;
      end
      REG_IRQ_STATUS: map_regs_image[NUM_IRQS-1:0] = irq_map_status;
      REG_IRQ_ENABLE: map_regs_image[NUM_IRQS-1:0] = irq_map_enable;
      REG_TIME_LO: map_regs_image = timebase_map_now;
      REG_TIME_HI: map_regs_image[7:0] = regs_map_time_high;
      REG_OP_CTRL: begin
        map_regs_image[0] = regs_map_cfg.tx_delayed;
        map_regs_image[1] = regs_map_cfg.rx_delayed;
        map_regs_image[2] = regs_map_cfg.dump_enable;
        map_regs_image[3] = regs_map_cfg.tamper_policy;
        map_regs_image[4] = regs_map_cfg.dc_enable;
        map_regs_image[5] = regs_map_cfg.cfar_enable;
        map_regs_image[6] = regs_map_cfg.agc_enable;
      end
      REG_CODE_LEN: map_regs_image[CODE_LEN_WIDTH-1:0] = regs_map_cfg.code_len;
      REG_PRE_SYMBOLS: map_regs_image[SYMBOL_COUNT_WIDTH-1:0] = regs_map_cfg.pre_symbols;
      REG_STS_PULSES: map_regs_image[SYMBOL_COUNT_WIDTH-1:0] = regs_map_cfg.sts_pulses;
      REG_TX_HEADER: map_regs_image[HEADER_FIELD_BITS-1:0] = regs_map_cfg.tx_header;
      REG_TX_TIME_LO: map_regs_image = regs_map_cfg.tx_time[31:0];
      REG_TX_TIME_HI: map_regs_image[7:0] = regs_map_cfg.tx_time[TIME_WIDTH-1:32];
      REG_RX_TIME_LO: map_regs_image = regs_map_cfg.rx_time[31:0];
      REG_RX_TIME_HI: map_regs_image[7:0] = regs_map_cfg.rx_time[TIME_WIDTH-1:32];
      REG_TX_ANT_DELAY: map_regs_image[15:0] = regs_map_cfg.tx_ant_delay;
      REG_RX_ANT_DELAY: map_regs_image[15:0] = regs_map_cfg.rx_ant_delay;
      REG_RX_WINDOW: map_regs_image[15:0] = regs_map_cfg.rx_window;
      REG_RX_DELIM_LIMIT: map_regs_image[SYMBOL_COUNT_WIDTH-1:0] = regs_map_cfg.rx_delim_limit;
      REG_RX_BUF_LEN: map_regs_image[PAYLOAD_LENGTH_WIDTH:0] = regs_map_cfg.rx_buf_len;
      REG_RF_GAIN: map_regs_image[RF_GAIN_WIDTH-1:0] = regs_map_cfg.rf_gain;
      REG_RF_SETTLE: map_regs_image[15:0] = regs_map_cfg.rf_settle;
      REG_DC_SHIFT: map_regs_image[3:0] = regs_map_cfg.dc_shift;
      REG_BLANK: begin
        map_regs_image[8:0]   = regs_map_cfg.blank_level;
        map_regs_image[23:16] = regs_map_cfg.blank_hold;
      end
      REG_ACQ_CONFIG: begin
        map_regs_image[5:0]  = regs_map_cfg.acq_block;
        map_regs_image[10:8] = regs_map_cfg.acq_shift;
      end
      REG_ACQ_THRESHOLD: map_regs_image[24:0] = regs_map_cfg.acq_threshold;
      REG_ACQ_ALPHA: map_regs_image[15:0] = regs_map_cfg.acq_alpha;
      REG_CARRIER_RATE: map_regs_image = regs_map_cfg.carrier_rate;
      REG_CLOCK_RATIO: map_regs_image[15:0] = regs_map_cfg.clock_ratio;
      REG_CLOCK_RATE: map_regs_image = regs_map_cfg.clock_rate;
      REG_P_REF: map_regs_image[TAP_WIDTH-1:0] = regs_map_cfg.p_ref;
      REG_STS_OFFSET: map_regs_image[TAP_WIDTH-1:0] = regs_map_cfg.sts_offset;
      REG_DELIM_CONFIG: begin
        map_regs_image[4:0]  = regs_map_cfg.delim_shift;
        map_regs_image[15:8] = regs_map_cfg.delim_beta;
      end
      REG_RAKE_SHIFT: begin
        map_regs_image[4:0]  = regs_map_cfg.rake_shift;
        map_regs_image[12:8] = regs_map_cfg.payload_shift;
      end
      REG_FP_CONFIG: begin
        map_regs_image[4:0]   = regs_map_cfg.fp_shift;
        map_regs_image[10:8]  = regs_map_cfg.fp_noise_log2;
        map_regs_image[25:16] = regs_map_cfg.fp_window;
      end
      REG_FP_NOISE_OFFSET: map_regs_image[TAP_WIDTH-1:0] = regs_map_cfg.fp_noise_offset;
      REG_FP_THRESHOLD: begin
        map_regs_image[7:0]  = regs_map_cfg.fp_noise_factor;
        map_regs_image[15:8] = regs_map_cfg.fp_peak_fraction;
      end
      REG_ANGLE_OFFSET: map_regs_image[15:0] = regs_map_cfg.angle_offset;
      REG_TAMPER_CONFIG: begin
        map_regs_image[7:0]   = regs_map_cfg.tamper_late_taps;
        map_regs_image[15:8]  = regs_map_cfg.tamper_early_taps;
        map_regs_image[23:16] = regs_map_cfg.tamper_power_fraction;
        map_regs_image[31:24] = regs_map_cfg.tamper_early_fraction;
      end
      REG_AGC_CONFIG: begin
        map_regs_image[3:0]   = regs_map_cfg.agc_window;
        map_regs_image[11:8]  = regs_map_cfg.agc_clip_run;
        map_regs_image[23:16] = regs_map_cfg.agc_clip_level;
      end
      REG_AGC_LEVELS: begin
        map_regs_image[15:0]  = regs_map_cfg.agc_low;
        map_regs_image[31:16] = regs_map_cfg.agc_high;
      end
      REG_TRACK_CONFIG: begin
        map_regs_image[4:0]   = regs_map_cfg.carrier_kp_shift;
        map_regs_image[12:8]  = regs_map_cfg.carrier_ki_shift;
        map_regs_image[20:16] = regs_map_cfg.clock_kp_shift;
        map_regs_image[28:24] = regs_map_cfg.clock_ki_shift;
        map_regs_image[31]    = regs_map_cfg.track_enable;
      end
      REG_TRACK_SEQUENCE: begin
        map_regs_image[4:0]   = regs_map_cfg.seq_carrier_kp_shift;
        map_regs_image[12:8]  = regs_map_cfg.seq_carrier_ki_shift;
        map_regs_image[20:16] = regs_map_cfg.seq_clock_kp_shift;
        map_regs_image[28:24] = regs_map_cfg.seq_clock_ki_shift;
      end
      REG_NOTCH_CONFIG: begin
        map_regs_image[NOTCHES_PER_ANTENNA-1:0] = regs_map_cfg.notch_enable;
        map_regs_image[11:8] = regs_map_cfg.notch_mu_shift;
        map_regs_image[15:12] = regs_map_cfg.notch_freq_shift;
      end
      REG_NOTCH_LEVEL: begin
        map_regs_image[7:0]   = regs_map_cfg.notch_find_level;
        map_regs_image[23:16] = regs_map_cfg.notch_lose_level;
      end
      REG_ROUND_CTRL: begin
        map_regs_image[0] = regs_map_cfg.round_responder;
        map_regs_image[1] = regs_map_cfg.round_double_sided;
      end
      REG_ROUND_REPLY_DELAY: map_regs_image = regs_map_cfg.round_reply_delay;
      REG_ROUND_RX_DELAY: map_regs_image = regs_map_cfg.round_rx_delay;
      REG_ROUND_RX_WINDOW: map_regs_image[15:0] = regs_map_cfg.round_rx_window;
      REG_ROUND_BUF_STRIDE: map_regs_image[15:0] = regs_map_cfg.round_buf_stride;
      REG_DUMP_ADDR_LO: map_regs_image = regs_map_cfg.dump_addr[31:0];
      REG_DUMP_ADDR_HI: map_regs_image = regs_map_cfg.dump_addr[63:32];
      REG_RX_BUF_ADDR_LO: map_regs_image = regs_map_cfg.rx_buf_addr[31:0];
      REG_RX_BUF_ADDR_HI: map_regs_image = regs_map_cfg.rx_buf_addr[63:32];
      REG_TX_BUF_ADDR_LO: map_regs_image = regs_map_cfg.tx_buf_addr[31:0];
      REG_TX_BUF_ADDR_HI: map_regs_image = regs_map_cfg.tx_buf_addr[63:32];
      REG_BUS_TIMEOUT: map_regs_image[15:0] = regs_map_cfg.bus_timeout;
      REG_COUNTER_BASE: map_regs_image = key_map_base;
      REG_COUNTER: map_regs_image = key_map_counter;
      REG_RX_STATUS: begin
        map_regs_image[0] = regs_map_rx_result.valid;
        map_regs_image[1] = regs_map_rx_result.header_ok;
        map_regs_image[2] = regs_map_rx_result.payload_ok;
        map_regs_image[3] = regs_map_rx_result.sts_checked;
        map_regs_image[4] = regs_map_rx_result.tamper;
        map_regs_image[5] = regs_map_rx_result.unverified;
        map_regs_image[6] = regs_map_rx_result.ts_valid;
        map_regs_image[7] = regs_map_rx_result.lock_lost;
      end
      REG_RX_TS_LO: map_regs_image = regs_map_rx_result.timestamp[31:0];
      REG_RX_TS_HI: map_regs_image[7:0] = regs_map_rx_result.timestamp[TIME_WIDTH-1:32];
      REG_RX_HEADER: map_regs_image[HEADER_FIELD_BITS-1:0] = regs_map_rx_result.header;
      REG_RX_FIRST_PATH: begin
        map_regs_image[TAP_WIDTH-1:0] = regs_map_rx_result.fp_tap;
        map_regs_image[16+:UNIT_FRACTION_WIDTH] = regs_map_rx_result.fp_fraction;
      end
      REG_RX_PEAK_POWER: map_regs_image = regs_map_rx_result.peak_power;
      REG_RX_NOISE_POWER: map_regs_image = regs_map_rx_result.noise_power;
      REG_RX_FRAMES: map_regs_image[SYMBOL_COUNT_WIDTH-1:0] = regs_map_rx_result.frames;
      REG_RX_ANGLE: map_regs_image[15:0] = regs_map_rx_result.angle;
      REG_RX_CARRIER_RATE: map_regs_image = regs_map_rx_result.carrier_rate;
      REG_RX_STS_FIRST_PATH: map_regs_image[TAP_WIDTH-1:0] = regs_map_rx_result.sts_tap;
      REG_RX_STS_POWER: map_regs_image = regs_map_rx_result.sts_power;
      REG_RX_FP_POWER: map_regs_image = regs_map_rx_result.fp_power;
      REG_RX_FIT_RESIDUAL: map_regs_image = regs_map_rx_result.fit_residual;
      REG_RX_TIMING_CORRECTION: map_regs_image = 32'(regs_map_rx_result.timing_correction);
      REG_RX_CLOCK_RATE: map_regs_image = regs_map_rx_result.clock_rate;
      REG_TX_TS_LO: map_regs_image = regs_map_tx_timestamp[31:0];
      REG_TX_TS_HI: map_regs_image[7:0] = regs_map_tx_timestamp[TIME_WIDTH-1:32];
      REG_ROUND_STATUS: begin
        map_regs_image[0] = seq_map_round_status.active;
        map_regs_image[1] = seq_map_round_status.complete;
        map_regs_image[2] = seq_map_round_status.failed;
        map_regs_image[5:4] = seq_map_round_status.message;
        map_regs_image[11:8] = seq_map_round_status.cause;
      end
      default: begin
        if (regs_map_address >= REG_CODE0 && regs_map_address <= REG_CODE_LAST) begin
          map_regs_image = regs_map_code[AXIL_DATA_WIDTH*regs_map_address[ADDRESS_LOW+:3]+:AXIL_DATA_WIDTH];
        end else if (regs_map_address >= REG_COUNTER0 && regs_map_address <= REG_COUNTER_LAST) begin
          map_regs_image = counters_map_value[regs_map_address[ADDRESS_LOW+:4]];
        end else if (regs_map_address >= REG_NOTCH_STATUS0 && regs_map_address <= REG_NOTCH_LAST) begin
          map_regs_image[31] = rx_map_notch_status[regs_map_address[ADDRESS_LOW+:2]].found;
          map_regs_image[NOTCH_FREQ_WIDTH-1:0] = rx_map_notch_status[regs_map_address[ADDRESS_LOW+:2]].frequency;
        end else if (regs_map_address >= REG_RECORD0 && regs_map_address <= REG_RECORD_LAST) begin
          map_regs_image = record_word(
            regs_map_records[regs_map_address[ADDRESS_LOW+2+:ROUND_MESSAGE_WIDTH]],
            regs_map_address[ADDRESS_LOW+:2]
          );
        end
      end
    endcase
  end

  assign map_regs_known = register_known(regs_map_address);

endmodule
