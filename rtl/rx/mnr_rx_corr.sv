// Preamble correlator

module mnr_rx_corr
  import mnr_pkg::*;
  import mnr_rx_corr_pkg::*;
#(
    parameter int MAX_CODE_LENGTH = CODE_LEN_MAX
) (
    input logic clk,
    input logic rst_n,
    // Only the code length is used from the configuration
    // verilator lint_off UNUSEDSIGNAL
    input mnr_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic [2*CODE_LEN_MAX-1:0] reg_corr_code,
    input mnr_lanes_t front_corr_lanes_p0,
    input mnr_label_bundle_t front_corr_label_p0,
    input logic ctl_corr_flush,
    // Leaves K(L) + 5 clocks after the input, the delay line adding K(L)
    output mnr_corr_bundle_t corr_eng_bundle_p5
);

  localparam int COUNT_GROUPS = 16;
  localparam int ELEMENT_SHIFT = $clog2(SAMPLES_PER_ELEMENT);
  localparam int COUNT_GROUP_SIZE = 8;
  localparam int GROUP_COUNT_WIDTH = $clog2(COUNT_GROUP_SIZE + 1);
  localparam int COUNT_PARTS = COUNT_GROUPS / 4;
  localparam int LINE_GROUPS = group_of_length(MAX_CODE_LENGTH) + 1;
  localparam int LINE_SLOTS = NUM_LANES * LINE_GROUPS;

  logic [CODE_LEN_WIDTH-1:0] length_in;
  logic [CODE_LEN_WIDTH-1:0] length_q;
  logic length_change;
  logic [LINE_GROUPS-1:0] insert_next;
  logic [LINE_GROUPS-1:0] shift_next;
  logic [LINE_GROUPS-1:0] insert_q;
  logic [LINE_GROUPS-1:0] shift_q;
  logic [TAP_WIDTH-1:0] taps_q;
  logic [TAP_WIDTH-1:0] span_q;
  logic [CODE_LEN_MAX-1:0] code_nonzero_q;
  logic [CODE_LEN_MAX-1:0] code_negative_q;
  logic [GROUP_COUNT_WIDTH-1:0] group_minus_q[COUNT_GROUPS];
  logic [CODE_LEN_WIDTH-1:0] part_minus_q[COUNT_PARTS];
  logic [CODE_LEN_WIDTH-1:0] minus_count_q;
  logic [TAP_WIDTH-1:0] run_q;
  logic [TAP_WIDTH-1:0] run_lane[NUM_LANES];
  logic [NUM_LANES-1:0] span_ok;
  mnr_iq8_t line_sample_q[LINE_SLOTS];
  logic line_span_q[LINE_SLOTS];
  logic [NUM_LANES-1:0] window_valid_p1;
  mnr_iq15_t [NUM_LANES-1:0] y_p5;
  logic [NUM_LANES-1:0] valid_p5;
  mnr_label_bundle_t label_p5;

  // Clamp the code length
  // A line built for a shorter maximum length, for layout at a reduced size,
  // runs longer codes at its maximum.
  if (MAX_CODE_LENGTH < CODE_LEN_MAX) begin : g_limit
    always_comb begin
      if (cfg.code_len < CODE_LEN_WIDTH'(CODE_LEN_MIN)) begin
        length_in = CODE_LEN_WIDTH'(CODE_LEN_MIN);
      end else if (cfg.code_len > CODE_LEN_WIDTH'(MAX_CODE_LENGTH)) begin
        length_in = CODE_LEN_WIDTH'(MAX_CODE_LENGTH);
      end else begin
        length_in = cfg.code_len;
      end
    end
  end else begin : g_full
    assign length_in = (cfg.code_len < CODE_LEN_WIDTH'(CODE_LEN_MIN)) ?
        CODE_LEN_WIDTH'(CODE_LEN_MIN) : cfg.code_len;
  end
  assign length_change = (length_in != length_q);

  // Decode the delay line shape
  for (genvar g = 0; g < LINE_GROUPS; g++) begin : g_shape
    localparam int SHIFT_LENGTH = shortest_length_reaching(g);

    if (is_insertion_group(g)) begin : g_insert
      localparam int INSERT_LENGTH = length_of_group(g);
      assign insert_next[g] = (length_in == CODE_LEN_WIDTH'(INSERT_LENGTH));
    end else begin : g_pass
      assign insert_next[g] = 1'b0;
    end
    assign shift_next[g] = (length_in >= CODE_LEN_WIDTH'(SHIFT_LENGTH));
  end

  // Load the shape on a new length
  // A new length flushes the line and the label delay, so the code length
  // must only change while the receiver is off.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_q <= '0;
      insert_q <= '0;
      shift_q  <= '0;
      taps_q   <= '0;
      span_q   <= '0;
    end else if (length_change) begin
      length_q <= length_in;
      insert_q <= insert_next;
      shift_q  <= shift_next;
      taps_q   <= {length_in, ELEMENT_SHIFT'(0)};
      span_q   <= {length_in, ELEMENT_SHIFT'(0)} - TAP_WIDTH'(SAMPLES_PER_ELEMENT - 1);
    end
  end

  // Mask the code to its length
  always_ff @(posedge clk) begin
    for (int k = 0; k < CODE_LEN_MAX; k++) begin
      code_nonzero_q[k] <= reg_corr_code[2*k] && (CODE_LEN_WIDTH'(k) < length_in);
      code_negative_q[k] <= reg_corr_code[2*k] && reg_corr_code[2*k+1]
          && (CODE_LEN_WIDTH'(k) < length_in);
    end
  end

  // Count minus elements in three stages
  always_ff @(posedge clk) begin
    for (int g = 0; g < COUNT_GROUPS; g++) begin
      logic [GROUP_COUNT_WIDTH-1:0] count;
      count = '0;
      for (int b = 0; b < COUNT_GROUP_SIZE; b++) begin
        if (g * COUNT_GROUP_SIZE + b < CODE_LEN_MAX) begin
          count = count + GROUP_COUNT_WIDTH'(code_negative_q[g*COUNT_GROUP_SIZE+b]);
        end
      end
      group_minus_q[g] <= count;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < COUNT_PARTS; p++) begin
      part_minus_q[p] <= (CODE_LEN_WIDTH'(group_minus_q[4*p]) + CODE_LEN_WIDTH'(group_minus_q[4*p+1]))
          + (CODE_LEN_WIDTH'(group_minus_q[4*p+2]) + CODE_LEN_WIDTH'(group_minus_q[4*p+3]));
    end
  end

  always_ff @(posedge clk) begin
    minus_count_q <= (part_minus_q[0] + part_minus_q[1]) + (part_minus_q[2] + part_minus_q[3]);
  end

  // Track runs of good samples
  // A window is valid when its newest sample ends a run of 8L - 7 good
  // samples, so one flag per sample is enough.
  always_comb begin
    logic [TAP_WIDTH-1:0] run;
    run = run_q;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (front_corr_lanes_p0.valid[l] && front_corr_label_p0.lane[l].valid) begin
        run = (run >= span_q) ? span_q : run + 1'b1;
      end else begin
        run = '0;
      end
      run_lane[l] = run;
      span_ok[l]  = (run >= span_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else if (length_change) begin
      run_q <= '0;
    end else begin
      run_q <= run_lane[NUM_LANES-1];
    end
  end

  // Shift the delay line
  // New samples enter at the group that matches the code length, so the
  // window taps stay at fixed slots and the delay tracks L. Every slot is its
  // own register so that synthesis sees flops and not a memory.
  // Coverage is switched off over g_line. Its slots differ only in their
  // index, and their counters would more than double the points of the design
  // and run in every clock of every receive.
  // verilator coverage_off
  for (genvar g = 0; g < LINE_GROUPS; g++) begin : g_line
    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
      localparam int SLOT = NUM_LANES * g + l;
      mnr_iq8_t sample_next;
      mnr_iq8_t slot_sample_q;
      logic span_next;
      logic slot_span_q;

      if (g == LINE_GROUPS - 1) begin : g_top
        assign sample_next = front_corr_lanes_p0.sample[l];
        assign span_next   = span_ok[l];
      end else if (is_insertion_group(g)) begin : g_insert
        assign sample_next = insert_q[g] ? front_corr_lanes_p0.sample[l] : line_sample_q[SLOT+NUM_LANES];
        assign span_next = insert_q[g] ? span_ok[l] : line_span_q[SLOT+NUM_LANES];
      end else begin : g_pass
        assign sample_next = line_sample_q[SLOT+NUM_LANES];
        assign span_next   = line_span_q[SLOT+NUM_LANES];
      end

      always_ff @(posedge clk) begin
        if (shift_q[g]) begin
          slot_sample_q <= sample_next;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_span_q <= 1'b0;
        end else if (length_change) begin
          slot_span_q <= 1'b0;
        end else if (shift_q[g]) begin
          slot_span_q <= span_next;
        end
      end

      assign line_sample_q[SLOT] = slot_sample_q;
      assign line_span_q[SLOT]   = slot_span_q;
    end
  end
  // verilator coverage_on

  // Correlate each lane
  for (genvar j = 0; j < NUM_LANES; j++) begin : g_corr_lane
    mnr_iq8_t window[MAX_CODE_LENGTH];

    for (genvar k = 0; k < MAX_CODE_LENGTH; k++) begin : g_tap
      assign window[k] = line_sample_q[j+SAMPLES_PER_ELEMENT*k];
    end

    // Select the newest sample of the window
    always_comb begin
      window_valid_p1[j] = 1'b0;
      for (int length = CODE_LEN_MIN; length <= MAX_CODE_LENGTH; length++) begin
        if (insert_q[INSERTION_GROUP[length]]) begin
          window_valid_p1[j] = line_span_q[j+SAMPLES_PER_ELEMENT*(length-1)];
        end
      end
    end

    mnr_rx_corr_lane #(
        .MAX_CODE_LENGTH(MAX_CODE_LENGTH)
    ) u_lane (
        .clk                  (clk),
        .rst_n                (rst_n),
        .line_lane_window_p1  (window),
        .line_lane_valid_p1   (window_valid_p1[j]),
        .code_lane_nonzero    (code_nonzero_q),
        .code_lane_negative   (code_negative_q),
        .code_lane_minus_count(minus_count_q),
        .lane_corr_y_p5       (y_p5[j]),
        .lane_corr_valid_p5   (valid_p5[j])
    );
  end

  // Delay labels
  mnr_rx_corr_label #(
      .MAX_CODE_LENGTH(MAX_CODE_LENGTH)
  ) u_label (
      .clk                  (clk),
      .rst_n                (rst_n),
      .corr_label_flush     (length_change || ctl_corr_flush),
      .corr_label_taps      (taps_q),
      .corr_label_insert    (insert_q),
      .front_label_bundle_p0(front_corr_label_p0),
      .label_corr_bundle_p5 (label_p5)
  );

  // Assemble the output
  // A lane without a label is shown as a repeat, so the engine skips it
  // entirely.
  always_comb begin
    corr_eng_bundle_p5.label = label_p5;
    corr_eng_bundle_p5.y = y_p5;
    for (int l = 0; l < NUM_LANES; l++) begin
      corr_eng_bundle_p5.label.lane[l].valid = valid_p5[l] && label_p5.lane[l].valid;
      corr_eng_bundle_p5.label.lane[l].repeat_tap = label_p5.lane[l].repeat_tap
          || !label_p5.lane[l].valid;
    end
  end

endmodule
