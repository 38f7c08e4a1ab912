// Sequence estimate read stream

module mnr_rx_sts_read
  import mnr_pkg::*;
  import mnr_rx_sts_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic acc_read_start,
    input  logic acc_read_stop,
    input  logic acc_read_hold,
    output logic read_acc_active,

    output logic                                         read_ram_enable,
    output logic [STS_TAP_WIDTH-1:0]                     read_ram_tap,
    input  logic [    STS_BANKS-1:0][STS_WORD_WIDTH-1:0] ram_read_data,

    output logic                          acc_read_valid,
    output logic      [STS_TAP_WIDTH-1:0] acc_read_tap,
    output mnr_iq23_t                     acc_read_word,
    input  logic                          rd_acc_ready
);

  localparam int POINTER_WIDTH = $clog2(DEPTH);
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int ISSUE_WIDTH = STS_TAP_WIDTH + 1;

  logic active_q;
  logic [ISSUE_WIDTH-1:0] issue_tap_q;
  logic inflight_q;
  logic [STS_TAP_WIDTH-1:0] inflight_tap_q;
  logic [STS_TAP_WIDTH-1:0] fifo_tap_q[DEPTH];
  mnr_iq23_t fifo_word_q[DEPTH];
  logic [POINTER_WIDTH-1:0] write_pointer_q;
  logic [POINTER_WIDTH-1:0] read_pointer_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic pop;
  logic last_pop;

  // Issue reads while the FIFO has room, counting the read in flight
  assign read_ram_enable = active_q && !acc_read_stop && !acc_read_hold
      && (issue_tap_q < ISSUE_WIDTH'(STS_TAPS))
      && ((COUNT_WIDTH + 1)'(count_q) + (COUNT_WIDTH + 1)'(inflight_q)
          < (COUNT_WIDTH + 1)'(DEPTH) + (COUNT_WIDTH + 1)'(pop));
  assign read_ram_tap = issue_tap_q[STS_TAP_WIDTH-1:0];

  assign pop = acc_read_valid && rd_acc_ready;
  assign last_pop = pop && (acc_read_tap == STS_TAP_WIDTH'(STS_TAPS - 1));

  // Track the stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      issue_tap_q <= '0;
      inflight_q <= 1'b0;
      inflight_tap_q <= '0;
    end else begin
      if (acc_read_stop) begin
        active_q <= 1'b0;
      end else if (acc_read_start && !active_q) begin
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

  assign read_acc_active = active_q;

  // Buffer the words
  always_ff @(posedge clk) begin
    if (inflight_q && !acc_read_stop) begin
      fifo_tap_q[write_pointer_q] <= inflight_tap_q;
      fifo_word_q[write_pointer_q] <= mnr_iq23_t'(ram_read_data[inflight_tap_q[STS_BANK_WIDTH-1:0]]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
    end else if (acc_read_stop) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
    end else begin
      if (inflight_q) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      count_q <= count_q + COUNT_WIDTH'(inflight_q) - COUNT_WIDTH'(pop);
    end
  end

  assign acc_read_valid = (count_q != '0);
  assign acc_read_tap   = fifo_tap_q[read_pointer_q];
  assign acc_read_word  = fifo_word_q[read_pointer_q];

endmodule
