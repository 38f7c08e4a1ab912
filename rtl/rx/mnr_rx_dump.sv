// Estimate dump streamer

module mnr_rx_dump
  import mnr_pkg::*;
  import mnr_rx_engine_pkg::*;
  import mnr_rx_sts_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The unit reads only the code length
    // verilator lint_off UNUSEDSIGNAL
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    input  logic ctl_dump_start,
    input  logic ctl_dump_sequence,
    input  logic ctl_dump_abort,
    output logic dump_ctl_busy,
    output logic dump_ctl_done,

    // Engine read ports of both antennas, one ready for both
    output logic                                           dump_eng_read_start,
    input  logic [NUM_ANTENNAS-1:0]                        eng_dump_read_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [NUM_ANTENNAS-1:0][        TAP_WIDTH-1:0] eng_dump_read_tap,
    input  logic [NUM_ANTENNAS-1:0][ENGINE_WORD_WIDTH-1:0] eng_dump_read_word,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                           dump_eng_read_ready,

    // Sequence estimate read ports of both antennas, one ready for both
    output logic                                            dump_acc_read_start,
    input  logic      [NUM_ANTENNAS-1:0]                    acc_dump_read_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  logic      [NUM_ANTENNAS-1:0][STS_TAP_WIDTH-1:0] acc_dump_read_tap,
    // verilator lint_on UNUSEDSIGNAL
    input  mnr_iq23_t [NUM_ANTENNAS-1:0]                    acc_dump_read_word,
    output logic                                            dump_acc_read_ready,

    // DMA word stream
    output logic                      rx_dma_dump_valid,
    output logic [AXI_DATA_WIDTH-1:0] rx_dma_dump_word,
    input  logic                      dma_rx_dump_ready
);

  // A frame without a sequence dumps zeros for the two 128-tap windows
  localparam int SEQUENCE_TAPS = STS_TAPS;
  localparam int ELEMENT_SHIFT = $clog2(SAMPLES_PER_ELEMENT);
  localparam int ZERO_WORDS = NUM_ANTENNAS * SEQUENCE_TAPS;
  localparam int ZERO_COUNT_WIDTH = $clog2(ZERO_WORDS + 1);
  localparam int ANTENNA_WIDTH = $clog2(NUM_ANTENNAS);
  localparam int HALF_WIDTH = AXI_DATA_WIDTH / 2;

  typedef enum logic [2:0] {
    DUMP_IDLE,
    DUMP_READ,
    DUMP_SEQUENCE,
    DUMP_ZERO,
    DUMP_DRAIN
  } dump_state_t;

  dump_state_t state_q;
  logic [CODE_LEN_WIDTH-1:0] length;
  logic [TAP_WIDTH-1:0] taps_q;
  logic [ANTENNA_WIDTH-1:0] antenna_q;
  logic receiving_q;
  logic launch_q;
  logic sequence_q;
  logic sequence_receiving_q;
  logic sequence_launch_q;
  logic take_sequence;
  logic last_sequence;
  mnr_iq23_t sequence_estimate;
  logic [ZERO_COUNT_WIDTH-1:0] zero_count_q;
  logic start;
  logic take_read;
  logic take_zero;
  logic take;
  logic last_read;
  mnr_iq27_t estimate;
  logic [AXI_DATA_WIDTH-1:0] word_in;

  // Two-entry output buffer
  logic [1:0] buffer_valid_q;
  logic [AXI_DATA_WIDTH-1:0] buffer_word_q[2];
  logic buffer_room;
  logic pop;

  assign length = (cfg.code_len < CODE_LEN_WIDTH'(CODE_LEN_MIN)) ?
      CODE_LEN_WIDTH'(CODE_LEN_MIN) : cfg.code_len;

  assign start = ctl_dump_start && (state_q == DUMP_IDLE);

  // Take one word a clock while the buffer has room
  // The room test uses registered state only, so the DMA ready never reaches
  // the engine ready in the same clock.
  assign buffer_room = !buffer_valid_q[1];
  assign take_read = receiving_q && (&eng_dump_read_valid) && buffer_room;
  assign take_zero = (state_q == DUMP_ZERO) && buffer_room;
  assign take_sequence = sequence_receiving_q && (&acc_dump_read_valid) && buffer_room;
  assign take = take_read || take_zero || take_sequence;
  assign last_read = take_read && (eng_dump_read_tap[0] == taps_q - 1'b1);
  assign last_sequence = take_sequence
      && (acc_dump_read_tap[0] == STS_TAP_WIDTH'(SEQUENCE_TAPS - 1));

  assign dump_eng_read_ready = take_read;
  assign dump_eng_read_start = launch_q;
  assign dump_acc_read_ready = take_sequence;
  assign dump_acc_read_start = sequence_launch_q;

  // Format the selected antenna's tap
  assign estimate = eng_dump_read_word[antenna_q][2*EST_WIDTH-1:0];
  assign sequence_estimate = acc_dump_read_word[antenna_q];

  always_comb begin
    word_in = '0;
    if (take_read) begin
      word_in = {HALF_WIDTH'(estimate.q), HALF_WIDTH'(estimate.i)};
    end else if (take_sequence) begin
      word_in = {HALF_WIDTH'(sequence_estimate.q), HALF_WIDTH'(sequence_estimate.i)};
    end
  end

  // Step through the antennas and the zero words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DUMP_IDLE;
      antenna_q <= '0;
      receiving_q <= 1'b0;
      launch_q <= 1'b0;
      sequence_q <= 1'b0;
      sequence_receiving_q <= 1'b0;
      sequence_launch_q <= 1'b0;
      zero_count_q <= '0;
      taps_q <= '0;
      dump_ctl_done <= 1'b0;
    end else if (ctl_dump_abort) begin
      state_q <= DUMP_IDLE;
      antenna_q <= '0;
      receiving_q <= 1'b0;
      launch_q <= 1'b0;
      sequence_receiving_q <= 1'b0;
      sequence_launch_q <= 1'b0;
      zero_count_q <= '0;
      dump_ctl_done <= 1'b0;
    end else begin
      launch_q <= 1'b0;
      sequence_launch_q <= 1'b0;
      dump_ctl_done <= 1'b0;
      case (state_q)
        DUMP_IDLE: begin
          if (start) begin
            state_q <= DUMP_READ;
            antenna_q <= '0;
            taps_q <= TAP_WIDTH'({length, ELEMENT_SHIFT'(0)});
            sequence_q <= ctl_dump_sequence;
            receiving_q <= 1'b1;
            launch_q <= 1'b1;
          end
        end
        DUMP_READ: begin
          if (last_read) begin
            if (antenna_q == ANTENNA_WIDTH'(NUM_ANTENNAS - 1)) begin
              receiving_q <= 1'b0;
              antenna_q   <= '0;
              if (sequence_q) begin
                state_q <= DUMP_SEQUENCE;
                sequence_receiving_q <= 1'b1;
                sequence_launch_q <= 1'b1;
              end else begin
                state_q <= DUMP_ZERO;
                zero_count_q <= ZERO_COUNT_WIDTH'(ZERO_WORDS);
              end
            end else begin
              antenna_q <= antenna_q + 1'b1;
              launch_q  <= 1'b1;
            end
          end
        end
        DUMP_SEQUENCE: begin
          if (last_sequence) begin
            if (antenna_q == ANTENNA_WIDTH'(NUM_ANTENNAS - 1)) begin
              state_q <= DUMP_DRAIN;
              sequence_receiving_q <= 1'b0;
            end else begin
              antenna_q <= antenna_q + 1'b1;
              sequence_launch_q <= 1'b1;
            end
          end
        end
        DUMP_ZERO: begin
          if (take_zero) begin
            zero_count_q <= zero_count_q - 1'b1;
            if (zero_count_q == ZERO_COUNT_WIDTH'(1)) begin
              state_q <= DUMP_DRAIN;
            end
          end
        end
        DUMP_DRAIN: begin
          if (buffer_valid_q == 2'b00) begin
            state_q <= DUMP_IDLE;
            dump_ctl_done <= 1'b1;
          end
        end
        default: state_q <= DUMP_IDLE;
      endcase
    end
  end

  // Output buffer, entry 0 at the port
  // A take and a pop in one clock find only entry 0 full, because a take
  // needs entry 1 empty.
  assign pop = rx_dma_dump_valid && dma_rx_dump_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_valid_q <= '0;
    end else if (ctl_dump_abort) begin
      buffer_valid_q <= '0;
    end else begin
      case ({
        take, pop
      })
        2'b10:   buffer_valid_q <= {buffer_valid_q[0], 1'b1};
        2'b01:   buffer_valid_q <= {1'b0, buffer_valid_q[1]};
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case ({
      take, pop
    })
      2'b10: begin
        if (buffer_valid_q[0]) begin
          buffer_word_q[1] <= word_in;
        end else begin
          buffer_word_q[0] <= word_in;
        end
      end
      2'b01:   buffer_word_q[0] <= buffer_word_q[1];
      2'b11:   buffer_word_q[0] <= word_in;
      default: ;
    endcase
  end

  assign rx_dma_dump_valid = buffer_valid_q[0];
  assign rx_dma_dump_word = buffer_word_q[0];
  assign dump_ctl_busy = (state_q != DUMP_IDLE);

endmodule
