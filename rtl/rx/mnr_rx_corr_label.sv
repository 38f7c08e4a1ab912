// Correlator label delay

module mnr_rx_corr_label
  import mnr_pkg::*;
  import mnr_rx_corr_pkg::*;
#(
    parameter int EVENT_DEPTH = 8,
    parameter int MAX_CODE_LENGTH = CODE_LEN_MAX,
    localparam int LINE_GROUPS = group_of_length(MAX_CODE_LENGTH) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic corr_label_flush,
    input logic [TAP_WIDTH-1:0] corr_label_taps,
    input logic [LINE_GROUPS-1:0] corr_label_insert,
    input mnr_label_bundle_t front_label_bundle_p0,
    output mnr_label_bundle_t label_corr_bundle_p5
);

  // Each clock's bundle is sent down a short line as one of these steps. Only
  // bundles that do not follow from the previous one go through the event FIFO.
  typedef enum logic [1:0] {
    STEP_LOST = 2'd0,
    STEP_HOLD = 2'd1,
    STEP_ADVANCE = 2'd2,
    STEP_LOAD = 2'd3
  } step_t;

  localparam int LINE_LENGTH = LINE_GROUPS + CORR_TREE_STAGES - 1;
  localparam int POINTER_WIDTH = $clog2(EVENT_DEPTH);
  localparam int COUNT_WIDTH = $clog2(EVENT_DEPTH + 1);

  mnr_label_bundle_t bundle_in;
  mnr_label_bundle_t predicted;
  mnr_label_bundle_t prev_q;
  mnr_label_bundle_t events_q[EVENT_DEPTH];
  step_t step_in;
  step_t step_out;
  step_t [LINE_LENGTH-1:0] line_q;
  logic resync_q;
  logic push;
  logic pop;
  logic room;
  logic [POINTER_WIDTH-1:0] write_ptr_q;
  logic [POINTER_WIDTH-1:0] read_ptr_q;
  logic [COUNT_WIDTH-1:0] count_q;

  // Skip fields carry nothing without a skip
  function automatic mnr_label_bundle_t normalize(mnr_label_bundle_t bundle);
    mnr_label_bundle_t result;
    result = bundle;
    if (!bundle.skip) begin
      result.skip_tap   = '0;
      result.skip_frame = '0;
    end
    return result;
  endfunction

  // Next bundle with no slip, jump or repeat
  function automatic mnr_label_bundle_t advance(mnr_label_bundle_t bundle,
                                                logic [TAP_WIDTH-1:0] taps);
    mnr_label_bundle_t result;
    logic [TAP_WIDTH:0] tap;
    result = bundle;
    for (int l = 0; l < NUM_LANES; l++) begin
      tap = {1'b0, bundle.lane[l].tap} + (TAP_WIDTH + 1)'(NUM_LANES);
      result.lane[l].repeat_tap = 1'b0;
      if (tap >= {1'b0, taps}) begin
        result.lane[l].tap   = TAP_WIDTH'(tap - {1'b0, taps});
        result.lane[l].frame = bundle.lane[l].frame + 1'b1;
      end else begin
        result.lane[l].tap = tap[TAP_WIDTH-1:0];
      end
    end
    result.skip = 1'b0;
    result.skip_tap = '0;
    result.skip_frame = '0;
    result.jump = 1'b0;
    return result;
  endfunction

  // Classify the incoming bundle
  assign bundle_in = normalize(front_label_bundle_p0);
  assign predicted = advance(prev_q, corr_label_taps);
  assign room = (count_q < COUNT_WIDTH'(EVENT_DEPTH)) || pop;

  always_comb begin
    if (!resync_q && bundle_in == predicted) begin
      step_in = STEP_ADVANCE;
    end else if (!resync_q && bundle_in == prev_q) begin
      step_in = STEP_HOLD;
    end else if (room) begin
      step_in = STEP_LOAD;
    end else begin
      step_in = STEP_LOST;
    end
  end

  assign push = (step_in == STEP_LOAD) && !corr_label_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_q   <= '0;
      resync_q <= 1'b1;
    end else begin
      prev_q   <= bundle_in;
      resync_q <= corr_label_flush || (step_in == STEP_LOST);
    end
  end

  // Shift steps toward the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= {LINE_LENGTH{STEP_LOST}};
    end else if (corr_label_flush) begin
      line_q <= {LINE_LENGTH{STEP_LOST}};
    end else begin
      line_q <= {line_q[LINE_LENGTH-2:0], step_in};
    end
  end

  // Pick the step that matches the window delay
  always_comb begin
    step_out = STEP_LOST;
    for (int length = CODE_LEN_MIN; length <= MAX_CODE_LENGTH; length++) begin
      if (corr_label_insert[INSERTION_GROUP[length]]) begin
        step_out = line_q[int'(INSERTION_GROUP[length])+CORR_TREE_STAGES-1];
      end
    end
  end

  assign pop = (step_out == STEP_LOAD) && !corr_label_flush;

  // Keep irregular bundles
  always_ff @(posedge clk) begin
    if (push) begin
      events_q[write_ptr_q] <= bundle_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (corr_label_flush) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
    end
  end

  // Rebuild the delayed bundle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      label_corr_bundle_p5 <= '0;
    end else if (corr_label_flush) begin
      label_corr_bundle_p5 <= '0;
    end else begin
      unique case (step_out)
        STEP_ADVANCE: label_corr_bundle_p5 <= advance(label_corr_bundle_p5, corr_label_taps);
        STEP_HOLD: label_corr_bundle_p5 <= label_corr_bundle_p5;
        STEP_LOAD: label_corr_bundle_p5 <= events_q[read_ptr_q];
        default: label_corr_bundle_p5 <= '0;
      endcase
    end
  end

endmodule
