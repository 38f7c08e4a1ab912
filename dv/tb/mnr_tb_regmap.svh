// Register map as the interface guide defines it

typedef enum int {
  ACCESS_RW,
  ACCESS_RO,
  ACCESS_WO,
  ACCESS_W1C,
  ACCESS_CMD,
  ACCESS_VOLATILE,
  ACCESS_TIME_LOAD
} mnr_tb_access_e;

class mnr_tb_register;
  string name;
  logic [11:0] offset;
  mnr_tb_access_e access;
  logic [31:0] mask;
  logic [31:0] reset_value;

  function new(string name, logic [11:0] offset, mnr_tb_access_e access, logic [31:0] mask,
               logic [31:0] reset_value);
    this.name = name;
    this.offset = offset;
    this.access = access;
    this.mask = mask;
    this.reset_value = reset_value;
  endfunction
endclass

class mnr_tb_regmap;
  mnr_tb_register registers[$];
  mnr_tb_register by_offset[logic [11:0]];

  function void add(string name, logic [11:0] offset, mnr_tb_access_e access, logic [31:0] mask,
                    logic [31:0] reset_value);
    mnr_tb_register entry = new(name, offset, access, mask, reset_value);
    registers.push_back(entry);
    by_offset[offset] = entry;
  endfunction

  function new();
    // Control and status
    add("ID", REG_ID, ACCESS_RO, 32'hFFFF_FFFF, 32'h4D4E_5255);
    add("CMD", REG_CMD, ACCESS_CMD, 32'h0000_007B, 32'h0);
    add("STATUS", REG_STATUS, ACCESS_VOLATILE, 32'h0000_00FF, 32'h0);
    add("IRQ_STATUS", REG_IRQ_STATUS, ACCESS_W1C, 32'h0000_007F, 32'h0);
    add("IRQ_ENABLE", REG_IRQ_ENABLE, ACCESS_RW, 32'h0000_007F, 32'h0);
    // Writes load the time base, so the read-only write checks leave these two out
    add("TIME_LO", REG_TIME_LO, ACCESS_TIME_LOAD, 32'hFFFF_FFFF, 32'h0);
    add("TIME_HI", REG_TIME_HI, ACCESS_TIME_LOAD, 32'h0000_00FF, 32'h0);

    // Operation setup
    add("OP_CTRL", REG_OP_CTRL, ACCESS_RW, 32'h0000_007F, 32'h10);
    add("CODE_LEN", REG_CODE_LEN, ACCESS_RW, 32'h0000_007F, 32'd127);
    add("PRE_SYMBOLS", REG_PRE_SYMBOLS, ACCESS_RW, 32'h0000_1FFF, 32'd64);
    add("STS_PULSES", REG_STS_PULSES, ACCESS_RW, 32'h0000_1FFF, 32'd0);
    add("TX_HEADER", REG_TX_HEADER, ACCESS_RW, 32'h0000_3FFF, 32'd0);
    add("TX_TIME_LO", REG_TX_TIME_LO, ACCESS_RW, 32'hFFFF_FFFF, 32'd0);
    add("TX_TIME_HI", REG_TX_TIME_HI, ACCESS_RW, 32'h0000_00FF, 32'd0);
    add("RX_TIME_LO", REG_RX_TIME_LO, ACCESS_RW, 32'hFFFF_FFFF, 32'd0);
    add("RX_TIME_HI", REG_RX_TIME_HI, ACCESS_RW, 32'h0000_00FF, 32'd0);
    add("TX_ANT_DELAY", REG_TX_ANT_DELAY, ACCESS_RW, 32'h0000_FFFF, 32'd0);
    add("RX_ANT_DELAY", REG_RX_ANT_DELAY, ACCESS_RW, 32'h0000_FFFF, 32'd0);
    add("RX_WINDOW", REG_RX_WINDOW, ACCESS_RW, 32'h0000_FFFF, 32'd1024);
    add("RX_DELIM_LIMIT", REG_RX_DELIM_LIMIT, ACCESS_RW, 32'h0000_1FFF, 32'd4112);
    add("RX_BUF_LEN", REG_RX_BUF_LEN, ACCESS_RW, 32'h0000_07FF, 32'd1023);

    // Receive tuning
    add("RF_GAIN", REG_RF_GAIN, ACCESS_RW, 32'h0000_003F, 32'd32);
    add("RF_SETTLE", REG_RF_SETTLE, ACCESS_RW, 32'h0000_FFFF, 32'd64);
    add("DC_SHIFT", REG_DC_SHIFT, ACCESS_RW, 32'h0000_000F, 32'd10);
    add("BLANK", REG_BLANK, ACCESS_RW, 32'h00FF_01FF, 32'h0008_0000);
    add("ACQ_CONFIG", REG_ACQ_CONFIG, ACCESS_RW, 32'h0000_073F, 32'h0000_0408);
    add("ACQ_THRESHOLD", REG_ACQ_THRESHOLD, ACCESS_RW, 32'h01FF_FFFF, 32'h400);
    add("ACQ_ALPHA", REG_ACQ_ALPHA, ACCESS_RW, 32'h0000_FFFF, 32'h400);
    add("CARRIER_RATE", REG_CARRIER_RATE, ACCESS_RW, 32'hFFFF_FFFF, 32'd0);
    add("CLOCK_RATIO", REG_CLOCK_RATIO, ACCESS_RW, 32'h0000_FFFF, 32'd8179);
    add("CLOCK_RATE", REG_CLOCK_RATE, ACCESS_RW, 32'hFFFF_FFFF, 32'd0);
    add("P_REF", REG_P_REF, ACCESS_RW, 32'h0000_03FF, 32'd64);
    add("STS_OFFSET", REG_STS_OFFSET, ACCESS_RW, 32'h0000_03FF, 32'd96);
    add("DELIM_CONFIG", REG_DELIM_CONFIG, ACCESS_RW, 32'h0000_FF1F, 32'h0000_A00C);
    add("RAKE_SHIFT", REG_RAKE_SHIFT, ACCESS_RW, 32'h0000_1F1F, 32'h0000_0900);
    add("FP_CONFIG", REG_FP_CONFIG, ACCESS_RW, 32'h03FF_071F, 32'h0040_0508);
    add("FP_NOISE_OFFSET", REG_FP_NOISE_OFFSET, ACCESS_RW, 32'h0000_03FF, 32'd256);
    add("FP_THRESHOLD", REG_FP_THRESHOLD, ACCESS_RW, 32'h0000_FFFF, 32'h0000_8040);
    add("ANGLE_OFFSET", REG_ANGLE_OFFSET, ACCESS_RW, 32'h0000_FFFF, 32'd0);
    add("TAMPER_CONFIG", REG_TAMPER_CONFIG, ACCESS_RW, 32'hFFFF_FFFF, 32'h1040_0204);
    add("AGC_CONFIG", REG_AGC_CONFIG, ACCESS_RW, 32'h00FF_0F0F, 32'h0008_0408);
    add("AGC_LEVELS", REG_AGC_LEVELS, ACCESS_RW, 32'hFFFF_FFFF, 32'h1000_0400);
    add("TRACK_CONFIG", REG_TRACK_CONFIG, ACCESS_RW, 32'h9F1F_1F1F, 32'h8E06_0804);
    add("NOTCH_CONFIG", REG_NOTCH_CONFIG, ACCESS_RW, 32'h0000_FF03, 32'h0000_8603);
    add("NOTCH_LEVEL", REG_NOTCH_LEVEL, ACCESS_RW, 32'h00FF_00FF, 32'h0020_0050);

    // Buffers and bus
    add("DUMP_ADDR_LO", REG_DUMP_ADDR_LO, ACCESS_RW, 32'hFFFF_FFFF, 32'd0);
    add("DUMP_ADDR_HI", REG_DUMP_ADDR_HI, ACCESS_RW, 32'hFFFF_FFFF, 32'd0);
    add("RX_BUF_ADDR_LO", REG_RX_BUF_ADDR_LO, ACCESS_RW, 32'hFFFF_FFFF, 32'd0);
    add("RX_BUF_ADDR_HI", REG_RX_BUF_ADDR_HI, ACCESS_RW, 32'hFFFF_FFFF, 32'd0);
    add("TX_BUF_ADDR_LO", REG_TX_BUF_ADDR_LO, ACCESS_RW, 32'hFFFF_FFFF, 32'd0);
    add("TX_BUF_ADDR_HI", REG_TX_BUF_ADDR_HI, ACCESS_RW, 32'hFFFF_FFFF, 32'd0);
    add("BUS_TIMEOUT", REG_BUS_TIMEOUT, ACCESS_RW, 32'h0000_FFFF, 32'd4096);
    add("TRACK_SEQUENCE", REG_TRACK_SEQUENCE, ACCESS_RW, 32'h1F1F_1F1F, 32'h0A04_0300);

    // Round descriptor
    add("ROUND_CTRL", REG_ROUND_CTRL, ACCESS_RW, 32'h0000_0003, 32'd0);
    add("ROUND_REPLY_DELAY", REG_ROUND_REPLY_DELAY, ACCESS_RW, 32'hFFFF_FFFF, 32'd0);
    add("ROUND_RX_DELAY", REG_ROUND_RX_DELAY, ACCESS_RW, 32'hFFFF_FFFF, 32'd0);
    add("ROUND_RX_WINDOW", REG_ROUND_RX_WINDOW, ACCESS_RW, 32'h0000_FFFF, 32'd16);
    add("ROUND_BUF_STRIDE", REG_ROUND_BUF_STRIDE, ACCESS_RW, 32'h0000_FFFF, 32'd0);

    // Key, nonce and counter
    for (int word = 0; word < 4; word++)
      add($sformatf("KEY%0d", word), REG_KEY0 + 12'(4 * word), ACCESS_WO, 32'hFFFF_FFFF, 32'd0);
    for (int word = 0; word < 3; word++)
      add($sformatf("NONCE%0d", word), REG_NONCE0 + 12'(4 * word), ACCESS_WO, 32'hFFFF_FFFF, 32'd0);
    add("COUNTER_BASE", REG_COUNTER_BASE, ACCESS_RW, 32'hFFFF_FFFF, 32'd0);
    add("COUNTER", REG_COUNTER, ACCESS_RO, 32'hFFFF_FFFF, 32'd0);
    // Element 127 does not exist, so the top field of CODE7 holds nothing
    for (int word = 0; word < 8; word++)
      add($sformatf("CODE%0d", word), REG_CODE0 + 12'(4 * word), ACCESS_RW,
          (word == 7) ? 32'h3FFF_FFFF : 32'hFFFF_FFFF, 32'd0);

    // Receive and transmit results
    add("RX_STATUS", REG_RX_STATUS, ACCESS_RO, 32'h0000_00FF, 32'd0);
    add("RX_TS_LO", REG_RX_TS_LO, ACCESS_RO, 32'hFFFF_FFFF, 32'd0);
    add("RX_TS_HI", REG_RX_TS_HI, ACCESS_RO, 32'h0000_00FF, 32'd0);
    add("RX_HEADER", REG_RX_HEADER, ACCESS_RO, 32'h0000_FFFF, 32'd0);
    add("RX_FIRST_PATH", REG_RX_FIRST_PATH, ACCESS_RO, 32'h003F_03FF, 32'd0);
    add("RX_PEAK_POWER", REG_RX_PEAK_POWER, ACCESS_RO, 32'hFFFF_FFFF, 32'd0);
    add("RX_NOISE_POWER", REG_RX_NOISE_POWER, ACCESS_RO, 32'hFFFF_FFFF, 32'd0);
    add("RX_FRAMES", REG_RX_FRAMES, ACCESS_RO, 32'h0000_1FFF, 32'd0);
    add("RX_ANGLE", REG_RX_ANGLE, ACCESS_RO, 32'h0000_FFFF, 32'd0);
    add("RX_CARRIER_RATE", REG_RX_CARRIER_RATE, ACCESS_RO, 32'hFFFF_FFFF, 32'd0);
    add("RX_STS_FIRST_PATH", REG_RX_STS_FIRST_PATH, ACCESS_RO, 32'h0000_03FF, 32'd0);
    add("RX_STS_POWER", REG_RX_STS_POWER, ACCESS_RO, 32'hFFFF_FFFF, 32'd0);
    add("RX_FP_POWER", REG_RX_FP_POWER, ACCESS_RO, 32'hFFFF_FFFF, 32'd0);
    add("RX_FIT_RESIDUAL", REG_RX_FIT_RESIDUAL, ACCESS_RO, 32'hFFFF_FFFF, 32'd0);
    add("RX_TIMING_CORRECTION", REG_RX_TIMING_CORRECTION, ACCESS_RO, 32'hFFFF_FFFF, 32'd0);
    add("RX_CLOCK_RATE", REG_RX_CLOCK_RATE, ACCESS_RO, 32'hFFFF_FFFF, 32'd0);
    add("TX_TS_LO", REG_TX_TS_LO, ACCESS_RO, 32'hFFFF_FFFF, 32'd0);
    add("TX_TS_HI", REG_TX_TS_HI, ACCESS_RO, 32'h0000_00FF, 32'd0);
    for (int notch = 0; notch < NUM_ANTENNAS * NOTCHES_PER_ANTENNA; notch++)
      add($sformatf("NOTCH_STATUS%0d", notch), REG_NOTCH_STATUS0 + 12'(4 * notch), ACCESS_RO,
          32'h8000_FFFF, 32'd0);

    // Ranging round status and records
    add("ROUND_STATUS", REG_ROUND_STATUS, ACCESS_RO, 32'h0000_0F37, 32'd0);
    for (int message = 0; message < ROUND_MESSAGES_MAX; message++) begin
      add($sformatf("RECORD%0d_TS_LO", message), REG_RECORD0 + 12'(16 * message), ACCESS_RO,
          32'hFFFF_FFFF, 32'd0);
      add($sformatf("RECORD%0d_FLAGS", message), REG_RECORD0 + 12'(16 * message + 4), ACCESS_RO,
          32'h0000_FFFF, 32'd0);
      add($sformatf("RECORD%0d_QUALITY", message), REG_RECORD0 + 12'(16 * message + 8), ACCESS_RO,
          32'hFFFF_FFFF, 32'd0);
      add($sformatf("RECORD%0d_ANGLE", message), REG_RECORD0 + 12'(16 * message + 12), ACCESS_RO,
          32'h03FF_FFFF, 32'd0);
    end

    // Event counters
    for (int counter = 0; counter < NUM_COUNTERS; counter++)
      add(counter_name(counter), REG_COUNTER0 + 12'(4 * counter), ACCESS_RO, 32'hFFFF_FFFF, 32'd0);
  endfunction

  static function string counter_name(int counter);
    string names[15] = '{
        "RX_TIMEOUT",
        "DELIM_TIMEOUT",
        "HEADER_ERROR",
        "PAYLOAD_ERROR",
        "TAMPER",
        "UNVERIFIED",
        "LATE_TX",
        "TX_UNDERRUN",
        "RX_OVERRUN",
        "DMA_ERROR",
        "DMA_TIMEOUT",
        "AGC_RESTART",
        "ABORT",
        "CONFIG_ERROR",
        "LOCK_LOST"
    };
    return names[counter];
  endfunction

  function bit mapped(logic [11:0] offset);
    return by_offset.exists(offset);
  endfunction
endclass

// Counter indices in register order
typedef enum int {
  CNT_RX_TIMEOUT,
  CNT_DELIM_TIMEOUT,
  CNT_HEADER_ERROR,
  CNT_PAYLOAD_ERROR,
  CNT_TAMPER,
  CNT_UNVERIFIED,
  CNT_LATE_TX,
  CNT_TX_UNDERRUN,
  CNT_RX_OVERRUN,
  CNT_DMA_ERROR,
  CNT_DMA_TIMEOUT,
  CNT_AGC_RESTART,
  CNT_ABORT,
  CNT_CONFIG_ERROR,
  CNT_LOCK_LOST
} mnr_tb_counter_e;
