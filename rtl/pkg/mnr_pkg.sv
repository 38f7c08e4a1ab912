// Menorca-UWB shared definitions

package mnr_pkg;

  // Datapath shape
  localparam int NUM_LANES = 3;
  localparam int NUM_ANTENNAS = 2;
  localparam int ADC_WIDTH = 8;
  localparam int DAC_WIDTH = 8;
  localparam int SAMPLE_WIDTH = 8;
  localparam int CORR_WIDTH = 15;
  localparam int EST_WIDTH = 27;
  localparam int ACQ_Y_WIDTH = 9;
  localparam int ACQ_D_WIDTH = 23;

  // Time base
  localparam int TIME_WIDTH = 40;
  localparam int UNITS_PER_SAMPLE = 64;
  localparam int UNITS_PER_CLOCK = 192;
  localparam int UNIT_FRACTION_WIDTH = 6;

  // Air format
  localparam int CODE_LEN_MIN = 31;
  localparam int CODE_LEN_MAX = 127;
  localparam int CODE_LEN_WIDTH = 7;
  localparam int SAMPLES_PER_ELEMENT = 8;
  localparam int TAPS_MAX = SAMPLES_PER_ELEMENT * CODE_LEN_MAX;
  localparam int TAP_WIDTH = 10;
  localparam int FRAME_WIDTH = 16;
  localparam int PRE_SYMBOLS_MIN = 16;
  localparam int PRE_SYMBOLS_MAX = 4096;
  localparam int SYMBOL_COUNT_WIDTH = 13;
  localparam int DELIM_SYMBOLS = 8;
  localparam int GUARD_SYMBOLS = 4;
  localparam int STS_PULSES_MAX = 4096;
  localparam int STS_PULSE_SPACING = 128;
  localparam int STS_PULSES_PER_BLOCK = 128;
  localparam int STS_BLOCKS_PER_MESSAGE = 32;
  localparam int DATA_PERIOD_SAMPLES = 128;
  localparam int DATA_PULSES = 16;
  localparam int HEADER_FIELD_BITS = 16;
  localparam int HEADER_BITS = 32;
  localparam int HEADER_PERIODS_PER_BIT = 8;
  localparam int PAYLOAD_BYTES_MAX = 1023;
  localparam int PAYLOAD_LENGTH_WIDTH = 10;
  localparam int TAIL_BITS = 6;
  localparam int PULSE_TAPS = 7;
  localparam int PULSE_GROUP_DELAY_UNITS = 192;

  // CORDIC angle steps, shared by the acquisition and notch angle units
  localparam int CORDIC_ITERATIONS = 16;
  localparam int CORDIC_PHASE_WIDTH = 20;

  // atan(2^-i) in 2^-20 turn, rounded
  localparam logic [CORDIC_ITERATIONS-1:0][CORDIC_PHASE_WIDTH-1:0] CORDIC_ATAN_TABLE = {
    20'd5,
    20'd10,
    20'd20,
    20'd41,
    20'd81,
    20'd163,
    20'd326,
    20'd652,
    20'd1304,
    20'd2607,
    20'd5213,
    20'd10417,
    20'd20753,
    20'd40884,
    20'd77376,
    20'd131072
  };

  // Receive front end
  localparam int FRONT_LATENCY_CLOCKS = 23;
  localparam int NOTCHES_PER_ANTENNA = 2;
  localparam int NOTCH_FREQ_WIDTH = 16;

  // Sequence estimate
  localparam int STS_TAPS = 128;
  localparam int STS_TAP_WIDTH = 7;
  localparam int STS_EST_WIDTH = 23;
  localparam int STS_BANKS = 4;
  localparam int STS_BANK_DEPTH = 32;
  localparam int STS_BLOCK_BITS = 128;

  // Ranging rounds
  localparam int ROUND_MESSAGES_MAX = 4;
  localparam int ROUND_MESSAGE_WIDTH = 2;
  localparam int ROUND_STRIDE_WIDTH = 16;
  localparam int ROUND_OFFSET_WIDTH = ROUND_STRIDE_WIDTH + ROUND_MESSAGE_WIDTH;
  localparam int ROUND_CAUSE_WIDTH = 4;

  // Transmit timing
  localparam int TX_LEAD_CLOCKS = 12;
  localparam int TX_ARM_CLOCKS = 2;

  // Fixed patterns, bit i set for -1
  localparam logic [DELIM_SYMBOLS-1:0] DELIM_NEGATIVE = 8'b1000_1101;
  localparam logic [DATA_PULSES-1:0] SPREAD_NEGATIVE = 16'b0111_1010_1100_1000;
  localparam logic [15:0] CRC_POLY = 16'h1021;
  localparam logic [15:0] HEADER_CRC_INIT = 16'hFFFF;
  localparam logic [15:0] PAYLOAD_CRC_INIT = 16'hFFFF;
  localparam logic [6:0] CONV_G0 = 7'o171;
  localparam logic [6:0] CONV_G1 = 7'o133;

  // Host side
  localparam int AXIL_ADDR_WIDTH = 12;
  localparam int AXIL_DATA_WIDTH = 32;
  localparam int AXI_DATA_WIDTH = 64;
  localparam int AXI_ID_WIDTH = 4;
  localparam int AXI_MAX_BURST = 16;
  localparam int RF_GAIN_WIDTH = 6;
  localparam int COUNTER_WIDTH = 32;

  // Ternary code element
  typedef enum logic [1:0] {
    CODE_ZERO = 2'b00,
    CODE_PLUS = 2'b01,
    CODE_ALT_ZERO = 2'b10,
    CODE_MINUS = 2'b11
  } mnr_code_t;

  // Complex samples
  typedef struct packed {
    logic signed [SAMPLE_WIDTH-1:0] i;
    logic signed [SAMPLE_WIDTH-1:0] q;
  } mnr_iq8_t;

  typedef struct packed {
    logic signed [CORR_WIDTH-1:0] i;
    logic signed [CORR_WIDTH-1:0] q;
  } mnr_iq15_t;

  typedef struct packed {
    logic signed [EST_WIDTH-1:0] i;
    logic signed [EST_WIDTH-1:0] q;
  } mnr_iq27_t;

  typedef struct packed {
    logic signed [STS_EST_WIDTH-1:0] i;
    logic signed [STS_EST_WIDTH-1:0] q;
  } mnr_iq23_t;

  // Three lanes of one antenna after conditioning or derotation
  typedef struct packed {
    logic [NUM_LANES-1:0] valid;
    mnr_iq8_t [NUM_LANES-1:0] sample;
  } mnr_lanes_t;

  // Label of one sample
  typedef struct packed {
    logic valid;
    logic repeat_tap;
    logic [FRAME_WIDTH-1:0] frame;
    logic [TAP_WIDTH-1:0] tap;
  } mnr_label_t;

  // Labels of one clock, shared by the antennas
  typedef struct packed {
    mnr_label_t [NUM_LANES-1:0] lane;
    logic skip;
    logic [FRAME_WIDTH-1:0] skip_frame;
    logic [TAP_WIDTH-1:0] skip_tap;
    logic jump;
  } mnr_label_bundle_t;

  // Correlator output of one antenna for one clock
  typedef struct packed {
    mnr_label_bundle_t label;
    mnr_iq15_t [NUM_LANES-1:0] y;
  } mnr_corr_bundle_t;

  // Once-per-frame record at taps P_REF - 1 to P_REF + 1 of one antenna
  typedef struct packed {
    logic valid;
    logic [FRAME_WIDTH-1:0] frame;
    mnr_iq15_t [2:0] y;
    mnr_iq27_t [2:0] h;
  } mnr_ref_taps_t;

  // Partial sequence correlation of one AES block at taps P_REF - 1 to
  // P_REF + 1 of one antenna, for the tracking loops
  typedef struct packed {
    logic valid;
    mnr_iq23_t [2:0] y;
  } mnr_sts_ref_t;

  // Sign-corrected RAKE sums of one header bit or eight payload periods at
  // taps P_REF - 1 to P_REF + 1 of one antenna, for the tracking loops
  typedef struct packed {
    logic valid;
    mnr_iq23_t [2:0] y;
  } mnr_data_ref_t;

  // Engine modes
  typedef enum logic [1:0] {
    ENGINE_IDLE = 2'd0,
    ENGINE_ACQUIRE = 2'd1,
    ENGINE_ESTIMATE = 2'd2,
    ENGINE_READ = 2'd3
  } mnr_engine_mode_t;

  // Acquisition result
  typedef struct packed {
    logic detect;
    logic [TAP_WIDTH-1:0] peak_tap;
    logic [FRAME_WIDTH-1:0] frame;
    logic [15:0] angle;
    logic [24:0] peak_magnitude;
  } mnr_acq_result_t;

  // Delimiter events
  typedef struct packed {
    logic candidate;
    logic confirm;
    logic reject;
    logic [FRAME_WIDTH-1:0] last_frame;
    logic [TIME_WIDTH-1:0] rmarker;
  } mnr_delim_event_t;

  // Header result
  typedef struct packed {
    logic done;
    logic crc_ok;
    logic [HEADER_FIELD_BITS-1:0] fields;
  } mnr_header_result_t;

  // First-path result
  typedef struct packed {
    logic done;
    logic [TAP_WIDTH-1:0] tap;
    logic [UNIT_FRACTION_WIDTH-1:0] fraction;
    logic [TAP_WIDTH-1:0] edge_tap;
    logic [TAP_WIDTH-1:0] early_tap;
    logic [TAP_WIDTH-1:0] peak_tap;
    logic [31:0] peak_power;
    logic [31:0] noise_power;
    logic [31:0] fp_power;
    logic [31:0] fit_residual;
    logic [15:0] angle;
    logic [TIME_WIDTH-1:0] timestamp;
  } mnr_fp_result_t;

  // Transmit arming and status
  typedef struct packed {
    logic arm;
    logic [TIME_WIDTH-1:0] launch_time;
  } mnr_tx_arm_t;

  typedef struct packed {
    logic started;
    logic done;
    logic late;
    logic underrun;
    logic [TIME_WIDTH-1:0] timestamp;
  } mnr_tx_status_t;

  // Sequencer states
  typedef enum logic [3:0] {
    SEQ_IDLE = 4'd0,
    SEQ_TX_WAIT = 4'd1,
    SEQ_TX_RUN = 4'd2,
    SEQ_RX_WAIT = 4'd3,
    SEQ_RX_PREAMBLE = 4'd4,
    SEQ_RX_DELIMITER = 4'd5,
    SEQ_RX_HEADER = 4'd6,
    SEQ_RX_PAYLOAD = 4'd7,
    SEQ_RX_FIRST_PATH = 4'd8,
    SEQ_DUMP = 4'd9,
    SEQ_ABORT = 4'd10,
    SEQ_ROUND_NEXT = 4'd11
  } mnr_seq_state_t;

  // Record of one message of a ranging round
  typedef struct packed {
    logic valid;
    logic transmit;
    logic header_ok;
    logic payload_ok;
    logic sts_checked;
    logic tamper;
    logic unverified;
    logic lock_lost;
    logic [TIME_WIDTH-1:0] timestamp;
    logic [31:0] quality;
    logic [15:0] angle;
    logic [TAP_WIDTH-1:0] fp_tap;
  } mnr_record_t;

  // State and outcome of the last ranging round
  typedef struct packed {
    logic active;
    logic complete;
    logic failed;
    logic [ROUND_MESSAGE_WIDTH-1:0] message;
    logic [ROUND_CAUSE_WIDTH-1:0] cause;
  } mnr_round_status_t;

  // One bit per event counter, in register order
  typedef struct packed {
    logic lock_lost;
    logic config_error;
    logic abort;
    logic agc_restart;
    logic dma_timeout;
    logic dma_error;
    logic rx_overrun;
    logic tx_underrun;
    logic late_tx;
    logic unverified;
    logic tamper;
    logic payload_error;
    logic header_error;
    logic delim_timeout;
    logic rx_timeout;
  } mnr_events_t;

  localparam int NUM_COUNTERS = $bits(mnr_events_t);

  // Register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CMD = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] REG_TIME_LO = 12'h014;
  localparam logic [11:0] REG_TIME_HI = 12'h018;
  localparam logic [11:0] REG_OP_CTRL = 12'h01C;
  localparam logic [11:0] REG_CODE_LEN = 12'h020;
  localparam logic [11:0] REG_PRE_SYMBOLS = 12'h024;
  localparam logic [11:0] REG_STS_PULSES = 12'h028;
  localparam logic [11:0] REG_TX_HEADER = 12'h02C;
  localparam logic [11:0] REG_TX_TIME_LO = 12'h030;
  localparam logic [11:0] REG_TX_TIME_HI = 12'h034;
  localparam logic [11:0] REG_RX_TIME_LO = 12'h038;
  localparam logic [11:0] REG_RX_TIME_HI = 12'h03C;
  localparam logic [11:0] REG_TX_ANT_DELAY = 12'h040;
  localparam logic [11:0] REG_RX_ANT_DELAY = 12'h044;
  localparam logic [11:0] REG_RX_WINDOW = 12'h048;
  localparam logic [11:0] REG_RX_DELIM_LIMIT = 12'h04C;
  localparam logic [11:0] REG_RX_BUF_LEN = 12'h050;
  localparam logic [11:0] REG_RF_GAIN = 12'h060;
  localparam logic [11:0] REG_RF_SETTLE = 12'h064;
  localparam logic [11:0] REG_DC_SHIFT = 12'h068;
  localparam logic [11:0] REG_BLANK = 12'h06C;
  localparam logic [11:0] REG_ACQ_CONFIG = 12'h070;
  localparam logic [11:0] REG_ACQ_THRESHOLD = 12'h074;
  localparam logic [11:0] REG_ACQ_ALPHA = 12'h078;
  localparam logic [11:0] REG_CARRIER_RATE = 12'h07C;
  localparam logic [11:0] REG_CLOCK_RATIO = 12'h080;
  localparam logic [11:0] REG_CLOCK_RATE = 12'h084;
  localparam logic [11:0] REG_P_REF = 12'h088;
  localparam logic [11:0] REG_STS_OFFSET = 12'h08C;
  localparam logic [11:0] REG_DELIM_CONFIG = 12'h090;
  localparam logic [11:0] REG_RAKE_SHIFT = 12'h094;
  localparam logic [11:0] REG_FP_CONFIG = 12'h098;
  localparam logic [11:0] REG_FP_NOISE_OFFSET = 12'h09C;
  localparam logic [11:0] REG_FP_THRESHOLD = 12'h0A0;
  localparam logic [11:0] REG_ANGLE_OFFSET = 12'h0A4;
  localparam logic [11:0] REG_TAMPER_CONFIG = 12'h0A8;
  localparam logic [11:0] REG_AGC_CONFIG = 12'h0AC;
  localparam logic [11:0] REG_AGC_LEVELS = 12'h0B0;
  localparam logic [11:0] REG_TRACK_CONFIG = 12'h0B4;
  localparam logic [11:0] REG_NOTCH_CONFIG = 12'h0B8;
  localparam logic [11:0] REG_NOTCH_LEVEL = 12'h0BC;
  localparam logic [11:0] REG_DUMP_ADDR_LO = 12'h0C0;
  localparam logic [11:0] REG_DUMP_ADDR_HI = 12'h0C4;
  localparam logic [11:0] REG_RX_BUF_ADDR_LO = 12'h0C8;
  localparam logic [11:0] REG_RX_BUF_ADDR_HI = 12'h0CC;
  localparam logic [11:0] REG_TX_BUF_ADDR_LO = 12'h0D0;
  localparam logic [11:0] REG_TX_BUF_ADDR_HI = 12'h0D4;
  localparam logic [11:0] REG_BUS_TIMEOUT = 12'h0D8;
  localparam logic [11:0] REG_TRACK_SEQUENCE = 12'h0DC;
  localparam logic [11:0] REG_ROUND_CTRL = 12'h0E0;
  localparam logic [11:0] REG_ROUND_REPLY_DELAY = 12'h0E4;
  localparam logic [11:0] REG_ROUND_RX_DELAY = 12'h0E8;
  localparam logic [11:0] REG_ROUND_RX_WINDOW = 12'h0EC;
  localparam logic [11:0] REG_ROUND_BUF_STRIDE = 12'h0F0;
  localparam logic [11:0] REG_KEY0 = 12'h100;
  localparam logic [11:0] REG_NONCE0 = 12'h110;
  localparam logic [11:0] REG_COUNTER_BASE = 12'h11C;
  localparam logic [11:0] REG_COUNTER = 12'h120;
  localparam logic [11:0] REG_CODE0 = 12'h140;
  localparam logic [11:0] REG_RX_STATUS = 12'h180;
  localparam logic [11:0] REG_RX_TS_LO = 12'h184;
  localparam logic [11:0] REG_RX_TS_HI = 12'h188;
  localparam logic [11:0] REG_RX_HEADER = 12'h18C;
  localparam logic [11:0] REG_RX_FIRST_PATH = 12'h190;
  localparam logic [11:0] REG_RX_PEAK_POWER = 12'h194;
  localparam logic [11:0] REG_RX_NOISE_POWER = 12'h198;
  localparam logic [11:0] REG_RX_FRAMES = 12'h19C;
  localparam logic [11:0] REG_RX_ANGLE = 12'h1A0;
  localparam logic [11:0] REG_RX_CARRIER_RATE = 12'h1A4;
  localparam logic [11:0] REG_RX_STS_FIRST_PATH = 12'h1A8;
  localparam logic [11:0] REG_RX_STS_POWER = 12'h1AC;
  localparam logic [11:0] REG_RX_FP_POWER = 12'h1B0;
  localparam logic [11:0] REG_RX_FIT_RESIDUAL = 12'h1B4;
  localparam logic [11:0] REG_RX_TIMING_CORRECTION = 12'h1B8;
  localparam logic [11:0] REG_RX_CLOCK_RATE = 12'h1BC;
  localparam logic [11:0] REG_TX_TS_LO = 12'h1C0;
  localparam logic [11:0] REG_TX_TS_HI = 12'h1C4;
  localparam logic [11:0] REG_NOTCH_STATUS0 = 12'h1D0;
  localparam logic [11:0] REG_ROUND_STATUS = 12'h1E0;
  localparam logic [11:0] REG_RECORD0 = 12'h200;
  localparam int RECORD_WORDS = 4;
  localparam logic [11:0] REG_COUNTER0 = 12'h300;

  // Command bits
  localparam int CMD_TX_START = 0;
  localparam int CMD_RX_START = 1;
  localparam int CMD_ABORT = 3;
  localparam int CMD_COUNTER_CLEAR = 4;
  localparam int CMD_KEY_COMMIT = 5;
  localparam int CMD_ROUND_START = 6;

  // Interrupt bits
  localparam int IRQ_TX_DONE = 0;
  localparam int IRQ_RX_DONE = 1;
  localparam int IRQ_RX_TIMESTAMP = 2;
  localparam int IRQ_ERROR = 3;
  localparam int IRQ_DUMP_DONE = 4;
  localparam int IRQ_ABORT_DONE = 5;
  localparam int IRQ_ROUND_DONE = 6;
  localparam int NUM_IRQS = 7;

  // Configuration from the register file
  typedef struct packed {
    logic tx_delayed;
    logic rx_delayed;
    logic dump_enable;
    logic tamper_policy;
    logic dc_enable;
    logic cfar_enable;
    logic agc_enable;
    logic [CODE_LEN_WIDTH-1:0] code_len;
    logic [SYMBOL_COUNT_WIDTH-1:0] pre_symbols;
    logic [SYMBOL_COUNT_WIDTH-1:0] sts_pulses;
    logic [HEADER_FIELD_BITS-1:0] tx_header;
    logic [TIME_WIDTH-1:0] tx_time;
    logic [TIME_WIDTH-1:0] rx_time;
    logic [15:0] tx_ant_delay;
    logic [15:0] rx_ant_delay;
    logic [15:0] rx_window;
    logic [SYMBOL_COUNT_WIDTH-1:0] rx_delim_limit;
    logic [PAYLOAD_LENGTH_WIDTH:0] rx_buf_len;
    logic [RF_GAIN_WIDTH-1:0] rf_gain;
    logic [15:0] rf_settle;
    logic [3:0] dc_shift;
    logic [8:0] blank_level;
    logic [7:0] blank_hold;
    logic [5:0] acq_block;
    logic [2:0] acq_shift;
    logic [24:0] acq_threshold;
    logic [15:0] acq_alpha;
    logic [31:0] carrier_rate;
    logic [15:0] clock_ratio;
    logic [31:0] clock_rate;
    logic [TAP_WIDTH-1:0] p_ref;
    logic [TAP_WIDTH-1:0] sts_offset;
    logic [4:0] delim_shift;
    logic [7:0] delim_beta;
    logic [4:0] rake_shift;
    logic [4:0] payload_shift;
    logic [4:0] fp_shift;
    logic [2:0] fp_noise_log2;
    logic [TAP_WIDTH-1:0] fp_window;
    logic [TAP_WIDTH-1:0] fp_noise_offset;
    logic [7:0] fp_noise_factor;
    logic [7:0] fp_peak_fraction;
    logic [15:0] angle_offset;
    logic [7:0] tamper_late_taps;
    logic [7:0] tamper_early_taps;
    logic [7:0] tamper_power_fraction;
    logic [7:0] tamper_early_fraction;
    logic track_enable;
    logic [4:0] carrier_kp_shift;
    logic [4:0] carrier_ki_shift;
    logic [4:0] clock_kp_shift;
    logic [4:0] clock_ki_shift;
    logic [4:0] seq_carrier_kp_shift;
    logic [4:0] seq_carrier_ki_shift;
    logic [4:0] seq_clock_kp_shift;
    logic [4:0] seq_clock_ki_shift;
    logic [NOTCHES_PER_ANTENNA-1:0] notch_enable;
    logic [3:0] notch_mu_shift;
    logic [3:0] notch_freq_shift;
    logic [7:0] notch_find_level;
    logic [7:0] notch_lose_level;
    logic [3:0] agc_window;
    logic [3:0] agc_clip_run;
    logic [7:0] agc_clip_level;
    logic [15:0] agc_low;
    logic [15:0] agc_high;
    logic [63:0] dump_addr;
    logic [63:0] rx_buf_addr;
    logic [63:0] tx_buf_addr;
    logic [15:0] bus_timeout;
    logic round_responder;
    logic round_double_sided;
    logic [31:0] round_reply_delay;
    logic [31:0] round_rx_delay;
    logic [15:0] round_rx_window;
    logic [15:0] round_buf_stride;
  } mnr_cfg_t;

  // Commands from the register file, one-clock pulses
  typedef struct packed {
    logic tx_start;
    logic rx_start;
    logic abort;
    logic counter_clear;
    logic key_commit;
    logic round_start;
  } mnr_cmd_t;

  // Receive results for the register file
  // Published twice per frame: the timestamp group on ts_valid, within the
  // latency bound, and the header group on valid at the end of the frame
  typedef struct packed {
    logic ts_valid;
    logic valid;
    logic header_ok;
    logic payload_ok;
    logic sts_checked;
    logic tamper;
    logic unverified;
    logic lock_lost;
    logic lock_lost_event;
    logic [TIME_WIDTH-1:0] timestamp;
    logic [HEADER_FIELD_BITS-1:0] header;
    logic [TAP_WIDTH-1:0] fp_tap;
    logic [UNIT_FRACTION_WIDTH-1:0] fp_fraction;
    logic [31:0] peak_power;
    logic [31:0] noise_power;
    logic [31:0] fp_power;
    logic [31:0] fit_residual;
    logic [SYMBOL_COUNT_WIDTH-1:0] frames;
    logic [15:0] angle;
    logic [31:0] carrier_rate;
    logic [31:0] clock_rate;
    logic signed [15:0] timing_correction;
    logic [TAP_WIDTH-1:0] sts_tap;
    logic [31:0] sts_power;
  } mnr_rx_result_t;

  // Notch state of one notch, for the host
  typedef struct packed {
    logic found;
    logic [NOTCH_FREQ_WIDTH-1:0] frequency;
  } mnr_notch_status_t;

  // Receive events to the sequencer, one-clock pulses
  typedef struct packed {
    logic detect;
    logic window_closed;
    logic delim_confirm;
    logic delim_timeout;
    logic header_done;
    logic header_ok;
    logic fp_done;
    logic agc_restart;
    logic lock_lost;
  } mnr_rx_event_t;

  // Sign-extending modular time difference
  function automatic logic signed [TIME_WIDTH-1:0] time_diff(input logic [TIME_WIDTH-1:0] later,
                                                             input logic [TIME_WIDTH-1:0] earlier);
    return $signed(later - earlier);
  endfunction

endpackage
