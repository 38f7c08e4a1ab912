// Accumulation RAM read stream

module mnr_rx_engine_read
  import mnr_pkg::*;
  import mnr_rx_engine_pkg::*;
#(
    parameter int DEPTH = 4,
    parameter int READ_TAP_WIDTH = TAP_WIDTH,
    parameter int READ_COUNT_WIDTH = TAP_WIDTH,
    parameter int READ_BANKS = ENGINE_BANKS,
    parameter int READ_WORD_WIDTH = ENGINE_WORD_WIDTH
) (
    input logic clk,
    input logic rst_n,
    input logic [READ_COUNT_WIDTH-1:0] cfg_read_taps,
    input logic engine_read_start,
    input logic engine_read_stop,
    input logic engine_read_hold,
    output logic read_engine_active,
    output logic read_ram_enable,
    output logic [READ_TAP_WIDTH-1:0] read_ram_tap,
    input logic [READ_BANKS-1:0][READ_WORD_WIDTH-1:0] ram_read_data,
    output logic eng_read_valid,
    output logic [READ_TAP_WIDTH-1:0] eng_read_tap,
    output logic [READ_WORD_WIDTH-1:0] eng_read_word,
    input logic rd_eng_ready
);

  localparam int POINTER_WIDTH = $clog2(DEPTH);
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int READ_BANK_WIDTH = $clog2(READ_BANKS);

  logic active_q;
  logic [READ_COUNT_WIDTH-1:0] issue_tap_q;
  logic inflight_q;
  logic [READ_TAP_WIDTH-1:0] inflight_tap_q;
  logic [READ_TAP_WIDTH-1:0] fifo_tap_q[DEPTH];
  logic [READ_WORD_WIDTH-1:0] fifo_word_q[DEPTH];
  logic [POINTER_WIDTH-1:0] write_ptr_q;
  logic [POINTER_WIDTH-1:0] read_ptr_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic pop;
  logic last_pop;

  // Issue reads while the FIFO has room for them
  // A read issued now lands in the FIFO on the next clock, so the reads in
  // flight count against its room. A hold only pauses the issue.
  assign read_ram_enable = active_q && !engine_read_stop && !engine_read_hold
      && (issue_tap_q < cfg_read_taps)
      && ((COUNT_WIDTH + 1)'(count_q) + (COUNT_WIDTH + 1)'(inflight_q)
          < (COUNT_WIDTH + 1)'(DEPTH) + (COUNT_WIDTH + 1)'(pop));
  assign read_ram_tap = issue_tap_q[READ_TAP_WIDTH-1:0];

  assign pop = eng_read_valid && rd_eng_ready;
  assign last_pop = pop && (eng_read_tap == READ_TAP_WIDTH'(cfg_read_taps - 1'b1));

  // Track the stream
  // A stop drops the stream, the read in flight and the buffered words at the
  // next edge. A word offered in the stop clock can still be taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      issue_tap_q <= '0;
      inflight_q <= 1'b0;
      inflight_tap_q <= '0;
    end else begin
      if (engine_read_stop) begin
        active_q <= 1'b0;
      end else if (engine_read_start && !active_q) begin
        active_q <= 1'b1;
        issue_tap_q <= '0;
      end else if (last_pop) begin
        active_q <= 1'b0;
      end else if (read_ram_enable) begin
        issue_tap_q <= issue_tap_q + 1'b1;
      end
      inflight_q <= read_ram_enable;
      if (read_ram_enable) begin
        inflight_tap_q <= read_ram_tap;
      end
    end
  end

  assign read_engine_active = active_q;

  // Buffer read words
  always_ff @(posedge clk) begin
    if (inflight_q && !engine_read_stop) begin
      fifo_tap_q[write_ptr_q]  <= inflight_tap_q;
      fifo_word_q[write_ptr_q] <= ram_read_data[inflight_tap_q[READ_BANK_WIDTH-1:0]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (engine_read_stop) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (inflight_q) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_WIDTH'(inflight_q) - COUNT_WIDTH'(pop);
    end
  end

  assign eng_read_valid = (count_q != '0);
  assign eng_read_tap   = fifo_tap_q[read_ptr_q];
  assign eng_read_word  = fifo_word_q[read_ptr_q];

endmodule
