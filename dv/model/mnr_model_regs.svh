// Register file model

// A read and a write accepted at the same edge are served read first, so call
// read() before clock_edge() for that edge.

localparam logic [1:0] RESP_OKAY = 2'b00;
localparam logic [1:0] RESP_SLVERR = 2'b10;

typedef enum int {
  ACCESS_RW,
  ACCESS_RO,
  ACCESS_WO,
  ACCESS_W1C,
  ACCESS_CMD,
  ACCESS_TL
} mnr_model_access_e;

class mnr_model_regs;

  localparam logic [31:0] ID_VALUE = 32'h4D4E_5255;
  localparam logic [31:0] IRQ_MASK = 32'h0000_003B;
  localparam logic [31:0] COUNTER_MAX = 32'hFFFF_FFFF;
  localparam logic [31:0] CODE7_MASK = 32'h3FFF_FFFF;
  localparam logic [AXIL_ADDR_WIDTH-1:0] WORD_MASK = ~AXIL_ADDR_WIDTH'(3);
  localparam int STATUS_BUSY = 4;
  localparam int SAMPLE_BITS = 6;

  mnr_model_access_e access[int];
  logic [31:0] mask[int];
  logic [31:0] reset_value[int];
  logic [31:0] value[int];
  logic [31:0] counters[NUM_COUNTERS];
  logic [127:0] key;
  logic [95:0] nonce;
  logic [31:0] stored_counter;
  logic [TIME_WIDTH-1:0] time_base;
  logic [31:0] time_low_held;
  logic [TIME_WIDTH-1:0] time_load_value;
  bit time_load_pending;
  mnr_cmd_t command;
  bit irq_pin;

  function new();
    build_map();
    reset();
  endfunction

  function void define(int addr, mnr_model_access_e kind, logic [31:0] field_mask,
                       logic [31:0] initial_value);
    access[addr] = kind;
    mask[addr] = field_mask;
    reset_value[addr] = initial_value;
  endfunction

  // Map from the interface guide
  function void build_map();
    define(REG_ID, ACCESS_RO, '1, ID_VALUE);
    define(REG_CMD, ACCESS_CMD, 32'h3B, 0);
    define(REG_STATUS, ACCESS_RO, 32'hFF, 0);
    define(REG_IRQ_STATUS, ACCESS_W1C, IRQ_MASK, 0);
    define(REG_IRQ_ENABLE, ACCESS_RW, IRQ_MASK, 0);
    define(REG_TIME_LO, ACCESS_TL, '1, 0);
    define(REG_TIME_HI, ACCESS_TL, 32'hFF, 0);
    define(REG_OP_CTRL, ACCESS_RW, 32'h7F, 32'h10);
    define(REG_CODE_LEN, ACCESS_RW, 32'h7F, 127);
    define(REG_PRE_SYMBOLS, ACCESS_RW, 32'h1FFF, 64);
    define(REG_STS_PULSES, ACCESS_RW, 32'h1FFF, 0);
    define(REG_TX_HEADER, ACCESS_RW, 32'h3FFF, 0);
    define(REG_TX_TIME_LO, ACCESS_RW, '1, 0);
    define(REG_TX_TIME_HI, ACCESS_RW, 32'hFF, 0);
    define(REG_RX_TIME_LO, ACCESS_RW, '1, 0);
    define(REG_RX_TIME_HI, ACCESS_RW, 32'hFF, 0);
    define(REG_TX_ANT_DELAY, ACCESS_RW, 32'hFFFF, 0);
    define(REG_RX_ANT_DELAY, ACCESS_RW, 32'hFFFF, 0);
    define(REG_RX_WINDOW, ACCESS_RW, 32'hFFFF, 1024);
    define(REG_RX_DELIM_LIMIT, ACCESS_RW, 32'h1FFF, 4112);
    define(REG_RX_BUF_LEN, ACCESS_RW, 32'h7FF, 1023);
    define(REG_RF_GAIN, ACCESS_RW, 32'h3F, 32);
    define(REG_RF_SETTLE, ACCESS_RW, 32'hFFFF, 64);
    define(REG_DC_SHIFT, ACCESS_RW, 32'hF, 10);
    define(REG_BLANK, ACCESS_RW, 32'h00FF_01FF, 32'h0008_0000);
    define(REG_ACQ_CONFIG, ACCESS_RW, 32'h73F, 32'h408);
    define(REG_ACQ_THRESHOLD, ACCESS_RW, 32'h01FF_FFFF, 32'h400);
    define(REG_ACQ_ALPHA, ACCESS_RW, 32'hFFFF, 32'h400);
    define(REG_CARRIER_RATE, ACCESS_RW, '1, 0);
    define(REG_CLOCK_RATIO, ACCESS_RW, 32'hFFFF, 8179);
    define(REG_CLOCK_RATE, ACCESS_RW, '1, 0);
    define(REG_P_REF, ACCESS_RW, 32'h3FF, 64);
    define(REG_STS_OFFSET, ACCESS_RW, 32'h3FF, 96);
    define(REG_DELIM_CONFIG, ACCESS_RW, 32'hFF1F, 32'hA00C);
    define(REG_RAKE_SHIFT, ACCESS_RW, 32'h1F1F, 32'h0900);
    define(REG_FP_CONFIG, ACCESS_RW, 32'h03FF_071F, 32'h0040_0508);
    define(REG_FP_NOISE_OFFSET, ACCESS_RW, 32'h3FF, 256);
    define(REG_FP_THRESHOLD, ACCESS_RW, 32'hFFFF, 32'h8040);
    define(REG_ANGLE_OFFSET, ACCESS_RW, 32'hFFFF, 0);
    define(REG_TAMPER_CONFIG, ACCESS_RW, 32'hFFFF_FFFF, 32'h1040_0204);
    define(REG_AGC_CONFIG, ACCESS_RW, 32'h00FF_0F0F, 32'h0008_0408);
    define(REG_AGC_LEVELS, ACCESS_RW, 32'hFFFF_FFFF, 32'h1000_0400);
    define(REG_DUMP_ADDR_LO, ACCESS_RW, '1, 0);
    define(REG_DUMP_ADDR_HI, ACCESS_RW, '1, 0);
    define(REG_RX_BUF_ADDR_LO, ACCESS_RW, '1, 0);
    define(REG_RX_BUF_ADDR_HI, ACCESS_RW, '1, 0);
    define(REG_TX_BUF_ADDR_LO, ACCESS_RW, '1, 0);
    define(REG_TX_BUF_ADDR_HI, ACCESS_RW, '1, 0);
    define(REG_BUS_TIMEOUT, ACCESS_RW, 32'hFFFF, 4096);
    for (int n = 0; n < 4; n++) define(REG_KEY0 + 4 * n, ACCESS_WO, '1, 0);
    for (int n = 0; n < 3; n++) define(REG_NONCE0 + 4 * n, ACCESS_WO, '1, 0);
    define(REG_COUNTER_BASE, ACCESS_RW, '1, 0);
    define(REG_COUNTER, ACCESS_RO, '1, 0);
    for (int n = 0; n < 7; n++) define(REG_CODE0 + 4 * n, ACCESS_RW, '1, 0);
    define(REG_CODE0 + 28, ACCESS_RW, CODE7_MASK, 0);
    define(REG_RX_STATUS, ACCESS_RO, 32'hFF, 0);
    define(REG_RX_TS_LO, ACCESS_RO, '1, 0);
    define(REG_RX_TS_HI, ACCESS_RO, 32'hFF, 0);
    define(REG_RX_HEADER, ACCESS_RO, 32'hFFFF, 0);
    define(REG_RX_FIRST_PATH, ACCESS_RO, 32'h003F_03FF, 0);
    define(REG_RX_PEAK_POWER, ACCESS_RO, '1, 0);
    define(REG_RX_NOISE_POWER, ACCESS_RO, '1, 0);
    define(REG_RX_FRAMES, ACCESS_RO, 32'h1FFF, 0);
    define(REG_RX_ANGLE, ACCESS_RO, 32'hFFFF, 0);
    define(REG_RX_CARRIER_RATE, ACCESS_RO, '1, 0);
    define(REG_TX_TS_LO, ACCESS_RO, '1, 0);
    define(REG_TX_TS_HI, ACCESS_RO, 32'hFF, 0);
    for (int n = 0; n < NUM_COUNTERS; n++) define(REG_COUNTER0 + 4 * n, ACCESS_RO, '1, 0);
  endfunction

  function void reset();
    foreach (reset_value[addr]) value[addr] = reset_value[addr];
    foreach (counters[n]) counters[n] = '0;
    key = '0;
    nonce = '0;
    stored_counter = '0;
    time_base = '0;
    time_low_held = '0;
    time_load_value = '0;
    time_load_pending = 0;
    command = '0;
    irq_pin = 0;
  endfunction

  // Address bits 1:0 are ignored
  function bit mapped(logic [AXIL_ADDR_WIDTH-1:0] addr);
    return access.exists(int'(addr & WORD_MASK));
  endfunction

  // Merge the enabled bytes
  static function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function logic [1:0] clock_edge(bit write, logic [AXIL_ADDR_WIDTH-1:0] addr, logic [31:0] data,
                                  logic [3:0] strb, mnr_events_t events,
                                  logic [NUM_IRQS-1:0] irq_set, int advance_blocks);
    logic [31:0] clear_bits = '0;
    logic [31:0] written;
    logic [1:0] resp = RESP_OKAY;
    int a = int'(addr & WORD_MASK);

    command = '0;
    irq_pin = irq();

    // Advance the time base, or take the load written at the previous edge
    if (time_load_pending) time_base = time_load_value;
    else time_base += TIME_WIDTH'(UNITS_PER_CLOCK);
    time_load_pending = 0;

    // Apply the host write
    if (write && !mapped(addr)) resp = RESP_SLVERR;
    else if (write) begin
      written = merge(value[a], data, strb);
      case (access[a])
        ACCESS_RW: value[a] = written & mask[a];
        ACCESS_WO: value[a] = written;
        ACCESS_W1C: clear_bits = merge('0, data, strb) & mask[a];
        ACCESS_CMD: begin
          logic [31:0] pulses = merge('0, data, strb);
          command.tx_start = pulses[CMD_TX_START];
          command.rx_start = pulses[CMD_RX_START];
          command.abort = pulses[CMD_ABORT];
          command.counter_clear = pulses[CMD_COUNTER_CLEAR];
          command.key_commit = pulses[CMD_KEY_COMMIT];
        end
        ACCESS_TL: time_load_write(a, data, strb);
        default: ;
      endcase
    end

    // Set wins over a clear in the same clock
    value[REG_IRQ_STATUS] = (value[REG_IRQ_STATUS] & ~clear_bits) | (32'(irq_set) & IRQ_MASK);
    if (events != '0) value[REG_IRQ_STATUS][IRQ_ERROR] = 1'b1;

    // Clear wins over an increment
    for (int n = 0; n < NUM_COUNTERS; n++) begin
      if (command.counter_clear) counters[n] = '0;
      else if (events[n] && counters[n] != COUNTER_MAX) counters[n]++;
    end

    // Commit wins over an advance
    if (command.key_commit) begin
      key = {value[REG_KEY0], value[REG_KEY0+4], value[REG_KEY0+8], value[REG_KEY0+12]};
      nonce = {value[REG_NONCE0], value[REG_NONCE0+4], value[REG_NONCE0+8]};
      stored_counter = value[REG_COUNTER_BASE];
    end else if (advance_blocks != 0) begin
      stored_counter += 32'(advance_blocks);
    end
    value[REG_COUNTER] = stored_counter;
    return resp;
  endfunction

  // Hold TIME_LO, and start a load on a TIME_HI write unless BUSY drops it. Neither write changes
  // what the two registers read.
  function void time_load_write(int addr, logic [31:0] data, logic [3:0] strb);
    logic [7:0] high;

    if (addr == REG_TIME_LO) begin
      time_low_held = merge(time_low_held, data, strb);
      return;
    end
    if (value[REG_STATUS][STATUS_BUSY]) return;
    high = strb[0] ? data[7:0] : value[REG_TIME_HI][7:0];
    time_load_value = {high, time_low_held[31:SAMPLE_BITS], SAMPLE_BITS'(0)};
    time_load_pending = 1;
  endfunction

  function logic [1:0] write(logic [AXIL_ADDR_WIDTH-1:0] addr, logic [31:0] data,
                             logic [3:0] strb = 4'hF);
    return clock_edge(1, addr, data, strb, '0, '0, 0);
  endfunction

  function logic [1:0] read(logic [AXIL_ADDR_WIDTH-1:0] addr, ref logic [31:0] data);
    int a = int'(addr & WORD_MASK);
    data = '0;
    if (!mapped(addr)) return RESP_SLVERR;
    case (access[a])
      ACCESS_WO, ACCESS_CMD: data = '0;
      default: begin
        if (a == REG_TIME_LO) begin
          data = time_base[31:0];
          value[REG_TIME_HI] = 32'(time_base[TIME_WIDTH-1:32]);
        end else if (a >= REG_COUNTER0 && a < REG_COUNTER0 + 4 * NUM_COUNTERS) begin
          data = counters[(a-REG_COUNTER0)/4];
        end else data = value[a];
      end
    endcase
    return RESP_OKAY;
  endfunction

  function void set_time(logic [TIME_WIDTH-1:0] time_base);
    this.time_base = time_base;
  endfunction

  function void set_status(logic [7:0] status);
    value[REG_STATUS] = 32'(status);
  endfunction

  // Hardware-written results
  function void receive_start();
    foreach (value[a]) begin
      if (a >= REG_RX_STATUS && a <= REG_RX_CARRIER_RATE) value[a] = '0;
    end
  endfunction

  function void set_rx_result(mnr_rx_result_t result);
    value[REG_RX_STATUS] = {
      24'b0,
      result.lock_lost,
      result.ts_valid,
      result.unverified,
      result.tamper,
      result.sts_checked,
      result.payload_ok,
      result.header_ok,
      result.valid
    };
    value[REG_RX_TS_LO] = result.timestamp[31:0];
    value[REG_RX_TS_HI] = 32'(result.timestamp[TIME_WIDTH-1:32]);
    value[REG_RX_HEADER] = 32'(result.header);
    value[REG_RX_FIRST_PATH] = 32'(result.fp_tap) | (32'(result.fp_fraction) << 16);
    value[REG_RX_PEAK_POWER] = result.peak_power;
    value[REG_RX_NOISE_POWER] = result.noise_power;
    value[REG_RX_FRAMES] = 32'(result.frames);
    value[REG_RX_ANGLE] = 32'(result.angle);
    value[REG_RX_CARRIER_RATE] = result.carrier_rate;
  endfunction

  function void set_tx_timestamp(logic [TIME_WIDTH-1:0] timestamp);
    value[REG_TX_TS_LO] = timestamp[31:0];
    value[REG_TX_TS_HI] = 32'(timestamp[TIME_WIDTH-1:32]);
  endfunction

  function void capture(ref logic [127:0] frame_key, ref logic [95:0] frame_nonce,
                        ref logic [31:0] frame_counter);
    frame_key = key;
    frame_nonce = nonce;
    frame_counter = stored_counter;
  endfunction

  function bit irq();
    return (value[REG_IRQ_STATUS] & value[REG_IRQ_ENABLE]) != 0;
  endfunction

  function void code(int code_len, ref int elements[$]);
    elements.delete();
    for (int k = 0; k < code_len; k++) begin
      logic [1:0] field = value[REG_CODE0+4*(k/16)][2*(k%16)+:2];
      elements.push_back((field == 2'd1) ? 1 : (field == 2'd3) ? -1 : 0);
    end
  endfunction

  function mnr_cfg_t cfg();
    mnr_cfg_t c = '0;
    logic [31:0] op = value[REG_OP_CTRL];
    c.tx_delayed = op[0];
    c.rx_delayed = op[1];
    c.dump_enable = op[2];
    c.tamper_policy = op[3];
    c.dc_enable = op[4];
    c.cfar_enable = op[5];
    c.agc_enable = op[6];
    c.code_len = value[REG_CODE_LEN][6:0];
    c.pre_symbols = value[REG_PRE_SYMBOLS][12:0];
    c.sts_pulses = value[REG_STS_PULSES][12:0];
    c.tx_header = value[REG_TX_HEADER][15:0];
    c.tx_time = {value[REG_TX_TIME_HI][7:0], value[REG_TX_TIME_LO]};
    c.rx_time = {value[REG_RX_TIME_HI][7:0], value[REG_RX_TIME_LO]};
    c.tx_ant_delay = value[REG_TX_ANT_DELAY][15:0];
    c.rx_ant_delay = value[REG_RX_ANT_DELAY][15:0];
    c.rx_window = value[REG_RX_WINDOW][15:0];
    c.rx_delim_limit = value[REG_RX_DELIM_LIMIT][12:0];
    c.rx_buf_len = value[REG_RX_BUF_LEN][10:0];
    c.rf_gain = value[REG_RF_GAIN][5:0];
    c.rf_settle = value[REG_RF_SETTLE][15:0];
    c.dc_shift = value[REG_DC_SHIFT][3:0];
    c.blank_level = value[REG_BLANK][8:0];
    c.blank_hold = value[REG_BLANK][23:16];
    c.acq_block = value[REG_ACQ_CONFIG][5:0];
    c.acq_shift = value[REG_ACQ_CONFIG][10:8];
    c.acq_threshold = value[REG_ACQ_THRESHOLD][24:0];
    c.acq_alpha = value[REG_ACQ_ALPHA][15:0];
    c.carrier_rate = value[REG_CARRIER_RATE];
    c.clock_ratio = value[REG_CLOCK_RATIO][15:0];
    c.clock_rate = value[REG_CLOCK_RATE];
    c.p_ref = value[REG_P_REF][9:0];
    c.sts_offset = value[REG_STS_OFFSET][9:0];
    c.delim_shift = value[REG_DELIM_CONFIG][4:0];
    c.delim_beta = value[REG_DELIM_CONFIG][15:8];
    c.rake_shift = value[REG_RAKE_SHIFT][4:0];
    c.fp_shift = value[REG_FP_CONFIG][4:0];
    c.fp_noise_log2 = value[REG_FP_CONFIG][10:8];
    c.fp_window = value[REG_FP_CONFIG][25:16];
    c.fp_noise_offset = value[REG_FP_NOISE_OFFSET][9:0];
    c.fp_noise_factor = value[REG_FP_THRESHOLD][7:0];
    c.fp_peak_fraction = value[REG_FP_THRESHOLD][15:8];
    c.angle_offset = value[REG_ANGLE_OFFSET][15:0];
    c.tamper_late_taps = value[REG_TAMPER_CONFIG][7:0];
    c.tamper_early_taps = value[REG_TAMPER_CONFIG][15:8];
    c.tamper_power_fraction = value[REG_TAMPER_CONFIG][23:16];
    c.tamper_early_fraction = value[REG_TAMPER_CONFIG][31:24];
    c.agc_window = value[REG_AGC_CONFIG][3:0];
    c.dump_addr = {value[REG_DUMP_ADDR_HI], value[REG_DUMP_ADDR_LO]};
    c.rx_buf_addr = {value[REG_RX_BUF_ADDR_HI], value[REG_RX_BUF_ADDR_LO]};
    c.tx_buf_addr = {value[REG_TX_BUF_ADDR_HI], value[REG_TX_BUF_ADDR_LO]};
    c.bus_timeout = value[REG_BUS_TIMEOUT][15:0];
    return c;
  endfunction

endclass
