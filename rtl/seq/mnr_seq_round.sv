// Ranging round bookkeeping

module mnr_seq_round
  import mnr_pkg::*;
#(
    localparam int STEP_WIDTH = 2,
    localparam int MESSAGE_COUNT_WIDTH = ROUND_MESSAGE_WIDTH + 1
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the round fields are read here.
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic [TIME_WIDTH-1:0] time_now,
    input logic [TIME_WIDTH-1:0] spans_round_reply_offset,

    // Sequencer decisions of the current clock
    input logic        seq_round_accept,
    input logic        seq_round_next,
    input logic        seq_round_end,
    input logic        seq_round_abort,
    input logic        seq_round_fail,
    input mnr_events_t seq_round_reason,
    input logic        seq_round_waiting,
    input logic        seq_round_start,
    input logic        seq_round_dispatch,
    input logic        seq_round_dispatch_rx,
    input logic        seq_round_record_end,
    input logic        seq_round_record_valid,
    input mnr_record_t record_round_record,

    // Round state for the sequencer
    output logic                           round_seq_active,
    output logic [ROUND_MESSAGE_WIDTH-1:0] round_seq_message,
    output logic                           round_seq_last,
    output logic                           round_seq_transmit,
    output logic                           round_seq_ready,
    output logic [         TIME_WIDTH-1:0] round_seq_launch,
    output logic                           round_seq_late,
    output logic [         TIME_WIDTH-1:0] round_seq_open_time,
    output logic                           round_seq_window,
    output logic [MESSAGE_COUNT_WIDTH-1:0] round_seq_messages_left,

    // Status, records and buffers
    output mnr_round_status_t                           round_regs_status,
    output logic                                        round_regs_start,
    output logic                                        round_regs_record_write,
    output logic              [ROUND_MESSAGE_WIDTH-1:0] round_regs_record_message,
    output mnr_record_t                                 round_regs_record,
    output logic              [ ROUND_OFFSET_WIDTH-1:0] round_dma_buf_offset
);

  localparam int DISPATCH_STEP = 2;
  localparam int TX_LATE_CLOCKS = TX_LEAD_CLOCKS + TX_ARM_CLOCKS;
  localparam logic [TIME_WIDTH-1:0] SAMPLE_ROUND_UNITS = TIME_WIDTH'(UNITS_PER_SAMPLE - 1);
  localparam logic signed [TIME_WIDTH-1:0] TX_LATE_UNITS =
      TIME_WIDTH'(UNITS_PER_CLOCK * TX_LATE_CLOCKS);
  localparam logic [ROUND_CAUSE_WIDTH-1:0] ABORT_CAUSE = ROUND_CAUSE_WIDTH'(12);

  logic                                        round_q;
  logic                                        responder_q;
  logic              [ROUND_MESSAGE_WIDTH-1:0] message_q;
  logic              [ROUND_MESSAGE_WIDTH-1:0] last_message_q;
  logic                                        window_q;
  logic              [         STEP_WIDTH-1:0] step_q;
  logic              [         TIME_WIDTH-1:0] reply_sum_q;
  logic              [         TIME_WIDTH-1:0] open_time_q;
  // verilator lint_off UNUSEDSIGNAL
  // The low bits fall away when the launch is rounded up to a sample.
  logic              [         TIME_WIDTH-1:0] reply_raw_q;
  // verilator lint_on UNUSEDSIGNAL
  logic              [ ROUND_OFFSET_WIDTH-1:0] buf_offset_q;
  mnr_round_status_t                           status_q;
  logic                                        round_start_q;
  logic                                        record_write_q;
  logic              [ROUND_MESSAGE_WIDTH-1:0] record_message_q;
  mnr_record_t                                 record_q;
  logic              [         TIME_WIDTH-1:0] launch_p0;

  // Descriptor, taken when the round is accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      responder_q    <= 1'b0;
      last_message_q <= '0;
    end else if (seq_round_accept) begin
      responder_q    <= cfg.round_responder;
      last_message_q <= cfg.round_double_sided ? ROUND_MESSAGE_WIDTH'(2) : ROUND_MESSAGE_WIDTH'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_q <= 1'b0;
    end else if (seq_round_accept || seq_round_end) begin
      round_q <= seq_round_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      message_q <= '0;
    end else if (seq_round_accept || seq_round_next) begin
      message_q <= seq_round_accept ? '0 : message_q + 1'b1;
    end
  end

  // Round window for every receive after message 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= 1'b0;
    end else if (seq_round_start) begin
      window_q <= seq_round_dispatch_rx;
    end
  end

  // Count the steps between two messages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (seq_round_next || seq_round_waiting) begin
      step_q <= seq_round_next ? '0 : step_q + 1'b1;
    end
  end

  // Compute the reply launch and the window start from the message before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reply_sum_q <= '0;
      open_time_q <= '0;
      reply_raw_q <= '0;
    end else if (seq_round_waiting) begin
      reply_sum_q <= record_round_record.timestamp + TIME_WIDTH'(cfg.round_reply_delay);
      open_time_q <= record_round_record.timestamp + TIME_WIDTH'(cfg.round_rx_delay);
      reply_raw_q <= reply_sum_q - spans_round_reply_offset + SAMPLE_ROUND_UNITS;
    end
  end

  // Round the launch up to a sample
  assign launch_p0 = {reply_raw_q[TIME_WIDTH-1:UNIT_FRACTION_WIDTH], UNIT_FRACTION_WIDTH'(0)};

  // Place the payload buffers of the message
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_offset_q <= '0;
    end else if (seq_round_start) begin
      buf_offset_q <= '0;
      if (seq_round_dispatch) begin
        buf_offset_q <= (message_q[0] ? ROUND_OFFSET_WIDTH'(cfg.round_buf_stride) : '0) +
            (message_q[1] ? ROUND_OFFSET_WIDTH'(cfg.round_buf_stride) << 1 : '0);
      end
    end
  end

  // Encode the cause as the counter index of the reason
  function automatic logic [ROUND_CAUSE_WIDTH-1:0] reason_index(input mnr_events_t reason);
    logic [ROUND_CAUSE_WIDTH-1:0] index_bits;
    index_bits = '0;
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      if (reason[index]) begin
        index_bits = index_bits | ROUND_CAUSE_WIDTH'(index);
      end
    end
    return index_bits;
  endfunction

  // Track the outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else if (seq_round_accept || seq_round_next || seq_round_end) begin
      status_q.active <= !seq_round_end;
      status_q.complete <= seq_round_end && !seq_round_abort && !seq_round_fail;
      status_q.failed <= seq_round_end && (seq_round_abort || seq_round_fail);
      status_q.message <= seq_round_accept ? '0 : seq_round_next ? message_q + 1'b1 : message_q;
      status_q.cause <= seq_round_abort ? ABORT_CAUSE : reason_index(seq_round_reason);
    end
  end

  // Write the record of every started message
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_start_q    <= 1'b0;
      record_write_q   <= 1'b0;
      record_message_q <= '0;
    end else begin
      round_start_q    <= seq_round_accept;
      record_write_q   <= seq_round_record_end;
      record_message_q <= message_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
    end else if (seq_round_record_end) begin
      record_q <= record_round_record;
      record_q.valid <= seq_round_record_valid;
    end
  end

  assign round_seq_active = round_q;
  assign round_seq_message = message_q;
  assign round_seq_last = message_q == last_message_q;
  assign round_seq_transmit = message_q[0] == responder_q;
  assign round_seq_ready = step_q == STEP_WIDTH'(DISPATCH_STEP);
  assign round_seq_launch = launch_p0;
  assign round_seq_late = time_diff(launch_p0, time_now) < TX_LATE_UNITS;
  assign round_seq_open_time = open_time_q;
  // Pass the new flag on in the clock of the start, which may enable the receiver
  assign round_seq_window = seq_round_start ? seq_round_dispatch_rx : window_q;
  assign round_seq_messages_left = MESSAGE_COUNT_WIDTH'(last_message_q) + MESSAGE_COUNT_WIDTH'(1) -
      MESSAGE_COUNT_WIDTH'(message_q);

  assign round_regs_status = status_q;
  assign round_regs_start = round_start_q;
  assign round_regs_record_write = record_write_q;
  assign round_regs_record_message = record_message_q;
  assign round_regs_record = record_q;
  assign round_dma_buf_offset = buf_offset_q;

endmodule
