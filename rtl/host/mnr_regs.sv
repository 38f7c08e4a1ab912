// Host register file

module mnr_regs
  import mnr_pkg::*;
#(
    localparam int KeyWidth = 128,
    localparam int NonceWidth = 96,
    localparam int CodeBits = 2 * CODE_LEN_MAX,
    localparam int StrobeWidth = AXIL_DATA_WIDTH / 8
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    // verilator lint_off UNUSEDSIGNAL
    // Protection is not checked, and address bits 1:0 are ignored because
    // every register is a whole word.
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [AXIL_ADDR_WIDTH-1:0] s_axil_awaddr,
    input  logic [                2:0] s_axil_awprot,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    input  logic [AXIL_DATA_WIDTH-1:0] s_axil_wdata,
    input  logic [    StrobeWidth-1:0] s_axil_wstrb,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    output logic [                1:0] s_axil_bresp,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    input  logic [AXIL_ADDR_WIDTH-1:0] s_axil_araddr,
    input  logic [                2:0] s_axil_arprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    output logic [AXIL_DATA_WIDTH-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,

    // Time base
    input  logic [TIME_WIDTH-1:0] timebase_regs_now,
    output logic                  regs_timebase_load,
    output logic [TIME_WIDTH-1:0] regs_timebase_value,

    // Configuration, commands and tables
    output mnr_cfg_t                     regs_all_cfg,
    output mnr_cmd_t                     regs_seq_cmd,
    output logic     [     CodeBits-1:0] regs_acq_code,
    output logic     [     KeyWidth-1:0] regs_sts_key,
    output logic     [   NonceWidth-1:0] regs_sts_nonce,
    output logic     [COUNTER_WIDTH-1:0] regs_sts_counter,

    // Sequencer status and events
    input mnr_seq_state_t                     seq_regs_state,
    input logic                               seq_regs_busy,
    input logic                               seq_regs_tx_active,
    input logic                               seq_regs_rx_active,
    input mnr_events_t                        seq_regs_events,
    input mnr_events_t                        seq_regs_extra_events,
    input logic           [     NUM_IRQS-1:0] seq_regs_irq_set,
    input logic                               seq_regs_rx_start,
    input logic                               seq_regs_sts_capture,
    input logic                               seq_regs_counter_advance,
    input logic           [COUNTER_WIDTH-1:0] seq_regs_counter_amount,
    input logic                               dma_regs_timeout_pending,

    // Ranging round status and records
    input mnr_round_status_t                           seq_regs_round_status,
    input logic                                        seq_regs_round_start,
    input logic                                        seq_regs_record_write,
    input logic              [ROUND_MESSAGE_WIDTH-1:0] seq_regs_record_message,
    input mnr_record_t                                 seq_regs_record,

    // Results
    input mnr_rx_result_t                                                rx_regs_result,
    input mnr_notch_status_t [NUM_ANTENNAS-1:0][NOTCHES_PER_ANTENNA-1:0] rx_regs_notch_status,
    // verilator lint_off UNUSEDSIGNAL
    // Only the start pulse and the timestamp are read here.
    input mnr_tx_status_t                                                tx_regs_status,
    // verilator lint_on UNUSEDSIGNAL

    // Interrupt
    output logic mnr_host_irq
);

  localparam logic [AXIL_DATA_WIDTH-1:0] IdValue = 32'h4D4E_5255;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam int CodeWords = 8;
  localparam int CodeStoreBits = CodeWords * AXIL_DATA_WIDTH;
  localparam int NumKeyWords = KeyWidth / AXIL_DATA_WIDTH;
  localparam int NumNonceWords = NonceWidth / AXIL_DATA_WIDTH;
  localparam int AddressLow = 2;
  localparam int SampleUnitBits = $clog2(UNITS_PER_SAMPLE);
  localparam int RegisterStride = 4;
  localparam logic [AXIL_ADDR_WIDTH-1:0] RegKeyLast = REG_KEY0 + 12'(RegisterStride * (NumKeyWords - 1));
  localparam logic [AXIL_ADDR_WIDTH-1:0] RegNonceLast = REG_NONCE0 +
      12'(RegisterStride * (NumNonceWords - 1));
  localparam logic [AXIL_ADDR_WIDTH-1:0] RegCodeLast = REG_CODE0 + 12'(RegisterStride * (CodeWords - 1));
  localparam logic [AXIL_ADDR_WIDTH-1:0] RegCounterLast = REG_COUNTER0 +
      12'(RegisterStride * (NUM_COUNTERS - 1));
  localparam int NumNotches = NUM_ANTENNAS * NOTCHES_PER_ANTENNA;
  localparam logic [AXIL_ADDR_WIDTH-1:0] RegRecordLast = REG_RECORD0 +
      12'(RegisterStride * (RECORD_WORDS * ROUND_MESSAGES_MAX - 1));
  localparam logic [AXIL_ADDR_WIDTH-1:0] RegNotchLast = REG_NOTCH_STATUS0 +
      12'(RegisterStride * (NumNotches - 1));

  // Configuration reset values
  localparam mnr_cfg_t CfgReset = '{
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
      rake_shift: 5'd12,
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
      notch_enable: '1,
      notch_mu_shift: 4'd6,
      notch_freq_shift: 4'd8,
      notch_find_level: 8'd224,
      notch_lose_level: 8'd192,
      round_rx_window: 16'd16,
      default: '0
  };

  // Bus state
  logic                                                                accept_q;
  logic                                                                aw_held_q;
  logic              [AXIL_ADDR_WIDTH-1:AddressLow]                    aw_address_q;
  logic                                                                w_held_q;
  logic              [         AXIL_DATA_WIDTH-1:0]                    w_data_q;
  logic              [             StrobeWidth-1:0]                    w_strobe_q;
  logic                                                                b_valid_q;
  logic              [                         1:0]                    b_resp_q;
  logic                                                                r_valid_q;
  logic              [         AXIL_DATA_WIDTH-1:0]                    r_data_q;
  logic              [                         1:0]                    r_resp_q;

  // Register state
  mnr_cfg_t                                                            cfg_q;
  mnr_cmd_t                                                            cmd_q;
  logic              [           CodeStoreBits-1:0]                    code_q;
  logic              [                         7:0]                    time_high_q;
  logic              [                        31:0]                    time_load_low_q;
  logic                                                                time_load_q;
  logic              [              TIME_WIDTH-1:0]                    time_load_value_q;
  mnr_rx_result_t                                                      rx_result_q;
  logic              [              TIME_WIDTH-1:0]                    tx_timestamp_q;
  mnr_notch_status_t [              NumNotches-1:0]                    notch_status_flat;
  mnr_record_t       [      ROUND_MESSAGES_MAX-1:0]                    records_q;

  // Submodule outputs
  logic              [                NUM_IRQS-1:0]                    irq_status;
  logic              [                NUM_IRQS-1:0]                    irq_enable;
  logic              [            NUM_COUNTERS-1:0][COUNTER_WIDTH-1:0] counter_value;
  logic              [           COUNTER_WIDTH-1:0]                    counter_base;

  // Handshakes
  logic                                                                aw_fire_p0;
  logic                                                                w_fire_p0;
  logic                                                                ar_fire_p0;
  logic                                                                write_fire_p0;
  logic              [         AXIL_ADDR_WIDTH-1:0]                    write_address_p0;
  logic              [         AXIL_DATA_WIDTH-1:0]                    write_raw_p0;
  logic              [         AXIL_DATA_WIDTH-1:0]                    write_mask_p0;
  logic              [         AXIL_DATA_WIDTH-1:0]                    write_bits_p0;
  logic              [         AXIL_DATA_WIDTH-1:0]                    write_merged_p0;
  logic              [         AXIL_DATA_WIDTH-1:0]                    write_image_p0;
  logic                                                                write_known_p0;
  logic              [         AXIL_ADDR_WIDTH-1:0]                    read_address_p0;
  logic              [         AXIL_DATA_WIDTH-1:0]                    read_image_p0;
  logic                                                                read_known_p0;

  // Decoded write side effects
  logic                                                                write_cmd_p0;
  logic                                                                write_key_p0;
  logic                                                                write_nonce_p0;
  logic                                                                write_base_p0;
  logic              [                         1:0]                    key_word_p0;
  logic              [                NUM_IRQS-1:0]                    irq_clear_p0;
  logic                                                                irq_enable_write_p0;
  logic              [                NUM_IRQS-1:0]                    irq_set_p0;
  logic                                                                counter_clear_p0;
  logic                                                                key_commit_p0;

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
      REG_BUS_TIMEOUT, REG_ROUND_CTRL, REG_ROUND_REPLY_DELAY, REG_ROUND_RX_DELAY,
      REG_ROUND_RX_WINDOW, REG_ROUND_BUF_STRIDE, REG_COUNTER_BASE, REG_COUNTER, REG_RX_STATUS,
      REG_RX_TS_LO, REG_RX_TS_HI, REG_RX_HEADER, REG_RX_FIRST_PATH, REG_RX_PEAK_POWER,
      REG_RX_NOISE_POWER, REG_RX_FRAMES, REG_RX_ANGLE, REG_RX_CARRIER_RATE,
      REG_RX_STS_FIRST_PATH, REG_RX_STS_POWER, REG_RX_FP_POWER, REG_RX_FIT_RESIDUAL,
      REG_RX_TIMING_CORRECTION, REG_RX_CLOCK_RATE, REG_TX_TS_LO, REG_TX_TS_HI, REG_ROUND_STATUS:
      return 1'b1;
      default: begin
        return (address >= REG_KEY0 && address <= RegNonceLast) ||
            (address >= REG_CODE0 && address <= RegCodeLast) ||
            (address >= REG_COUNTER0 && address <= RegCounterLast) ||
            (address >= REG_NOTCH_STATUS0 && address <= RegNotchLast) ||
            (address >= REG_RECORD0 && address <= RegRecordLast);
      end
    endcase
  endfunction

  // Read value of one register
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
      end
      2'd2: image = record.quality;
      default: begin
        image[15:0] = record.angle;
        image[16+:TAP_WIDTH] = record.fp_tap;
      end
    endcase
    return image;
  endfunction

  function automatic logic [AXIL_DATA_WIDTH-1:0] register_image(
      input logic [AXIL_ADDR_WIDTH-1:0] address);
    logic [AXIL_DATA_WIDTH-1:0] image;
    image = '0;
    case (address)
      REG_ID: image = IdValue;
      REG_STATUS: begin
        image[3:0] = seq_regs_state;
        image[4]   = seq_regs_busy;
        image[5]   = dma_regs_timeout_pending;
        image[6]   = seq_regs_tx_active;
        image[7]   = seq_regs_rx_active;
      end
      REG_IRQ_STATUS: image[NUM_IRQS-1:0] = irq_status;
      REG_IRQ_ENABLE: image[NUM_IRQS-1:0] = irq_enable;
      REG_TIME_LO: image = timebase_regs_now[31:0];
      REG_TIME_HI: image[7:0] = time_high_q;
      REG_OP_CTRL: begin
        image[0] = cfg_q.tx_delayed;
        image[1] = cfg_q.rx_delayed;
        image[2] = cfg_q.dump_enable;
        image[3] = cfg_q.tamper_policy;
        image[4] = cfg_q.dc_enable;
        image[5] = cfg_q.cfar_enable;
        image[6] = cfg_q.agc_enable;
      end
      REG_CODE_LEN: image[CODE_LEN_WIDTH-1:0] = cfg_q.code_len;
      REG_PRE_SYMBOLS: image[SYMBOL_COUNT_WIDTH-1:0] = cfg_q.pre_symbols;
      REG_STS_PULSES: image[SYMBOL_COUNT_WIDTH-1:0] = cfg_q.sts_pulses;
      REG_TX_HEADER: image[HEADER_FIELD_BITS-1:0] = cfg_q.tx_header;
      REG_TX_TIME_LO: image = cfg_q.tx_time[31:0];
      REG_TX_TIME_HI: image[7:0] = cfg_q.tx_time[TIME_WIDTH-1:32];
      REG_RX_TIME_LO: image = cfg_q.rx_time[31:0];
      REG_RX_TIME_HI: image[7:0] = cfg_q.rx_time[TIME_WIDTH-1:32];
      REG_TX_ANT_DELAY: image[15:0] = cfg_q.tx_ant_delay;
      REG_RX_ANT_DELAY: image[15:0] = cfg_q.rx_ant_delay;
      REG_RX_WINDOW: image[15:0] = cfg_q.rx_window;
      REG_RX_DELIM_LIMIT: image[SYMBOL_COUNT_WIDTH-1:0] = cfg_q.rx_delim_limit;
      REG_RX_BUF_LEN: image[PAYLOAD_LENGTH_WIDTH:0] = cfg_q.rx_buf_len;
      REG_RF_GAIN: image[RF_GAIN_WIDTH-1:0] = cfg_q.rf_gain;
      REG_RF_SETTLE: image[15:0] = cfg_q.rf_settle;
      REG_DC_SHIFT: image[3:0] = cfg_q.dc_shift;
      REG_BLANK: begin
        image[8:0]   = cfg_q.blank_level;
        image[23:16] = cfg_q.blank_hold;
      end
      REG_ACQ_CONFIG: begin
        image[5:0]  = cfg_q.acq_block;
        image[10:8] = cfg_q.acq_shift;
      end
      REG_ACQ_THRESHOLD: image[24:0] = cfg_q.acq_threshold;
      REG_ACQ_ALPHA: image[15:0] = cfg_q.acq_alpha;
      REG_CARRIER_RATE: image = cfg_q.carrier_rate;
      REG_CLOCK_RATIO: image[15:0] = cfg_q.clock_ratio;
      REG_CLOCK_RATE: image = cfg_q.clock_rate;
      REG_P_REF: image[TAP_WIDTH-1:0] = cfg_q.p_ref;
      REG_STS_OFFSET: image[TAP_WIDTH-1:0] = cfg_q.sts_offset;
      REG_DELIM_CONFIG: begin
        image[4:0]  = cfg_q.delim_shift;
        image[15:8] = cfg_q.delim_beta;
      end
      REG_RAKE_SHIFT: begin
        image[4:0]  = cfg_q.rake_shift;
        image[12:8] = cfg_q.payload_shift;
      end
      REG_FP_CONFIG: begin
        image[4:0]   = cfg_q.fp_shift;
        image[10:8]  = cfg_q.fp_noise_log2;
        image[25:16] = cfg_q.fp_window;
      end
      REG_FP_NOISE_OFFSET: image[TAP_WIDTH-1:0] = cfg_q.fp_noise_offset;
      REG_FP_THRESHOLD: begin
        image[7:0]  = cfg_q.fp_noise_factor;
        image[15:8] = cfg_q.fp_peak_fraction;
      end
      REG_ANGLE_OFFSET: image[15:0] = cfg_q.angle_offset;
      REG_TAMPER_CONFIG: begin
        image[7:0]   = cfg_q.tamper_late_taps;
        image[15:8]  = cfg_q.tamper_early_taps;
        image[23:16] = cfg_q.tamper_power_fraction;
        image[31:24] = cfg_q.tamper_early_fraction;
      end
      REG_AGC_CONFIG: begin
        image[3:0]   = cfg_q.agc_window;
        image[11:8]  = cfg_q.agc_clip_run;
        image[23:16] = cfg_q.agc_clip_level;
      end
      REG_AGC_LEVELS: begin
        image[15:0]  = cfg_q.agc_low;
        image[31:16] = cfg_q.agc_high;
      end
      REG_TRACK_CONFIG: begin
        image[4:0]   = cfg_q.carrier_kp_shift;
        image[12:8]  = cfg_q.carrier_ki_shift;
        image[20:16] = cfg_q.clock_kp_shift;
        image[28:24] = cfg_q.clock_ki_shift;
        image[31]    = cfg_q.track_enable;
      end
      REG_NOTCH_CONFIG: begin
        image[NOTCHES_PER_ANTENNA-1:0] = cfg_q.notch_enable;
        image[11:8] = cfg_q.notch_mu_shift;
        image[15:12] = cfg_q.notch_freq_shift;
      end
      REG_NOTCH_LEVEL: begin
        image[7:0]   = cfg_q.notch_find_level;
        image[23:16] = cfg_q.notch_lose_level;
      end
      REG_ROUND_CTRL: begin
        image[0] = cfg_q.round_responder;
        image[1] = cfg_q.round_double_sided;
      end
      REG_ROUND_REPLY_DELAY: image = cfg_q.round_reply_delay;
      REG_ROUND_RX_DELAY: image = cfg_q.round_rx_delay;
      REG_ROUND_RX_WINDOW: image[15:0] = cfg_q.round_rx_window;
      REG_ROUND_BUF_STRIDE: image[15:0] = cfg_q.round_buf_stride;
      REG_DUMP_ADDR_LO: image = cfg_q.dump_addr[31:0];
      REG_DUMP_ADDR_HI: image = cfg_q.dump_addr[63:32];
      REG_RX_BUF_ADDR_LO: image = cfg_q.rx_buf_addr[31:0];
      REG_RX_BUF_ADDR_HI: image = cfg_q.rx_buf_addr[63:32];
      REG_TX_BUF_ADDR_LO: image = cfg_q.tx_buf_addr[31:0];
      REG_TX_BUF_ADDR_HI: image = cfg_q.tx_buf_addr[63:32];
      REG_BUS_TIMEOUT: image[15:0] = cfg_q.bus_timeout;
      REG_COUNTER_BASE: image = counter_base;
      REG_COUNTER: image = regs_sts_counter;
      REG_RX_STATUS: begin
        image[0] = rx_result_q.valid;
        image[1] = rx_result_q.header_ok;
        image[2] = rx_result_q.payload_ok;
        image[3] = rx_result_q.sts_checked;
        image[4] = rx_result_q.tamper;
        image[5] = rx_result_q.unverified;
        image[6] = rx_result_q.ts_valid;
      end
      REG_RX_TS_LO: image = rx_result_q.timestamp[31:0];
      REG_RX_TS_HI: image[7:0] = rx_result_q.timestamp[TIME_WIDTH-1:32];
      REG_RX_HEADER: image[HEADER_FIELD_BITS-1:0] = rx_result_q.header;
      REG_RX_FIRST_PATH: begin
        image[TAP_WIDTH-1:0] = rx_result_q.fp_tap;
        image[16+:UNIT_FRACTION_WIDTH] = rx_result_q.fp_fraction;
      end
      REG_RX_PEAK_POWER: image = rx_result_q.peak_power;
      REG_RX_NOISE_POWER: image = rx_result_q.noise_power;
      REG_RX_FRAMES: image[SYMBOL_COUNT_WIDTH-1:0] = rx_result_q.frames;
      REG_RX_ANGLE: image[15:0] = rx_result_q.angle;
      REG_RX_CARRIER_RATE: image = rx_result_q.carrier_rate;
      REG_RX_STS_FIRST_PATH: image[TAP_WIDTH-1:0] = rx_result_q.sts_tap;
      REG_RX_STS_POWER: image = rx_result_q.sts_power;
      REG_RX_FP_POWER: image = rx_result_q.fp_power;
      REG_RX_FIT_RESIDUAL: image = rx_result_q.fit_residual;
      REG_RX_TIMING_CORRECTION: image = 32'(rx_result_q.timing_correction);
      REG_RX_CLOCK_RATE: image = rx_result_q.clock_rate;
      REG_TX_TS_LO: image = tx_timestamp_q[31:0];
      REG_TX_TS_HI: image[7:0] = tx_timestamp_q[TIME_WIDTH-1:32];
      REG_ROUND_STATUS: begin
        image[0] = seq_regs_round_status.active;
        image[1] = seq_regs_round_status.complete;
        image[2] = seq_regs_round_status.failed;
        image[5:4] = seq_regs_round_status.message;
        image[11:8] = seq_regs_round_status.cause;
      end
      default: begin
        if (address >= REG_CODE0 && address <= RegCodeLast) begin
          image = code_q[AXIL_DATA_WIDTH*address[AddressLow+:3]+:AXIL_DATA_WIDTH];
        end else if (address >= REG_COUNTER0 && address <= RegCounterLast) begin
          image = counter_value[address[AddressLow+:4]];
        end else if (address >= REG_NOTCH_STATUS0 && address <= RegNotchLast) begin
          image[31] = notch_status_flat[address[AddressLow+:2]].found;
          image[NOTCH_FREQ_WIDTH-1:0] = notch_status_flat[address[AddressLow+:2]].frequency;
        end else if (address >= REG_RECORD0 && address <= RegRecordLast) begin
          image = record_word(records_q[address[AddressLow+2+:ROUND_MESSAGE_WIDTH]],
                              address[AddressLow+:2]);
        end
      end
    endcase
    return image;
  endfunction

  // Accept after the synchronized reset release only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
    end else if (!accept_q) begin
      accept_q <= 1'b1;
    end
  end

  assign s_axil_awready = accept_q && !aw_held_q && !b_valid_q;
  assign s_axil_wready = accept_q && !w_held_q && !b_valid_q;
  assign s_axil_arready = accept_q && !r_valid_q;

  assign aw_fire_p0 = s_axil_awvalid && s_axil_awready;
  assign w_fire_p0 = s_axil_wvalid && s_axil_wready;
  assign ar_fire_p0 = s_axil_arvalid && s_axil_arready;
  assign write_fire_p0 = (aw_held_q || aw_fire_p0) && (w_held_q || w_fire_p0);

  // Hold whichever half of a write arrives first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
    end else if (aw_fire_p0 || write_fire_p0) begin
      aw_held_q <= !write_fire_p0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_address_q <= '0;
    end else if (aw_fire_p0) begin
      aw_address_q <= s_axil_awaddr[AXIL_ADDR_WIDTH-1:AddressLow];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_held_q <= 1'b0;
    end else if (w_fire_p0 || write_fire_p0) begin
      w_held_q <= !write_fire_p0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_data_q   <= '0;
      w_strobe_q <= '0;
    end else if (w_fire_p0) begin
      w_data_q   <= s_axil_wdata;
      w_strobe_q <= s_axil_wstrb;
    end
  end

  // Select the write and merge its strobes
  assign write_address_p0 = {
    aw_held_q ? aw_address_q : s_axil_awaddr[AXIL_ADDR_WIDTH-1:AddressLow], 2'b00
  };
  assign write_raw_p0 = w_held_q ? w_data_q : s_axil_wdata;

  for (genvar lane = 0; lane < StrobeWidth; lane++) begin : g_strobe
    assign write_mask_p0[8*lane+:8] = {8{w_held_q ? w_strobe_q[lane] : s_axil_wstrb[lane]}};
  end

  assign write_bits_p0   = write_raw_p0 & write_mask_p0;
  assign write_image_p0  = register_image(write_address_p0);
  assign write_merged_p0 = (write_image_p0 & ~write_mask_p0) | write_bits_p0;
  assign write_known_p0  = register_known(write_address_p0);

  // Write response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= RespOkay;
    end else if (write_fire_p0 || (b_valid_q && s_axil_bready)) begin
      b_valid_q <= write_fire_p0;
      b_resp_q  <= write_known_p0 ? RespOkay : RespSlverr;
    end
  end

  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp = b_resp_q;

  // Read data, sampled at the AR handshake
  assign read_address_p0 = {s_axil_araddr[AXIL_ADDR_WIDTH-1:AddressLow], 2'b00};
  assign read_image_p0 = register_image(read_address_p0);
  assign read_known_p0 = register_known(read_address_p0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= RespOkay;
    end else if (ar_fire_p0 || (r_valid_q && s_axil_rready)) begin
      r_valid_q <= ar_fire_p0;
      r_data_q  <= read_known_p0 ? read_image_p0 : '0;
      r_resp_q  <= read_known_p0 ? RespOkay : RespSlverr;
    end
  end

  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata  = r_data_q;
  assign s_axil_rresp  = r_resp_q;

  // Snapshot the upper time bits on a TIME_LO read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_high_q <= '0;
    end else if (ar_fire_p0 && read_address_p0 == REG_TIME_LO) begin
      time_high_q <= timebase_regs_now[TIME_WIDTH-1:32];
    end
  end

  // Hold TIME_LO for the load, merged with its own byte strobes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_load_low_q <= '0;
    end else if (write_fire_p0 && write_address_p0 == REG_TIME_LO) begin
      time_load_low_q <= (time_load_low_q & ~write_mask_p0) | write_bits_p0;
    end
  end

  // Load the time base from a TIME_HI write, never while busy
  // A running operation holds absolute times, so a jump under it would move
  // its launch and deadlines. The write is then answered OKAY and dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_load_q <= 1'b0;
    end else begin
      time_load_q <= write_fire_p0 && write_address_p0 == REG_TIME_HI && !seq_regs_busy;
    end
  end

  // Clear the loaded value below one sample
  // Port times are whole samples, and a load between samples would launch
  // every delayed frame early by the fraction.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_load_value_q <= '0;
    end else if (write_fire_p0 && write_address_p0 == REG_TIME_HI) begin
      time_load_value_q <= {
        write_merged_p0[7:0], time_load_low_q[31:SampleUnitBits], SampleUnitBits'(0)
      };
    end
  end

  assign regs_timebase_load  = time_load_q;
  assign regs_timebase_value = time_load_value_q;

  // Configuration writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= CfgReset;
    end else if (write_fire_p0) begin
      case (write_address_p0)
        REG_OP_CTRL: begin
          cfg_q.tx_delayed    <= write_merged_p0[0];
          cfg_q.rx_delayed    <= write_merged_p0[1];
          cfg_q.dump_enable   <= write_merged_p0[2];
          cfg_q.tamper_policy <= write_merged_p0[3];
          cfg_q.dc_enable     <= write_merged_p0[4];
          cfg_q.cfar_enable   <= write_merged_p0[5];
          cfg_q.agc_enable    <= write_merged_p0[6];
        end
        REG_CODE_LEN:          cfg_q.code_len <= write_merged_p0[CODE_LEN_WIDTH-1:0];
        REG_PRE_SYMBOLS:       cfg_q.pre_symbols <= write_merged_p0[SYMBOL_COUNT_WIDTH-1:0];
        REG_STS_PULSES:        cfg_q.sts_pulses <= write_merged_p0[SYMBOL_COUNT_WIDTH-1:0];
        REG_TX_HEADER: begin
          cfg_q.tx_header <= {2'b00, write_merged_p0[HEADER_FIELD_BITS-3:0]};
        end
        REG_TX_TIME_LO:        cfg_q.tx_time[31:0] <= write_merged_p0;
        REG_TX_TIME_HI:        cfg_q.tx_time[TIME_WIDTH-1:32] <= write_merged_p0[7:0];
        REG_RX_TIME_LO:        cfg_q.rx_time[31:0] <= write_merged_p0;
        REG_RX_TIME_HI:        cfg_q.rx_time[TIME_WIDTH-1:32] <= write_merged_p0[7:0];
        REG_TX_ANT_DELAY:      cfg_q.tx_ant_delay <= write_merged_p0[15:0];
        REG_RX_ANT_DELAY:      cfg_q.rx_ant_delay <= write_merged_p0[15:0];
        REG_RX_WINDOW:         cfg_q.rx_window <= write_merged_p0[15:0];
        REG_RX_DELIM_LIMIT:    cfg_q.rx_delim_limit <= write_merged_p0[SYMBOL_COUNT_WIDTH-1:0];
        REG_RX_BUF_LEN:        cfg_q.rx_buf_len <= write_merged_p0[PAYLOAD_LENGTH_WIDTH:0];
        REG_RF_GAIN:           cfg_q.rf_gain <= write_merged_p0[RF_GAIN_WIDTH-1:0];
        REG_RF_SETTLE:         cfg_q.rf_settle <= write_merged_p0[15:0];
        REG_DC_SHIFT:          cfg_q.dc_shift <= write_merged_p0[3:0];
        REG_BLANK: begin
          cfg_q.blank_level <= write_merged_p0[8:0];
          cfg_q.blank_hold  <= write_merged_p0[23:16];
        end
        REG_ACQ_CONFIG: begin
          cfg_q.acq_block <= write_merged_p0[5:0];
          cfg_q.acq_shift <= write_merged_p0[10:8];
        end
        REG_ACQ_THRESHOLD:     cfg_q.acq_threshold <= write_merged_p0[24:0];
        REG_ACQ_ALPHA:         cfg_q.acq_alpha <= write_merged_p0[15:0];
        REG_CARRIER_RATE:      cfg_q.carrier_rate <= write_merged_p0;
        REG_CLOCK_RATIO:       cfg_q.clock_ratio <= write_merged_p0[15:0];
        REG_CLOCK_RATE:        cfg_q.clock_rate <= write_merged_p0;
        REG_P_REF:             cfg_q.p_ref <= write_merged_p0[TAP_WIDTH-1:0];
        REG_STS_OFFSET:        cfg_q.sts_offset <= write_merged_p0[TAP_WIDTH-1:0];
        REG_DELIM_CONFIG: begin
          cfg_q.delim_shift <= write_merged_p0[4:0];
          cfg_q.delim_beta  <= write_merged_p0[15:8];
        end
        REG_RAKE_SHIFT: begin
          cfg_q.rake_shift    <= write_merged_p0[4:0];
          cfg_q.payload_shift <= write_merged_p0[12:8];
        end
        REG_FP_CONFIG: begin
          cfg_q.fp_shift      <= write_merged_p0[4:0];
          cfg_q.fp_noise_log2 <= write_merged_p0[10:8];
          cfg_q.fp_window     <= write_merged_p0[25:16];
        end
        REG_FP_NOISE_OFFSET:   cfg_q.fp_noise_offset <= write_merged_p0[TAP_WIDTH-1:0];
        REG_FP_THRESHOLD: begin
          cfg_q.fp_noise_factor  <= write_merged_p0[7:0];
          cfg_q.fp_peak_fraction <= write_merged_p0[15:8];
        end
        REG_ANGLE_OFFSET:      cfg_q.angle_offset <= write_merged_p0[15:0];
        REG_TAMPER_CONFIG: begin
          cfg_q.tamper_late_taps      <= write_merged_p0[7:0];
          cfg_q.tamper_early_taps     <= write_merged_p0[15:8];
          cfg_q.tamper_power_fraction <= write_merged_p0[23:16];
          cfg_q.tamper_early_fraction <= write_merged_p0[31:24];
        end
        REG_AGC_CONFIG: begin
          cfg_q.agc_window     <= write_merged_p0[3:0];
          cfg_q.agc_clip_run   <= write_merged_p0[11:8];
          cfg_q.agc_clip_level <= write_merged_p0[23:16];
        end
        REG_AGC_LEVELS: begin
          cfg_q.agc_low  <= write_merged_p0[15:0];
          cfg_q.agc_high <= write_merged_p0[31:16];
        end
        REG_TRACK_CONFIG: begin
          cfg_q.carrier_kp_shift <= write_merged_p0[4:0];
          cfg_q.carrier_ki_shift <= write_merged_p0[12:8];
          cfg_q.clock_kp_shift   <= write_merged_p0[20:16];
          cfg_q.clock_ki_shift   <= write_merged_p0[28:24];
          cfg_q.track_enable     <= write_merged_p0[31];
        end
        REG_NOTCH_CONFIG: begin
          cfg_q.notch_enable     <= write_merged_p0[NOTCHES_PER_ANTENNA-1:0];
          cfg_q.notch_mu_shift   <= write_merged_p0[11:8];
          cfg_q.notch_freq_shift <= write_merged_p0[15:12];
        end
        REG_NOTCH_LEVEL: begin
          cfg_q.notch_find_level <= write_merged_p0[7:0];
          cfg_q.notch_lose_level <= write_merged_p0[23:16];
        end
        REG_ROUND_CTRL: begin
          cfg_q.round_responder    <= write_merged_p0[0];
          cfg_q.round_double_sided <= write_merged_p0[1];
        end
        REG_ROUND_REPLY_DELAY: cfg_q.round_reply_delay <= write_merged_p0;
        REG_ROUND_RX_DELAY:    cfg_q.round_rx_delay <= write_merged_p0;
        REG_ROUND_RX_WINDOW:   cfg_q.round_rx_window <= write_merged_p0[15:0];
        REG_ROUND_BUF_STRIDE:  cfg_q.round_buf_stride <= write_merged_p0[15:0];
        REG_DUMP_ADDR_LO:      cfg_q.dump_addr[31:0] <= write_merged_p0;
        REG_DUMP_ADDR_HI:      cfg_q.dump_addr[63:32] <= write_merged_p0;
        REG_RX_BUF_ADDR_LO:    cfg_q.rx_buf_addr[31:0] <= write_merged_p0;
        REG_RX_BUF_ADDR_HI:    cfg_q.rx_buf_addr[63:32] <= write_merged_p0;
        REG_TX_BUF_ADDR_LO:    cfg_q.tx_buf_addr[31:0] <= write_merged_p0;
        REG_TX_BUF_ADDR_HI:    cfg_q.tx_buf_addr[63:32] <= write_merged_p0;
        REG_BUS_TIMEOUT:       cfg_q.bus_timeout <= write_merged_p0[15:0];
        default:               ;
      endcase
    end
  end

  assign regs_all_cfg = cfg_q;

  // Code RAM, element 127 does not exist and stays zero
  for (genvar word = 0; word < CodeWords; word++) begin : g_code_word
    localparam logic [AXIL_ADDR_WIDTH-1:0] WordAddress = REG_CODE0 + 12'(RegisterStride * word);
    localparam int WordBits = (word == CodeWords - 1) ?
        CodeBits - AXIL_DATA_WIDTH * (CodeWords - 1) : AXIL_DATA_WIDTH;
    logic enable_p0;

    assign enable_p0 = write_fire_p0 && write_address_p0 == WordAddress;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        code_q[AXIL_DATA_WIDTH*word+:WordBits] <= '0;
      end else if (enable_p0) begin
        code_q[AXIL_DATA_WIDTH*word+:WordBits] <= write_merged_p0[WordBits-1:0];
      end
    end

    if (WordBits < AXIL_DATA_WIDTH) begin : g_unused
      assign code_q[AXIL_DATA_WIDTH*word+WordBits+:AXIL_DATA_WIDTH-WordBits] = '0;
    end
  end

  assign regs_acq_code = code_q[CodeBits-1:0];

  // Decode commands and side effects of the write
  assign write_cmd_p0 = write_fire_p0 && write_address_p0 == REG_CMD;
  assign counter_clear_p0 = write_cmd_p0 && write_bits_p0[CMD_COUNTER_CLEAR];
  assign key_commit_p0 = write_cmd_p0 && write_bits_p0[CMD_KEY_COMMIT];
  assign irq_clear_p0 = (write_fire_p0 && write_address_p0 == REG_IRQ_STATUS) ?
      write_bits_p0[NUM_IRQS-1:0] : '0;
  assign irq_enable_write_p0 = write_fire_p0 && write_address_p0 == REG_IRQ_ENABLE;
  assign write_key_p0 = write_fire_p0 && write_address_p0 >= REG_KEY0 &&
      write_address_p0 <= RegKeyLast;
  assign write_nonce_p0 = write_fire_p0 && write_address_p0 >= REG_NONCE0 &&
      write_address_p0 <= RegNonceLast;
  assign write_base_p0 = write_fire_p0 && write_address_p0 == REG_COUNTER_BASE;
  assign key_word_p0 = write_address_p0[AddressLow+:2];

  // Command pulses in the clock after the write edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else if (write_cmd_p0 || |cmd_q) begin
      cmd_q.tx_start      <= write_cmd_p0 && write_bits_p0[CMD_TX_START];
      cmd_q.rx_start      <= write_cmd_p0 && write_bits_p0[CMD_RX_START];
      cmd_q.abort         <= write_cmd_p0 && write_bits_p0[CMD_ABORT];
      cmd_q.counter_clear <= counter_clear_p0;
      cmd_q.key_commit    <= key_commit_p0;
      cmd_q.round_start   <= write_cmd_p0 && write_bits_p0[CMD_ROUND_START];
    end
  end

  assign regs_seq_cmd = cmd_q;

  // Receive results, cleared when a receive starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_result_q <= '0;
    end else if (seq_regs_rx_start) begin
      rx_result_q <= '0;
    end else begin
      // Take the timestamp group
      if (rx_regs_result.ts_valid) begin
        rx_result_q.ts_valid          <= 1'b1;
        rx_result_q.sts_checked       <= rx_regs_result.sts_checked;
        rx_result_q.tamper            <= rx_regs_result.tamper;
        rx_result_q.unverified        <= rx_regs_result.unverified;
        rx_result_q.timestamp         <= rx_regs_result.timestamp;
        rx_result_q.fp_tap            <= rx_regs_result.fp_tap;
        rx_result_q.fp_fraction       <= rx_regs_result.fp_fraction;
        rx_result_q.peak_power        <= rx_regs_result.peak_power;
        rx_result_q.noise_power       <= rx_regs_result.noise_power;
        rx_result_q.fp_power          <= rx_regs_result.fp_power;
        rx_result_q.fit_residual      <= rx_regs_result.fit_residual;
        rx_result_q.frames            <= rx_regs_result.frames;
        rx_result_q.angle             <= rx_regs_result.angle;
        rx_result_q.carrier_rate      <= rx_regs_result.carrier_rate;
        rx_result_q.clock_rate        <= rx_regs_result.clock_rate;
        rx_result_q.timing_correction <= rx_regs_result.timing_correction;
        rx_result_q.sts_tap           <= rx_regs_result.sts_tap;
        rx_result_q.sts_power         <= rx_regs_result.sts_power;
      end

      // Take the header group
      if (rx_regs_result.valid) begin
        rx_result_q.valid      <= 1'b1;
        rx_result_q.header_ok  <= rx_regs_result.header_ok;
        rx_result_q.payload_ok <= rx_regs_result.payload_ok;
        rx_result_q.header     <= rx_regs_result.header;
      end
    end
  end

  // Notch status in register order
  assign notch_status_flat = rx_regs_notch_status;

  // Round records, cleared when a round starts
  for (genvar message = 0; message < ROUND_MESSAGES_MAX; message++) begin : g_record
    logic write_p0;

    assign write_p0 = seq_regs_record_write &&
        seq_regs_record_message == ROUND_MESSAGE_WIDTH'(message);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        records_q[message] <= '0;
      end else if (seq_regs_round_start || write_p0) begin
        records_q[message] <= seq_regs_round_start ? '0 : seq_regs_record;
      end
    end
  end

  // Transmit timestamp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_timestamp_q <= '0;
    end else if (tx_regs_status.started) begin
      tx_timestamp_q <= tx_regs_status.timestamp;
    end
  end

  // Interrupt sources, ERROR from every counted event
  always_comb begin
    irq_set_p0 = seq_regs_irq_set;
    irq_set_p0[IRQ_ERROR] = |seq_regs_events || |seq_regs_extra_events;
    irq_set_p0[IRQ_RX_TIMESTAMP] = seq_regs_irq_set[IRQ_RX_TIMESTAMP] || rx_regs_result.ts_valid;
  end

  mnr_irq u_irq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_irq_set         (irq_set_p0),
      .regs_irq_clear       (irq_clear_p0),
      .regs_irq_enable_write(irq_enable_write_p0),
      .regs_irq_enable_data (write_merged_p0[NUM_IRQS-1:0]),
      .irq_regs_status      (irq_status),
      .irq_regs_enable      (irq_enable),
      .mnr_host_irq         (mnr_host_irq)
  );

  mnr_counters u_counters (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .seq_counters_events      (seq_regs_events),
      .seq_counters_extra_events(seq_regs_extra_events),
      .regs_counters_clear      (counter_clear_p0),
      .counters_regs_value      (counter_value)
  );

  mnr_key u_key (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_key_write_key  (write_key_p0),
      .regs_key_write_nonce(write_nonce_p0),
      .regs_key_write_base (write_base_p0),
      .regs_key_word       (key_word_p0),
      .regs_key_data       (write_raw_p0),
      .regs_key_mask       (write_mask_p0),
      .regs_key_commit     (key_commit_p0),
      .seq_key_capture     (seq_regs_sts_capture),
      .seq_key_advance     (seq_regs_counter_advance),
      .seq_key_amount      (seq_regs_counter_amount),
      .key_sts_key         (regs_sts_key),
      .key_sts_nonce       (regs_sts_nonce),
      .key_sts_counter     (regs_sts_counter),
      .key_regs_base       (counter_base)
  );

endmodule
