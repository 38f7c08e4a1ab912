// Receive result checker

module mnr_rx_result_chk
  import mnr_pkg::*;
#(
    localparam int CLOCKS_PER_BIT = 86,
    localparam int PAYLOAD_EXTRA_BITS = 22,
    localparam int PAYLOAD_DRAIN_CLOCKS = 1024,
    localparam int BOUND_WIDTH = 24
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      seq_result_enable,
    input logic                                      seq_result_reacquire,
    input logic                                      lock_lost,
    input logic                                      lock_ends_header,
    input logic                                      lock_ended_q,
    input logic                                      timestamp_valid,
    input logic                                      published_q,
    input logic                                      header_seen_q,
    input logic                                      header_ok_q,
    input logic           [PAYLOAD_LENGTH_WIDTH-1:0] header_length,
    input mnr_rx_event_t                             result_seq_event,
    input mnr_rx_result_t                            result_seq_result
);

  logic                   waiting_q;
  logic [BOUND_WIDTH-1:0] waited_q;
  logic [BOUND_WIDTH-1:0] bound_q;

  // A loss before the header result ends the header in its own clock
  a_lock_ends_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_ends_header |-> result_seq_event.header_done && !result_seq_event.header_ok &&
      result_seq_result.valid && result_seq_result.lock_lost && !result_seq_result.payload_ok &&
      result_seq_result.header == '0);

  // The sequencer ends that receive or returns it to acquisition one clock later
  a_lock_header_end_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_ends_header |=> !seq_result_enable || seq_result_reacquire);

  // Nothing of the abandoned frame is published on the return
  a_return_publishes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_result_reacquire |-> !result_seq_result.ts_valid && !result_seq_result.valid &&
      !result_seq_result.lock_lost_event);

  // No timestamp group after the loss has ended the header
  a_lock_no_late_timestamp :
  assert property (@(posedge clk) disable iff (!rst_n) lock_ended_q |-> !timestamp_valid);

  // Every header group after a loss carries it and no good payload
  a_lock_flag_published :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_seq_result.valid && result_seq_result.lock_lost |-> !result_seq_result.payload_ok);

  // Count the clocks from a loss in the payload to the header group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      waited_q  <= '0;
      bound_q   <= '0;
    end else if (!seq_result_enable || published_q || result_seq_result.valid) begin
      waiting_q <= 1'b0;
      waited_q  <= '0;
    end else if (lock_lost && header_seen_q && header_ok_q) begin
      waiting_q <= 1'b1;
      waited_q <= '0;
      bound_q <= BOUND_WIDTH'(CLOCKS_PER_BIT * (8 * int'(header_length) + PAYLOAD_EXTRA_BITS) +
                              PAYLOAD_DRAIN_CLOCKS);
    end else if (waiting_q) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  // A loss in the payload publishes the header group within the payload bound
  a_lock_payload_end_bound :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_q |-> waited_q <= bound_q);

  c_lock_ends_header :
  cover property (@(posedge clk) disable iff (!rst_n) lock_ends_header);

  c_lock_in_payload :
  cover property (@(posedge clk) disable iff (!rst_n) lock_lost && header_seen_q && header_ok_q);

  c_lock_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      lock_lost && !lock_ends_header && !header_seen_q);

endmodule

bind mnr_rx_result mnr_rx_result_chk u_result_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .seq_result_enable   (seq_result_enable),
    .seq_result_reacquire(seq_result_reacquire),
    .lock_lost           (lock_lost),
    .lock_ends_header    (lock_ends_header),
    .lock_ended_q        (lock_ended_q),
    .timestamp_valid     (timestamp_valid),
    .published_q         (published_q),
    .header_seen_q       (header_seen_q),
    .header_ok_q         (header_ok_q),
    .header_length       (header_q[PAYLOAD_LENGTH_WIDTH-1:0]),
    .result_seq_event    (result_seq_event),
    .result_seq_result   (result_seq_result)
);
