// Header and payload tracking records

module mnr_rx_header_track
  import mnr_pkg::*;
  import mnr_rx_header_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic hdr_track_flush,

    input logic                                hdr_track_pop,
    input bit_sums_t                           hdr_track_sums,
    input logic signed [TRACK_PHASE_WIDTH-1:0] hdr_track_phase,

    input logic                         hdr_track_soft_valid,
    input logic signed [SOFT_WIDTH-1:0] hdr_track_soft,
    input logic                         hdr_track_header_bit,

    output mnr_data_ref_t [NUM_ANTENNAS-1:0] track_trk_ref,
    output logic signed [TRACK_PHASE_WIDTH-1:0] track_trk_phase
);

  localparam int REF_TAPS = 3;
  localparam int GROUP_WIDTH = $clog2(DATA_GROUP_PERIODS);

  typedef tap_sum_t [NUM_ANTENNAS-1:0][REF_TAPS-1:0] ref_sums_t;
  typedef mnr_iq23_t [NUM_ANTENNAS-1:0][REF_TAPS-1:0] ref_totals_t;

  // Keep the reference taps of the bit in the RAKE
  // The RAKE takes 16 clocks a bit and its soft value follows the pop by three,
  // so one register holds the popped sums until the decision.
  ref_sums_t popped_q;
  logic signed [TRACK_PHASE_WIDTH-1:0] popped_phase_q;

  always_ff @(posedge clk) begin
    if (hdr_track_pop) begin
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        for (int d = 0; d < REF_TAPS; d++) begin
          popped_q[a][d] <= hdr_track_sums[a][RAKE_LEAD-1+d];
        end
      end
      popped_phase_q <= hdr_track_phase;
    end
  end

  // Flip the sums by the decision
  logic negative;
  ref_totals_t corrected;

  assign negative = hdr_track_soft[SOFT_WIDTH-1];

  always_comb begin
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int d = 0; d < REF_TAPS; d++) begin
        corrected[a][d].i = negative ? -STS_EST_WIDTH'(popped_q[a][d].i) :
            STS_EST_WIDTH'(popped_q[a][d].i);
        corrected[a][d].q = negative ? -STS_EST_WIDTH'(popped_q[a][d].q) :
            STS_EST_WIDTH'(popped_q[a][d].q);
      end
    end
  end

  // Sum eight payload periods into one record
  logic [GROUP_WIDTH-1:0] period_q;
  logic group_first;
  logic group_last;
  ref_totals_t total_q;
  ref_totals_t total_next;

  assign group_first = (period_q == '0);
  assign group_last  = (period_q == GROUP_WIDTH'(DATA_GROUP_PERIODS - 1));

  always_comb begin
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int d = 0; d < REF_TAPS; d++) begin
        total_next[a][d].i = (group_first ? '0 : total_q[a][d].i) + corrected[a][d].i;
        total_next[a][d].q = (group_first ? '0 : total_q[a][d].q) + corrected[a][d].q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q <= '0;
    end else if (hdr_track_flush) begin
      period_q <= '0;
    end else if (hdr_track_soft_valid && !hdr_track_header_bit) begin
      period_q <= period_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_track_soft_valid && !hdr_track_header_bit) begin
      total_q <= total_next;
    end
  end

  // Present a record for every header bit and every whole group
  logic record_valid;
  logic record_valid_q;
  ref_totals_t record_q;

  assign record_valid = hdr_track_soft_valid && (hdr_track_header_bit || group_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
    end else begin
      record_valid_q <= record_valid && !hdr_track_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (record_valid) begin
      record_q <= hdr_track_header_bit ? corrected : total_next;
      track_trk_phase <= popped_phase_q;
    end
  end

  always_comb begin
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      track_trk_ref[a].valid = record_valid_q;
      track_trk_ref[a].y = record_q[a];
    end
  end

endmodule
