// Transmit frame builder

module mnr_tx_builder
  import mnr_pkg::*;
  import mnr_tx_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic            [    CODE_LEN_WIDTH-1:0] cfg_code_len,
    input  logic            [SYMBOL_COUNT_WIDTH-1:0] cfg_pre_symbols,
    input  logic            [SYMBOL_COUNT_WIDTH-1:0] cfg_sts_pulses,
    input  logic            [  HEADER_SENT_BITS-1:0] cfg_tx_header,
    input  logic            [    2*CODE_LEN_MAX-1:0] reg_tx_code,
    input  logic                                     seq_tx_abort,
    input  logic                                     launch_builder_capture_p0,
    input  mnr_tx_slot_t                             launch_builder_slot_p0,
    input  logic                                     dma_tx_byte_valid,
    input  logic            [                   7:0] dma_tx_byte,
    output logic                                     tx_dma_byte_ready,
    input  logic                                     sts_builder_valid,
    input  logic                                     sts_builder_bit,
    output logic                                     builder_sts_ready,
    output logic                                     builder_launch_stop_p1,
    output mnr_tx_impulse_t                          builder_shaper_impulse_p2
);

  localparam int CRC_WIDTH = 16;
  localparam int CRC_INDEX_WIDTH = $clog2(CRC_WIDTH);
  localparam int DELIM_INDEX_WIDTH = $clog2(DELIM_SYMBOLS);
  localparam int PULSE_INDEX_WIDTH = $clog2(DATA_PULSES);
  localparam int PERIOD_INDEX_WIDTH = $clog2(HEADER_PERIODS_PER_BIT);
  localparam int HEADER_INDEX_WIDTH = $clog2(HEADER_BITS);
  localparam int TAIL_INDEX_WIDTH = $clog2(TAIL_BITS);
  localparam int SEQUENCE_INDEX_WIDTH = $clog2(STS_PULSES_MAX);
  localparam int BYTE_BITS = 8;
  localparam int BIT_INDEX_WIDTH = $clog2(BYTE_BITS);
  localparam int CODE_ELEMENT_WIDTH = $bits(mnr_code_t);

  typedef enum logic [2:0] {
    BUILD_IDLE,
    BUILD_PREAMBLE,
    BUILD_DELIMITER,
    BUILD_GUARD,
    BUILD_SEQUENCE,
    BUILD_HEADER,
    BUILD_PAYLOAD,
    BUILD_END
  } build_state_t;

  typedef enum logic [1:0] {
    SOURCE_DATA,
    SOURCE_CHECK,
    SOURCE_TAIL
  } source_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic stop;
    logic underrun;
    logic [LANE_WIDTH-1:0] lane;
    logic from_code;
    logic [CODE_LEN_WIDTH-1:0] element;
    logic active;
    logic negative;
  } slot_desc_t;

  // Captured settings
  logic [CODE_LEN_WIDTH-1:0] code_last_q;
  logic [SYMBOL_COUNT_WIDTH-1:0] symbol_last_q;
  logic sequence_q;
  logic [SEQUENCE_INDEX_WIDTH-1:0] sequence_last_q;
  logic [HEADER_FIELD_BITS-1:0] header_field_q;
  logic [PAYLOAD_LENGTH_WIDTH-1:0] length_q;
  logic [PAYLOAD_LENGTH_WIDTH-1:0] byte_last_q;

  // Frame position
  build_state_t state_q;
  build_state_t state_next;
  logic [CODE_LEN_WIDTH-1:0] element_q;
  logic [CODE_LEN_WIDTH-1:0] element_next;
  logic [SYMBOL_COUNT_WIDTH-1:0] symbol_q;
  logic [SYMBOL_COUNT_WIDTH-1:0] symbol_next;
  logic [PULSE_INDEX_WIDTH-1:0] pulse_q;
  logic [PERIOD_INDEX_WIDTH-1:0] period_q;
  logic [PERIOD_INDEX_WIDTH-1:0] period_next;
  logic [HEADER_INDEX_WIDTH-1:0] header_bit_q;
  logic [HEADER_INDEX_WIDTH-1:0] header_bit_next;
  logic [SEQUENCE_INDEX_WIDTH-1:0] sequence_pulse_q;
  logic [SEQUENCE_INDEX_WIDTH-1:0] sequence_pulse_next;

  // Payload bit source
  source_t source_q;
  source_t source_next;
  logic coded_phase_q;
  logic [1:0] coded_q;
  logic [1:0] coded;
  logic [BYTE_BITS-1:0] byte_q;
  logic [BIT_INDEX_WIDTH-1:0] bit_index_q;
  logic [BIT_INDEX_WIDTH-1:0] bit_index_next;
  logic [PAYLOAD_LENGTH_WIDTH-1:0] byte_count_q;
  logic [PAYLOAD_LENGTH_WIDTH-1:0] byte_count_next;
  logic [CRC_INDEX_WIDTH-1:0] check_index_q;
  logic [CRC_INDEX_WIDTH-1:0] check_index_next;
  logic [TAIL_INDEX_WIDTH-1:0] tail_index_q;
  logic [TAIL_INDEX_WIDTH-1:0] tail_index_next;

  // Checks
  logic header_feed_q;
  logic [CRC_INDEX_WIDTH-1:0] header_feed_index_q;
  logic [CRC_WIDTH-1:0] header_crc;
  logic [CRC_WIDTH-1:0] payload_crc;

  logic slot_take;
  logic element_last;
  logic pulse_last;
  logic [SYMBOL_COUNT_WIDTH-1:0] section_last;
  build_state_t section_after;
  logic [CRC_INDEX_WIDTH-1:0] header_index;
  logic new_input;
  logic fetch;
  logic underrun;
  logic input_bit;
  logic data_bit;
  logic encoder_step;
  slot_desc_t desc;
  slot_desc_t desc_p1;
  mnr_code_t code_element;
  mnr_tx_impulse_t impulse;

  assign slot_take = launch_builder_slot_p0.valid && (state_q != BUILD_IDLE);
  assign element_last = element_q == code_last_q;
  assign pulse_last = pulse_q == PULSE_INDEX_WIDTH'(DATA_PULSES - 1);
  assign header_index = header_bit_q[CRC_INDEX_WIDTH-1:0];

  // Pick the symbol count of the running section
  always_comb begin
    unique case (state_q)
      BUILD_PREAMBLE: begin
        section_last  = symbol_last_q;
        section_after = BUILD_DELIMITER;
      end
      BUILD_DELIMITER: begin
        section_last  = SYMBOL_COUNT_WIDTH'(DELIM_SYMBOLS - 1);
        section_after = BUILD_GUARD;
      end
      default: begin
        section_last  = SYMBOL_COUNT_WIDTH'(GUARD_SYMBOLS - 1);
        section_after = sequence_q ? BUILD_SEQUENCE : BUILD_HEADER;
      end
    endcase
  end

  // Pick the next payload input bit
  always_comb begin
    new_input = (state_q == BUILD_PAYLOAD) && (pulse_q == '0) && !coded_phase_q;
    fetch = 1'b0;
    input_bit = 1'b0;
    if (new_input) begin
      unique case (source_q)
        SOURCE_DATA: begin
          fetch = bit_index_q == '0;
          input_bit = fetch ? dma_tx_byte[0] : byte_q[bit_index_q];
        end
        SOURCE_CHECK: input_bit = payload_crc[CRC_INDEX_WIDTH'(CRC_WIDTH-1)-check_index_q];
        default: input_bit = 1'b0;
      endcase
    end
  end

  assign underrun = fetch && !dma_tx_byte_valid;
  assign tx_dma_byte_ready = slot_take && fetch;
  assign encoder_step = slot_take && new_input && !underrun;

  // Take one keystream bit on the first slot of each sequence period
  assign builder_sts_ready = slot_take && (state_q == BUILD_SEQUENCE) && (pulse_q == '0);

  // Describe the slot and advance the frame position
  always_comb begin
    state_next = state_q;
    element_next = element_q;
    symbol_next = symbol_q;
    period_next = period_q;
    header_bit_next = header_bit_q;
    sequence_pulse_next = sequence_pulse_q;
    source_next = source_q;
    bit_index_next = bit_index_q;
    byte_count_next = byte_count_q;
    check_index_next = check_index_q;
    tail_index_next = tail_index_q;
    data_bit = 1'b0;

    desc = '0;
    desc.valid = 1'b1;
    desc.first = launch_builder_slot_p0.first;
    desc.lane = launch_builder_slot_p0.lane;

    unique case (state_q)
      BUILD_PREAMBLE, BUILD_DELIMITER, BUILD_GUARD: begin
        desc.from_code = state_q != BUILD_GUARD;
        desc.element = element_q;
        desc.negative = (state_q == BUILD_DELIMITER) &&
            DELIM_NEGATIVE[symbol_q[DELIM_INDEX_WIDTH-1:0]];
        element_next = element_last ? '0 : element_q + 1'b1;
        if (element_last) begin
          symbol_next = symbol_q + 1'b1;
          if (symbol_q == section_last) begin
            symbol_next = '0;
            state_next  = section_after;
          end
        end
      end

      // A missing keystream bit sends no pulse rather than a stale polarity.
      BUILD_SEQUENCE: begin
        desc.active   = (pulse_q == '0) && sts_builder_valid;
        desc.negative = sts_builder_bit;
        if (pulse_last) begin
          sequence_pulse_next = sequence_pulse_q + 1'b1;
          if (sequence_pulse_q == sequence_last_q) begin
            state_next = BUILD_HEADER;
          end
        end
      end

      BUILD_HEADER: begin
        if (header_bit_q < HEADER_INDEX_WIDTH'(HEADER_FIELD_BITS)) begin
          data_bit = header_field_q[header_index];
        end else begin
          data_bit = header_crc[CRC_INDEX_WIDTH'(CRC_WIDTH-1)-header_index];
        end
        desc.active   = 1'b1;
        desc.negative = data_bit ^ SPREAD_NEGATIVE[pulse_q];
        if (pulse_last) begin
          period_next = period_q + 1'b1;
          if (period_q == PERIOD_INDEX_WIDTH'(HEADER_PERIODS_PER_BIT - 1)) begin
            header_bit_next = header_bit_q + 1'b1;
            if (header_bit_q == HEADER_INDEX_WIDTH'(HEADER_BITS - 1)) begin
              state_next  = BUILD_PAYLOAD;
              source_next = (length_q == '0) ? SOURCE_CHECK : SOURCE_DATA;
            end
          end
        end
      end

      BUILD_PAYLOAD: begin
        data_bit = new_input ? coded[0] : coded_q[coded_phase_q];
        desc.active = 1'b1;
        desc.negative = data_bit ^ SPREAD_NEGATIVE[pulse_q];
        if (pulse_last && coded_phase_q) begin
          unique case (source_q)
            SOURCE_DATA: begin
              bit_index_next = bit_index_q + 1'b1;
              if (bit_index_q == BIT_INDEX_WIDTH'(BYTE_BITS - 1)) begin
                byte_count_next = byte_count_q + 1'b1;
                if (byte_count_q == byte_last_q) begin
                  source_next = SOURCE_CHECK;
                end
              end
            end
            SOURCE_CHECK: begin
              check_index_next = check_index_q + 1'b1;
              if (check_index_q == CRC_INDEX_WIDTH'(CRC_WIDTH - 1)) begin
                source_next = SOURCE_TAIL;
              end
            end
            default: begin
              tail_index_next = tail_index_q + 1'b1;
              if (tail_index_q == TAIL_INDEX_WIDTH'(TAIL_BITS - 1)) begin
                state_next = BUILD_END;
              end
            end
          endcase
        end
        if (underrun) begin
          desc.active = 1'b0;
          desc.stop = 1'b1;
          desc.underrun = 1'b1;
          state_next = BUILD_IDLE;
        end
      end

      BUILD_END: begin
        desc.stop  = 1'b1;
        state_next = BUILD_IDLE;
      end

      default: desc.valid = 1'b0;
    endcase
  end

  // Capture the frame settings at arming
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_last_q <= '0;
      symbol_last_q <= '0;
      sequence_q <= 1'b0;
      sequence_last_q <= '0;
      header_field_q <= '0;
      length_q <= '0;
      byte_last_q <= '0;
    end else if (launch_builder_capture_p0) begin
      code_last_q <= cfg_code_len - 1'b1;
      symbol_last_q <= cfg_pre_symbols - 1'b1;
      sequence_q <= cfg_sts_pulses != '0;
      sequence_last_q <= SEQUENCE_INDEX_WIDTH'(cfg_sts_pulses - 1'b1);
      header_field_q <= {HEADER_RESERVED_BITS'(0), cfg_tx_header};
      length_q <= cfg_tx_header[PAYLOAD_LENGTH_WIDTH-1:0];
      byte_last_q <= cfg_tx_header[PAYLOAD_LENGTH_WIDTH-1:0] - 1'b1;
    end
  end

  // Step the builder state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BUILD_IDLE;
    end else if (seq_tx_abort) begin
      state_q <= BUILD_IDLE;
    end else if (launch_builder_capture_p0) begin
      state_q <= BUILD_PREAMBLE;
    end else if (slot_take) begin
      state_q <= state_next;
    end
  end

  // Step the frame position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      element_q <= '0;
      symbol_q <= '0;
      pulse_q <= '0;
      period_q <= '0;
      header_bit_q <= '0;
      sequence_pulse_q <= '0;
      source_q <= SOURCE_DATA;
      coded_phase_q <= 1'b0;
      bit_index_q <= '0;
      byte_count_q <= '0;
      check_index_q <= '0;
      tail_index_q <= '0;
    end else if (launch_builder_capture_p0) begin
      element_q <= '0;
      symbol_q <= '0;
      pulse_q <= '0;
      period_q <= '0;
      header_bit_q <= '0;
      sequence_pulse_q <= '0;
      source_q <= SOURCE_DATA;
      coded_phase_q <= 1'b0;
      bit_index_q <= '0;
      byte_count_q <= '0;
      check_index_q <= '0;
      tail_index_q <= '0;
    end else if (slot_take) begin
      element_q <= element_next;
      symbol_q <= symbol_next;
      period_q <= period_next;
      header_bit_q <= header_bit_next;
      sequence_pulse_q <= sequence_pulse_next;
      source_q <= source_next;
      bit_index_q <= bit_index_next;
      byte_count_q <= byte_count_next;
      check_index_q <= check_index_next;
      tail_index_q <= tail_index_next;
      if (state_q inside {BUILD_SEQUENCE, BUILD_HEADER, BUILD_PAYLOAD}) begin
        pulse_q <= pulse_q + 1'b1;
      end
      if (state_q == BUILD_PAYLOAD && pulse_last) begin
        coded_phase_q <= !coded_phase_q;
      end
    end
  end

  // Hold the byte and the coded pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_q <= '0;
    end else if (tx_dma_byte_ready && dma_tx_byte_valid) begin
      byte_q <= dma_tx_byte;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coded_q <= '0;
    end else if (encoder_step) begin
      coded_q <= coded;
    end
  end

  mnr_tx_conv_enc u_conv_enc (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear_p0(launch_builder_capture_p0),
      .step_p0 (encoder_step),
      .bit_p0  (input_bit),
      .coded_p0(coded)
  );

  // Run the header check during the preamble
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_feed_q <= 1'b0;
      header_feed_index_q <= '0;
    end else if (launch_builder_capture_p0) begin
      header_feed_q <= 1'b1;
      header_feed_index_q <= '0;
    end else if (header_feed_q) begin
      header_feed_q <= header_feed_index_q != CRC_INDEX_WIDTH'(HEADER_FIELD_BITS - 1);
      header_feed_index_q <= header_feed_index_q + 1'b1;
    end
  end

  mnr_crc16 u_header_crc (
      .clk     (clk),
      .rst_n   (rst_n),
      .load_p0 (launch_builder_capture_p0),
      .init_p0 (HEADER_CRC_INIT),
      .shift_p0(header_feed_q),
      .bit_p0  (header_field_q[header_feed_index_q]),
      .crc_q   (header_crc)
  );

  mnr_crc16 u_payload_crc (
      .clk     (clk),
      .rst_n   (rst_n),
      .load_p0 (launch_builder_capture_p0),
      .init_p0 (PAYLOAD_CRC_INIT),
      .shift_p0(encoder_step && source_q == SOURCE_DATA),
      .bit_p0  (input_bit),
      .crc_q   (payload_crc)
  );

  // Register the slot description
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_p1 <= '0;
    end else if (seq_tx_abort) begin
      desc_p1 <= '0;
    end else begin
      desc_p1 <= slot_take ? desc : '0;
    end
  end

  assign builder_launch_stop_p1 = desc_p1.valid && desc_p1.stop;

  // Look up the code element and set the polarity
  assign code_element =
      mnr_code_t'(reg_tx_code[CODE_ELEMENT_WIDTH*desc_p1.element+:CODE_ELEMENT_WIDTH]);

  always_comb begin
    impulse = '0;
    impulse.valid = desc_p1.valid;
    impulse.first = desc_p1.first;
    impulse.stop = desc_p1.stop;
    impulse.underrun = desc_p1.underrun;
    impulse.lane = desc_p1.lane;
    if (desc_p1.from_code) begin
      impulse.pulse.active   = (code_element == CODE_PLUS) || (code_element == CODE_MINUS);
      impulse.pulse.negative = (code_element == CODE_MINUS) ^ desc_p1.negative;
    end else begin
      impulse.pulse.active   = desc_p1.active;
      impulse.pulse.negative = desc_p1.negative;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      builder_shaper_impulse_p2 <= '0;
    end else if (seq_tx_abort) begin
      builder_shaper_impulse_p2 <= '0;
    end else begin
      builder_shaper_impulse_p2 <= impulse;
    end
  end

endmodule
