// Receive result collection

module mnr_rx_result
  import mnr_pkg::*;
  import mnr_rx_sts_pkg::*;
#(
    parameter int RATE_WIDTH = 32
) (
    input logic clk,
    input logic rst_n,

    input logic [PAYLOAD_LENGTH_WIDTH:0] cfg_result_buf_len,
    input logic                          seq_result_enable,
    input logic                          seq_result_reacquire,

    input mnr_rx_event_t                          ctl_result_event,
    input logic          [SYMBOL_COUNT_WIDTH-1:0] ctl_result_frames,
    input logic                                   ctl_result_unverified,
    input logic                                   delim_result_confirm,
    input logic                                   sts_result_start,
    input logic                                   acq_result_rate_load,
    input logic          [        RATE_WIDTH-1:0] acq_result_carrier_rate,
    input logic          [        RATE_WIDTH-1:0] trk_result_clock_rate,
    input logic signed   [                  15:0] trk_result_correction,
    input logic                                   agc_result_unverified,

    // The search fields of the first path go to the sequence check only.
    // verilator lint_off UNUSEDSIGNAL
    input mnr_fp_result_t     fp_result_data,
    // verilator lint_on UNUSEDSIGNAL
    input mnr_header_result_t hdr_result_data,
    input logic               pay_result_done,
    input logic               pay_result_ok,

    input logic                       chk_result_done,
    input logic                       chk_result_late,
    input logic                       chk_result_early,
    input logic                       chk_result_weak,
    input logic [      TAP_WIDTH-1:0] chk_result_tap,
    input logic [STS_POWER_WIDTH-1:0] chk_result_power,

    output logic           result_fp_known,
    output logic           result_dump_sequence,
    output mnr_rx_event_t  result_seq_event,
    output mnr_rx_result_t result_seq_result
);

  logic enable_q;
  logic [HEADER_FIELD_BITS-1:0] header_q;
  logic header_ok_q;
  logic header_seen_q;
  logic fp_seen_q;
  logic payload_seen_q;
  logic payload_ok_q;
  logic published_q;
  logic timestamp_published_q;
  logic sequence_q;
  logic check_seen_q;
  logic unverified_q;
  logic lock_lost_q;
  logic lock_held_q;
  logic lock_ended_q;
  logic [SYMBOL_COUNT_WIDTH-1:0] frames_q;
  logic [RATE_WIDTH-1:0] carrier_rate_q;

  logic header_length_ok;
  logic header_done;
  logic header_ok;
  logic lock_lost;
  logic lock_waiting;
  logic lock_ends_header;
  logic result_valid;
  logic timestamp_valid;

  // Take a loss of lock while the receive runs and the header group is open
  // Before the header result the loss ends the header, but not before the
  // timestamp group, so that a finished sequence check keeps its verdict. A
  // header result of that clock is dropped, so no payload starts.
  assign lock_lost = ctl_result_event.lock_lost && seq_result_enable && !seq_result_reacquire &&
      !published_q;
  assign lock_waiting = (lock_lost || lock_held_q) && seq_result_enable && !header_seen_q &&
      !lock_ended_q;
  assign lock_ends_header = lock_waiting &&
      (timestamp_published_q || timestamp_valid || hdr_result_data.done);

  // Present the header end to the sequencer
  assign header_length_ok = {1'b0, hdr_result_data.fields[PAYLOAD_LENGTH_WIDTH-1:0]} <=
      cfg_result_buf_len;
  assign header_done = hdr_result_data.done || lock_ends_header;
  assign header_ok = hdr_result_data.done && hdr_result_data.crc_ok && header_length_ok &&
      !lock_ends_header;

  always_comb begin
    result_seq_event = ctl_result_event;
    result_seq_event.header_done = header_done;
    result_seq_event.header_ok = header_ok;
    result_seq_event.fp_done = result_valid;
  end

  // Hold the early results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= seq_result_enable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_q <= '0;
      header_ok_q <= 1'b0;
      header_seen_q <= 1'b0;
      fp_seen_q <= 1'b0;
      payload_seen_q <= 1'b0;
      payload_ok_q <= 1'b0;
      published_q <= 1'b0;
      timestamp_published_q <= 1'b0;
      sequence_q <= 1'b0;
      check_seen_q <= 1'b0;
      unverified_q <= 1'b0;
      lock_lost_q <= 1'b0;
      lock_held_q <= 1'b0;
      lock_ended_q <= 1'b0;
      frames_q <= '0;
      carrier_rate_q <= '0;
    end else if ((seq_result_enable && !enable_q) || seq_result_reacquire) begin
      header_q <= '0;
      header_ok_q <= 1'b0;
      header_seen_q <= 1'b0;
      fp_seen_q <= 1'b0;
      payload_seen_q <= 1'b0;
      payload_ok_q <= 1'b0;
      published_q <= 1'b0;
      timestamp_published_q <= 1'b0;
      sequence_q <= 1'b0;
      check_seen_q <= 1'b0;
      unverified_q <= 1'b0;
      lock_lost_q <= 1'b0;
      lock_held_q <= 1'b0;
      lock_ended_q <= 1'b0;
      frames_q <= '0;
      carrier_rate_q <= '0;
    end else begin
      if (timestamp_valid) begin
        timestamp_published_q <= 1'b1;
        unverified_q <= agc_result_unverified || ctl_result_unverified;
      end
      if (sts_result_start) begin
        sequence_q <= 1'b1;
      end
      if (chk_result_done) begin
        check_seen_q <= 1'b1;
      end
      if (pay_result_done) begin
        payload_seen_q <= 1'b1;
        payload_ok_q   <= pay_result_ok;
      end
      if (result_valid) begin
        published_q <= 1'b1;
      end
      if (header_done) begin
        header_q <= lock_ends_header ? '0 : hdr_result_data.fields;
        header_ok_q <= header_ok;
        header_seen_q <= 1'b1;
      end
      if (lock_lost) begin
        lock_lost_q <= 1'b1;
      end
      if (lock_ends_header) begin
        lock_ended_q <= 1'b1;
      end
      lock_held_q <= lock_waiting && !lock_ends_header;
      if (fp_result_data.done) begin
        fp_seen_q <= 1'b1;
      end
      if (delim_result_confirm) begin
        frames_q <= ctl_result_frames;
      end
      if (acq_result_rate_load) begin
        carrier_rate_q <= acq_result_carrier_rate;
      end
    end
  end

  // Publish the timestamp group once the first path and any check are done
  // The header group follows once the header and any payload are done, and
  // never before the timestamp group, except when a loss of lock ends the
  // header. The sequencer collects both with the second pulse. A forced gain
  // step after the timestamp no longer changes UNVERIFIED, so the register and
  // the counter agree.
  logic check_known;
  logic header_failed;
  logic payload_known;
  logic unverified;
  logic sequence_trusted;
  logic lock_flag;

  assign result_fp_known = fp_result_data.done || fp_seen_q;
  assign check_known = !sequence_q || chk_result_done || check_seen_q;
  assign timestamp_valid = !timestamp_published_q && !lock_ended_q && result_fp_known &&
      check_known && !seq_result_reacquire;
  assign header_failed = (header_done && !header_ok) || (header_seen_q && !header_ok_q);
  assign payload_known = pay_result_done || payload_seen_q;
  assign result_valid = !published_q && !seq_result_reacquire && (lock_ends_header ||
      ((timestamp_published_q || timestamp_valid) && (header_failed || payload_known)));

  assign unverified = timestamp_valid ? agc_result_unverified || ctl_result_unverified :
      unverified_q;
  assign sequence_trusted = sequence_q && !unverified;
  assign lock_flag = lock_lost || lock_lost_q;

  always_comb begin
    result_seq_result = '0;
    result_seq_result.ts_valid = timestamp_valid;
    result_seq_result.valid = result_valid;
    result_seq_result.header_ok = header_done ? header_ok : header_ok_q;
    result_seq_result.header = lock_ends_header ? '0 : hdr_result_data.done ?
        hdr_result_data.fields : header_q;
    result_seq_result.payload_ok = !lock_flag && (pay_result_done ? pay_result_ok : payload_ok_q);
    result_seq_result.lock_lost = lock_flag;
    result_seq_result.lock_lost_event = lock_lost;
    result_seq_result.timestamp = fp_result_data.timestamp;
    result_seq_result.fp_tap = fp_result_data.tap;
    result_seq_result.fp_fraction = fp_result_data.fraction;
    result_seq_result.peak_power = fp_result_data.peak_power;
    result_seq_result.noise_power = fp_result_data.noise_power;
    result_seq_result.fp_power = fp_result_data.fp_power;
    result_seq_result.fit_residual = fp_result_data.fit_residual;
    result_seq_result.frames = frames_q;
    result_seq_result.angle = fp_result_data.angle;
    result_seq_result.carrier_rate = carrier_rate_q;
    result_seq_result.clock_rate = trk_result_clock_rate;
    result_seq_result.timing_correction = trk_result_correction;
    result_seq_result.unverified = unverified;
    result_seq_result.sts_checked = sequence_trusted;
    result_seq_result.tamper = sequence_trusted && (chk_result_late || chk_result_early || chk_result_weak);
    result_seq_result.sts_tap = sequence_q ? chk_result_tap : '0;
    result_seq_result.sts_power = sequence_q ? chk_result_power : '0;
  end

  assign result_dump_sequence = sequence_q && check_seen_q;

endmodule
