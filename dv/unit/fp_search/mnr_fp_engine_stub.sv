// Stand-in engine read ports

module mnr_fp_engine_stub
  import mnr_pkg::*;
  import mnr_rx_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [TAP_WIDTH-1:0] taps,
    input int gap_percent,

    input  logic                                           read_start,
    output logic [NUM_ANTENNAS-1:0]                        read_valid,
    output logic [NUM_ANTENNAS-1:0][        TAP_WIDTH-1:0] read_tap,
    output logic [NUM_ANTENNAS-1:0][ENGINE_WORD_WIDTH-1:0] read_word,
    input  logic                                           read_ready
);

  // Estimates, written by the testbench
  mnr_iq27_t estimate[NUM_ANTENNAS][TAPS_MAX];

  logic active;
  logic offering;
  int delay;
  int next_tap;
  int streams;
  int overlapping_starts;

  // Words follow the engine layout, bits 63:54 zero
  function automatic logic [ENGINE_WORD_WIDTH-1:0] word_of(int antenna, int tap);
    est_word_t word;
    word.zero = '0;
    word.h = estimate[antenna][tap];
    return word;
  endfunction

  always_comb begin
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      read_valid[a] = offering;
      read_tap[a] = TAP_WIDTH'(next_tap);
      read_word[a] = offering ? word_of(a, next_tap) : 'x;
    end
  end

  // Stream every tap in order, holding each word until it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      offering <= 1'b0;
      delay <= 0;
      next_tap <= 0;
      streams <= 0;
      overlapping_starts <= 0;
    end else begin
      if (read_start && active) overlapping_starts <= overlapping_starts + 1;
      if (read_start && !active) begin
        active <= 1'b1;
        offering <= 1'b0;
        next_tap <= 0;
        delay <= 2 + int'($urandom_range(3));
        streams <= streams + 1;
      end else if (active) begin
        if (delay > 0) begin
          delay <= delay - 1;
        end else if (offering && read_ready) begin
          if (next_tap == int'(taps) - 1) begin
            active <= 1'b0;
            offering <= 1'b0;
          end else begin
            next_tap <= next_tap + 1;
            offering <= (int'($urandom_range(99)) >= gap_percent);
          end
        end else if (!offering) begin
          offering <= (int'($urandom_range(99)) >= gap_percent);
        end
      end
    end
  end

endmodule
