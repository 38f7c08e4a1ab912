// Results of the current message

module mnr_seq_record
  import mnr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic seq_record_clear,
    input logic seq_record_transmit,
    input logic seq_record_listen,

    // verilator lint_off UNUSEDSIGNAL
    // Only the start pulse and the timestamp of the transmitter are read, and
    // only the fields kept in a record of the receive result.
    input mnr_tx_status_t tx_seq_status,
    input mnr_rx_result_t rx_seq_result,
    // verilator lint_on UNUSEDSIGNAL

    output logic        record_seq_ts_seen,
    output logic        record_seq_result_seen,
    output mnr_record_t record_seq_record
);

  logic        transmit_q;
  logic        ts_seen_q;
  logic        result_seen_q;
  mnr_record_t record_q;

  logic        take_tx_p0;
  logic        take_ts_p0;
  logic        take_result_p0;

  // Accept results of the message's own kind only
  assign take_tx_p0 = transmit_q && tx_seq_status.started;
  assign take_ts_p0 = !transmit_q && seq_record_listen && rx_seq_result.ts_valid;
  assign take_result_p0 = !transmit_q && seq_record_listen && rx_seq_result.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transmit_q <= 1'b0;
    end else if (seq_record_clear) begin
      transmit_q <= seq_record_transmit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_seen_q     <= 1'b0;
      result_seen_q <= 1'b0;
    end else if (seq_record_clear || take_tx_p0 || take_ts_p0 || take_result_p0) begin
      ts_seen_q     <= !seq_record_clear && (ts_seen_q || take_tx_p0 || take_ts_p0);
      result_seen_q <= !seq_record_clear && (result_seen_q || take_result_p0);
    end
  end

  // Merge this clock's results over the held ones
  always_comb begin
    record_seq_record = record_q;
    record_seq_record.transmit = transmit_q;
    if (take_tx_p0) begin
      record_seq_record.timestamp = tx_seq_status.timestamp;
    end
    if (take_ts_p0) begin
      record_seq_record.timestamp = rx_seq_result.timestamp;
      record_seq_record.sts_checked = rx_seq_result.sts_checked;
      record_seq_record.tamper = rx_seq_result.tamper;
      record_seq_record.unverified = rx_seq_result.unverified;
      record_seq_record.quality = rx_seq_result.fp_power;
      record_seq_record.angle = rx_seq_result.angle;
      record_seq_record.fp_tap = rx_seq_result.fp_tap;
    end
    if (take_result_p0) begin
      record_seq_record.header_ok  = rx_seq_result.header_ok;
      record_seq_record.payload_ok = rx_seq_result.payload_ok;
      record_seq_record.lock_lost  = rx_seq_result.lock_lost;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
    end else if (seq_record_clear || take_tx_p0 || take_ts_p0 || take_result_p0) begin
      record_q <= seq_record_clear ? '0 : record_seq_record;
    end
  end

  assign record_seq_ts_seen = ts_seen_q || take_tx_p0 || take_ts_p0;
  assign record_seq_result_seen = result_seen_q || take_result_p0;

endmodule
