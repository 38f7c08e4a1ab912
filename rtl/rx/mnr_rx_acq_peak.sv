// Acquisition peak search

module mnr_rx_acq_peak
  import mnr_pkg::*;
  import mnr_rx_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stream of antenna 0 for valid and tap, both antennas for D
    input logic                                                        ctl_acq_enable,
    input logic [     NUM_LANES-1:0]                                   eng_acq_valid,
    input logic [     NUM_LANES-1:0][TAP_WIDTH-1:0]                    eng_acq_tap,
    input logic [  NUM_ANTENNAS-1:0][NUM_LANES-1:0][2*ACQ_D_WIDTH-1:0] eng_acq_d,
    input logic [     TAP_WIDTH-1:0]                                   acq_peak_last_tap,
    input logic [     TAP_WIDTH-1:0]                                   acq_peak_penultimate_tap,
    input logic [     TAP_WIDTH-1:0]                                   acq_peak_armed_tap,
    input logic [ACQ_GRID_WIDTH-1:0]                                   acq_peak_grid_phase,

    // Maximum M, its tap and D, and the sums Z and Z_R of the closed frame
    output logic                                 peak_acq_valid_p6,
    output acq_magnitude_t                       peak_acq_max_p6,
    output logic           [      TAP_WIDTH-1:0] peak_acq_tap_p6,
    output acq_sum_iq_t                          peak_acq_sum_p6,
    output logic           [ACQ_TOTAL_WIDTH-1:0] peak_acq_total_p6,
    output logic           [ACQ_TOTAL_WIDTH-1:0] peak_acq_grid_total_p6,

    // D and its magnitude at the armed tap, zero when the frame has no such tap
    output acq_magnitude_t peak_acq_armed_magnitude_p6,
    output acq_sum_iq_t    peak_acq_armed_sum_p6
);

  localparam int SUM_WIDTH = ACQ_SUM_WIDTH;
  localparam int MAG_WIDTH = ACQ_MAG_WIDTH;
  localparam int TOTAL_WIDTH = ACQ_TOTAL_WIDTH;
  localparam int GRID_WIDTH = ACQ_GRID_WIDTH;

  typedef logic signed [ACQ_D_WIDTH-1:0] d_component_t;
  typedef acq_magnitude_t magnitude_t;
  typedef acq_sum_iq_t sum_iq_t;

  typedef struct packed {
    logic [NUM_LANES-1:0][TAP_WIDTH-1:0] tap;
    sum_iq_t [NUM_LANES-1:0] combined;
  } lanes_stage_t;

  typedef struct packed {
    logic [NUM_LANES-1:0][TAP_WIDTH-1:0] tap;
    sum_iq_t [NUM_LANES-1:0] combined;
    logic [NUM_LANES-1:0][SUM_WIDTH-1:0] abs_i;
    logic [NUM_LANES-1:0][SUM_WIDTH-1:0] abs_q;
  } abs_stage_t;

  typedef struct packed {
    logic [NUM_LANES-1:0][TAP_WIDTH-1:0] tap;
    sum_iq_t [NUM_LANES-1:0] combined;
    magnitude_t [NUM_LANES-1:0] magnitude;
    logic [NUM_LANES-1:0] on_grid;
  } mag_stage_t;

  typedef struct packed {
    magnitude_t magnitude;
    logic [TAP_WIDTH-1:0] tap;
    sum_iq_t combined;
    logic [MAG_WIDTH+1:0] clock_total;
    logic [MAG_WIDTH+1:0] clock_grid_total;
    logic opens_frame;
    logic armed_found;
    magnitude_t armed_magnitude;
    sum_iq_t armed_combined;
  } best_stage_t;

  // Stream registers
  logic [NUM_LANES-1:0] valid_p1;
  logic [NUM_LANES-1:0][TAP_WIDTH-1:0] tap_p1;
  logic [NUM_ANTENNAS-1:0][NUM_LANES-1:0][2*ACQ_D_WIDTH-1:0] d_p1;
  logic has_last_p1;
  logic has_penultimate_p1;
  logic ended_early_p1;
  logic penultimate_seen_q;
  lanes_stage_t lanes_p2;
  abs_stage_t abs_p3;
  mag_stage_t mag_p4;
  best_stage_t best_p5;
  logic [NUM_LANES-1:0] lanes_valid_p2;
  logic [NUM_LANES-1:0] abs_valid_p3;
  logic [NUM_LANES-1:0] mag_valid_p4;
  logic best_clock_valid;
  logic best_clock_last;
  logic best_valid_p5;
  logic lanes_last_p2;
  logic abs_last_p3;
  logic mag_last_p4;
  logic best_last_p5;
  best_stage_t best_clock;
  logic best_found;

  // Running maximum and total
  logic active_q;
  magnitude_t max_q;
  logic [TAP_WIDTH-1:0] max_tap_q;
  sum_iq_t max_sum_q;
  logic [TOTAL_WIDTH-1:0] total_q;
  logic [TOTAL_WIDTH-1:0] grid_total_q;
  logic take_clock;
  logic counted;
  magnitude_t next_max;
  logic [TAP_WIDTH-1:0] next_max_tap;
  sum_iq_t next_max_sum;
  logic [TOTAL_WIDTH-1:0] next_total;
  logic [TOTAL_WIDTH-1:0] next_grid_total;
  magnitude_t armed_magnitude_q;
  sum_iq_t armed_sum_q;
  magnitude_t next_armed_magnitude;
  sum_iq_t next_armed_sum;

  // Register the stream, antenna 0 carries valid and tap for both
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= '0;
    end else begin
      valid_p1 <= ctl_acq_enable ? eng_acq_valid : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (|eng_acq_valid) begin
      tap_p1 <= eng_acq_tap;
      d_p1   <= eng_acq_d;
    end
  end

  // Find the end of the streamed frame
  always_comb begin
    has_last_p1 = 1'b0;
    has_penultimate_p1 = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      has_last_p1 = has_last_p1 | (valid_p1[lane] && tap_p1[lane] == acq_peak_last_tap);
      has_penultimate_p1 = has_penultimate_p1 | (valid_p1[lane] && tap_p1[lane] == acq_peak_penultimate_tap);
    end
  end

  // A skip over the last tap leaves the penultimate tap as the end of the frame
  assign ended_early_p1 = penultimate_seen_q && !has_last_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      penultimate_seen_q <= 1'b0;
    end else begin
      penultimate_seen_q <= ctl_acq_enable && has_penultimate_p1 && !has_last_p1;
    end
  end

  // Sum the antennas
  function automatic sum_iq_t antenna_sum(
      input logic [NUM_ANTENNAS-1:0][NUM_LANES-1:0][2*ACQ_D_WIDTH-1:0] words, input int lane);
    sum_iq_t result;
    result.i = '0;
    result.q = '0;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      result.i = result.i + SUM_WIDTH'(d_component_t'(words[antenna][lane][2*ACQ_D_WIDTH-1:ACQ_D_WIDTH]));
      result.q = result.q + SUM_WIDTH'(d_component_t'(words[antenna][lane][ACQ_D_WIDTH-1:0]));
    end
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_valid_p2 <= '0;
      lanes_last_p2  <= 1'b0;
    end else begin
      lanes_valid_p2 <= ended_early_p1 ? '0 : valid_p1;
      lanes_last_p2  <= ctl_acq_enable && (has_last_p1 || ended_early_p1);
    end
  end

  always_ff @(posedge clk) begin
    if (|valid_p1) begin
      lanes_p2.tap <= tap_p1;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lanes_p2.combined[lane] <= antenna_sum(d_p1, lane);
      end
    end
  end

  // Take absolute values
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abs_valid_p3 <= '0;
      abs_last_p3  <= 1'b0;
    end else begin
      abs_valid_p3 <= ctl_acq_enable ? lanes_valid_p2 : '0;
      abs_last_p3  <= ctl_acq_enable && lanes_last_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (|lanes_valid_p2) begin
      abs_p3.tap <= lanes_p2.tap;
      abs_p3.combined <= lanes_p2.combined;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        abs_p3.abs_i[lane] <= lanes_p2.combined[lane].i[SUM_WIDTH-1] ? SUM_WIDTH'(-lanes_p2.combined[lane].i)
                                                                : SUM_WIDTH'(lanes_p2.combined[lane].i);
        abs_p3.abs_q[lane] <= lanes_p2.combined[lane].q[SUM_WIDTH-1] ? SUM_WIDTH'(-lanes_p2.combined[lane].q)
                                                                : SUM_WIDTH'(lanes_p2.combined[lane].q);
      end
    end
  end

  // Mark the taps within one tap of the grid through P_REF
  function automatic logic grid_tap(input logic [GRID_WIDTH-1:0] tap_low,
                                    input logic [GRID_WIDTH-1:0] phase);
    logic [GRID_WIDTH-1:0] offset;
    offset = tap_low - phase;
    return offset == '0 || offset == GRID_WIDTH'(1) || offset == '1;
  endfunction

  // Approximate the magnitude as max + min / 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_valid_p4 <= '0;
      mag_last_p4  <= 1'b0;
    end else begin
      mag_valid_p4 <= ctl_acq_enable ? abs_valid_p3 : '0;
      mag_last_p4  <= ctl_acq_enable && abs_last_p3;
    end
  end

  always_ff @(posedge clk) begin
    if (|abs_valid_p3) begin
      mag_p4.tap <= abs_p3.tap;
      mag_p4.combined <= abs_p3.combined;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (abs_p3.abs_i[lane] >= abs_p3.abs_q[lane]) begin
          mag_p4.magnitude[lane] <= MAG_WIDTH'(abs_p3.abs_i[lane]) + MAG_WIDTH'(abs_p3.abs_q[lane] >> 1);
        end else begin
          mag_p4.magnitude[lane] <= MAG_WIDTH'(abs_p3.abs_q[lane]) + MAG_WIDTH'(abs_p3.abs_i[lane] >> 1);
        end
        mag_p4.on_grid[lane] <= grid_tap(abs_p3.tap[lane][GRID_WIDTH-1:0], acq_peak_grid_phase);
      end
    end
  end

  // Reduce the lanes of one clock, the earliest lane wins a tie
  always_comb begin
    best_clock_valid = |mag_valid_p4;
    best_clock_last = mag_last_p4;
    best_clock.magnitude = '0;
    best_clock.tap = mag_p4.tap[0];
    best_clock.combined = mag_p4.combined[0];
    best_clock.clock_total = '0;
    best_clock.clock_grid_total = '0;
    best_clock.opens_frame = 1'b0;
    best_clock.armed_found = 1'b0;
    best_clock.armed_magnitude = '0;
    best_clock.armed_combined = '0;
    best_found = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (mag_valid_p4[lane]) begin
        if (!best_found) begin
          best_clock.opens_frame = mag_p4.tap[lane] <= TAP_WIDTH'(1);
        end
        best_clock.clock_total = best_clock.clock_total + (MAG_WIDTH + 2)'(mag_p4.magnitude[lane]);
        if (mag_p4.on_grid[lane]) begin
          best_clock.clock_grid_total = best_clock.clock_grid_total +
              (MAG_WIDTH + 2)'(mag_p4.magnitude[lane]);
        end
        if (!best_found || mag_p4.magnitude[lane] > best_clock.magnitude) begin
          best_clock.magnitude = mag_p4.magnitude[lane];
          best_clock.tap = mag_p4.tap[lane];
          best_clock.combined = mag_p4.combined[lane];
        end
        if (mag_p4.tap[lane] == acq_peak_armed_tap) begin
          best_clock.armed_found = 1'b1;
          best_clock.armed_magnitude = mag_p4.magnitude[lane];
          best_clock.armed_combined = mag_p4.combined[lane];
        end
        best_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_p5 <= 1'b0;
      best_last_p5  <= 1'b0;
    end else begin
      best_valid_p5 <= ctl_acq_enable && best_clock_valid;
      best_last_p5  <= ctl_acq_enable && best_clock_last;
    end
  end

  always_ff @(posedge clk) begin
    if (best_clock_valid) begin
      best_p5.magnitude        <= best_clock.magnitude;
      best_p5.tap              <= best_clock.tap;
      best_p5.combined         <= best_clock.combined;
      best_p5.clock_total      <= best_clock.clock_total;
      best_p5.clock_grid_total <= best_clock.clock_grid_total;
      best_p5.opens_frame      <= best_clock.opens_frame;
      best_p5.armed_found      <= best_clock.armed_found;
      best_p5.armed_magnitude  <= best_clock.armed_magnitude;
      best_p5.armed_combined   <= best_clock.armed_combined;
    end
  end

  // Update the running maximum and totals
  // A stream joined after its first taps is dropped whole, so an enable in mid-frame gives no decision.
  assign counted = best_valid_p5 && (active_q || best_p5.opens_frame);
  assign take_clock = counted && (!active_q || best_p5.magnitude > max_q);
  assign next_max = take_clock ? best_p5.magnitude : max_q;
  assign next_max_tap = take_clock ? best_p5.tap : max_tap_q;
  assign next_max_sum = take_clock ? best_p5.combined : max_sum_q;
  assign next_total = (active_q ? total_q : '0) + (counted ? TOTAL_WIDTH'(best_p5.clock_total) : '0);
  assign next_grid_total = (active_q ? grid_total_q : '0) +
      (counted ? TOTAL_WIDTH'(best_p5.clock_grid_total) : '0);

  // Keep D at the armed tap
  always_comb begin
    if (counted && best_p5.armed_found) begin
      next_armed_magnitude = best_p5.armed_magnitude;
      next_armed_sum = best_p5.armed_combined;
    end else if (active_q) begin
      next_armed_magnitude = armed_magnitude_q;
      next_armed_sum = armed_sum_q;
    end else begin
      next_armed_magnitude = '0;
      next_armed_sum = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (!ctl_acq_enable || best_last_p5) begin
      active_q <= 1'b0;
    end else if (counted) begin
      active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (counted) begin
      max_q             <= next_max;
      max_tap_q         <= next_max_tap;
      max_sum_q         <= next_max_sum;
      total_q           <= next_total;
      grid_total_q      <= next_grid_total;
      armed_magnitude_q <= next_armed_magnitude;
      armed_sum_q       <= next_armed_sum;
    end
  end

  // Close the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_acq_valid_p6 <= 1'b0;
    end else begin
      peak_acq_valid_p6 <= ctl_acq_enable && best_last_p5 && (active_q || counted);
    end
  end

  always_ff @(posedge clk) begin
    if (best_last_p5) begin
      peak_acq_max_p6 <= next_max;
      peak_acq_tap_p6 <= next_max_tap;
      peak_acq_sum_p6 <= next_max_sum;
      peak_acq_total_p6 <= next_total;
      peak_acq_grid_total_p6 <= next_grid_total;
      peak_acq_armed_magnitude_p6 <= next_armed_magnitude;
      peak_acq_armed_sum_p6 <= next_armed_sum;
    end
  end

endmodule
