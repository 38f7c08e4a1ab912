// First-path least-squares fit

module mnr_rx_fp_fit
  import mnr_pkg::*;
  import mnr_rx_fp_fit_table_pkg::*;
#(
    parameter type estimate_t = mnr_iq27_t,
    parameter int POWER_WIDTH = 32,
    parameter int SCALED_WIDTH = 16,
    localparam int ESTIMATE_WIDTH = $bits(estimate_t) / 2,
    localparam int POINT_WIDTH = $clog2(FIT_POINTS),
    localparam int OFFSET_WIDTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [4:0] cfg_fit_shift,

    input logic                                              fp_fit_flush,
    input logic                                              fp_fit_start,
    input estimate_t [FIT_WINDOW_TAPS-1:0][NUM_ANTENNAS-1:0] fp_fit_window,
    input logic      [    POWER_WIDTH-1:0]                   fp_fit_floor,

    output logic                    fit_fp_done,
    output logic [ POINT_WIDTH-1:0] fit_fp_point,
    output logic [OFFSET_WIDTH-1:0] fit_fp_offset,
    output logic                    fit_fp_two_paths,
    output logic [ POWER_WIDTH-1:0] fit_fp_residual
);

  localparam int COMPONENTS = 2 * NUM_ANTENNAS;
  localparam int SCALE_WIDTH = 6;
  localparam int SPREAD_LIMIT = SCALED_WIDTH - 1;
  localparam int INDEX_WIDTH = $clog2(FIT_WINDOW_TAPS);
  localparam int TAP_INDEX_WIDTH = $clog2(FIT_TEMPLATE_TAPS);
  localparam int FRACTION_WIDTH = $clog2(FIT_FRACTIONS);
  localparam int PRODUCT_WIDTH = 2 * SCALED_WIDTH;
  localparam int ACCUMULATOR_WIDTH = SCALED_WIDTH + FIT_TEMPLATE_WIDTH + 3;
  localparam int CORRELATION_SHIFT = 9;
  localparam int HALF_WIDTH = PRODUCT_WIDTH + 1;
  localparam int WINDOW_ENERGY_WIDTH = PRODUCT_WIDTH + 6;
  localparam int TERM_SHIFT = SCALED_WIDTH;
  localparam int TERM_SUM_WIDTH = PRODUCT_WIDTH + 2;
  localparam int FIT_WIDTH = PRODUCT_WIDTH + 2;
  localparam int READS = FIT_WINDOW_TAPS + FIT_POINTS * FIT_TEMPLATE_TAPS;
  localparam int READ_COUNT_WIDTH = $clog2(READS + 1);
  localparam int QUOTIENT_STEPS = 3;
  localparam int STEP_COUNT_WIDTH = $clog2(QUOTIENT_STEPS + 1);
  localparam int CORRELATION_DEPTH = 128;
  localparam int CORRELATION_ADDR_WIDTH = $clog2(CORRELATION_DEPTH);
  localparam int CORRELATION_WORD_WIDTH = COMPONENTS * SCALED_WIDTH;
  localparam int CORRELATION_RAM_WIDTH = 64;

  typedef enum logic [3:0] {
    FIT_IDLE,
    FIT_SCALE,
    FIT_READ,
    FIT_SEARCH,
    FIT_DRAIN,
    FIT_SIDES,
    FIT_SETTLE,
    FIT_DECIDE,
    FIT_CURVE,
    FIT_DIVIDE,
    FIT_RESIDUAL,
    FIT_DONE
  } fit_state_t;

  typedef logic signed [SCALED_WIDTH-1:0] scaled_t;

  typedef struct packed {
    logic energy;
    logic first;
    logic last;
    logic [POINT_WIDTH-1:0] point;
  } read_tag_t;

  typedef struct packed {
    logic single;
    logic side;
    logic upper;
    logic [POINT_WIDTH-1:0] point;
    logic [POINT_WIDTH-1:0] second;
  } candidate_t;

  typedef struct packed {
    logic signed [FIT_WEIGHT_WIDTH-1:0] first;
    logic signed [FIT_WEIGHT_WIDTH-1:0] second;
    logic signed [FIT_WEIGHT_WIDTH-1:0] mixed;
  } weights_t;

  fit_state_t state_q;
  logic signed [SCALE_WIDTH-1:0] scale_q;
  logic [READ_COUNT_WIDTH-1:0] read_count_q;
  logic [POINT_WIDTH-1:0] read_point_q;
  logic [TAP_INDEX_WIDTH-1:0] read_tap_q;
  logic read_energy;
  logic read_issue;
  logic [INDEX_WIDTH-1:0] read_index;

  logic [ESTIMATE_WIDTH-1:0] spread;
  logic signed [SCALE_WIDTH-1:0] scale;
  estimate_t [NUM_ANTENNAS-1:0] tap_raw;
  scaled_t scaled[COMPONENTS];

  logic read_valid_p1;
  read_tag_t read_tag_p1;
  scaled_t sample_p1[COMPONENTS];
  scaled_t factor_p1[COMPONENTS];
  logic read_valid_p2;
  read_tag_t read_tag_p2;
  logic lane_valid_p1;
  scaled_t lane_left_p1[COMPONENTS];
  scaled_t lane_right_p1[COMPONENTS];
  logic signed [PRODUCT_WIDTH-1:0] lane_product_p2[COMPONENTS];
  logic signed [ACCUMULATOR_WIDTH-1:0] accumulator_q[COMPONENTS];
  logic signed [ACCUMULATOR_WIDTH-1:0] accumulator_next[COMPONENTS];
  logic half_valid_p3;
  logic [HALF_WIDTH-1:0] half_p3[2];
  logic [WINDOW_ENERGY_WIDTH-1:0] window_energy_q;

  logic correlation_write;
  logic [CORRELATION_WORD_WIDTH-1:0] correlation_write_word;
  logic [CORRELATION_WORD_WIDTH-1:0] correlation_read_word;
  // A narrow fit leaves the top of the register-file word unused
  // verilator lint_off UNUSEDSIGNAL
  logic [CORRELATION_RAM_WIDTH-1:0] correlation_read_ram;
  // verilator lint_on UNUSEDSIGNAL


  logic issue_valid;
  logic issue_last;
  logic sides_last;
  candidate_t candidate_p0;
  weights_t weights_p0;

  logic [5:1] search_valid_q;
  candidate_t candidate_p1;
  candidate_t candidate_p2;
  candidate_t candidate_p3;
  candidate_t candidate_p4;
  candidate_t candidate_p5;
  weights_t weights_p1;
  weights_t weights_p2;
  weights_t weights_p3;
  scaled_t own_p1[COMPONENTS];
  scaled_t held_q[COMPONENTS];
  logic signed [TERM_SUM_WIDTH-1:0] cross_sum;
  scaled_t power_p3;
  scaled_t cross_p3;
  scaled_t held_power_q;
  logic signed [PRODUCT_WIDTH-1:0] term_p4[3];
  logic signed [FIT_WIDTH-1:0] fit_p5;

  logic [POINT_WIDTH-1:0] single_point;
  logic [POINT_WIDTH-1:0] pair_point;
  logic [POINT_WIDTH-1:0] pair_second;
  logic [STEP_COUNT_WIDTH-1:0] divide_step_q;

  // Find the scale that fills 16 bits
  always_comb begin
    spread = '0;
    for (int k = 0; k < FIT_WINDOW_TAPS; k++) begin
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        spread = spread | (fp_fit_window[k][a].i ^ {ESTIMATE_WIDTH{fp_fit_window[k][a].i[ESTIMATE_WIDTH-1]}})
            | (fp_fit_window[k][a].q ^ {ESTIMATE_WIDTH{fp_fit_window[k][a].q[ESTIMATE_WIDTH-1]}});
      end
    end
    scale = -SCALE_WIDTH'(SPREAD_LIMIT);
    for (int b = 0; b < ESTIMATE_WIDTH; b++) begin
      if (spread[b]) begin
        scale = SCALE_WIDTH'(b + 1 - SPREAD_LIMIT);
      end
    end
  end

  // Issue window reads, the energy taps first
  assign read_energy = (read_count_q < READ_COUNT_WIDTH'(FIT_WINDOW_TAPS));
  assign read_issue = (state_q == FIT_READ);
  assign read_index = read_energy ? INDEX_WIDTH'(read_count_q) :
      INDEX_WIDTH'(read_point_q[POINT_WIDTH-1:FRACTION_WIDTH]) + INDEX_WIDTH'(read_tap_q);
  assign tap_raw = fp_fit_window[read_index];

  always_comb begin
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      if (scale_q < 0) begin
        scaled[2*a]   = SCALED_WIDTH'(tap_raw[a].i <<< (-scale_q));
        scaled[2*a+1] = SCALED_WIDTH'(tap_raw[a].q <<< (-scale_q));
      end else begin
        scaled[2*a]   = SCALED_WIDTH'(tap_raw[a].i >>> scale_q);
        scaled[2*a+1] = SCALED_WIDTH'(tap_raw[a].q >>> scale_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_tag_p1.energy <= read_energy;
      read_tag_p1.first  <= (read_tap_q == '0);
      read_tag_p1.last   <= (read_tap_q == TAP_INDEX_WIDTH'(FIT_TEMPLATE_TAPS - 1));
      read_tag_p1.point  <= read_point_q;
      for (int c = 0; c < COMPONENTS; c++) begin
        sample_p1[c] <= scaled[c];
        factor_p1[c] <= read_energy ? scaled[c] :
            SCALED_WIDTH'(FIT_TEMPLATE[{read_point_q[FRACTION_WIDTH-1:0], read_tap_q}]);
      end
    end
  end

  // Share four multipliers between the window reads and the cross products
  // The reads end two clocks before the first candidate needs a lane, so the
  // operands are chosen by the read valid alone.
  assign lane_valid_p1 = read_valid_p1 || search_valid_q[1];

  always_comb begin
    for (int c = 0; c < COMPONENTS; c++) begin
      lane_left_p1[c]  = read_valid_p1 ? sample_p1[c] : held_q[c];
      lane_right_p1[c] = read_valid_p1 ? factor_p1[c] : own_p1[c];
    end
  end

  always_ff @(posedge clk) begin
    if (lane_valid_p1) begin
      for (int c = 0; c < COMPONENTS; c++) begin
        lane_product_p2[c] <= lane_left_p1[c] * lane_right_p1[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_p1) begin
      read_tag_p2 <= read_tag_p1;
    end
  end

  // Accumulate the correlations
  always_comb begin
    for (int c = 0; c < COMPONENTS; c++) begin
      accumulator_next[c] = (read_tag_p2.first ? ACCUMULATOR_WIDTH'(0) : accumulator_q[c])
          + ACCUMULATOR_WIDTH'(lane_product_p2[c]);
      correlation_write_word[c*SCALED_WIDTH+:SCALED_WIDTH] = SCALED_WIDTH'(accumulator_next[c] >>> CORRELATION_SHIFT);
    end
  end

  assign correlation_write = read_valid_p2 && !read_tag_p2.energy && read_tag_p2.last;

  always_ff @(posedge clk) begin
    if (read_valid_p2 && !read_tag_p2.energy) begin
      accumulator_q <= accumulator_next;
    end
  end

  // Store the correlations in a register file
  mnr_ram_1r1w #(
      .DEPTH(CORRELATION_DEPTH),
      .WIDTH(CORRELATION_RAM_WIDTH)
  ) u_correlation (
      .clk         (clk),
      .read_enable (issue_valid),
      .read_addr   (CORRELATION_ADDR_WIDTH'(candidate_p0.second)),
      .read_data   (correlation_read_ram),
      .write_enable(correlation_write),
      .write_addr  (CORRELATION_ADDR_WIDTH'(read_tag_p2.point)),
      .write_data  (CORRELATION_RAM_WIDTH'(correlation_write_word))
  );

  assign correlation_read_word = correlation_read_ram[CORRELATION_WORD_WIDTH-1:0];

  always_comb begin
    for (int c = 0; c < COMPONENTS; c++) begin
      own_p1[c] = correlation_read_word[c*SCALED_WIDTH+:SCALED_WIDTH];
    end
  end

  // Sum the window energy
  always_ff @(posedge clk) begin
    if (read_valid_p2 && read_tag_p2.energy) begin
      half_p3[0] <= HALF_WIDTH'(lane_product_p2[0]) + HALF_WIDTH'(lane_product_p2[1]);
      half_p3[1] <= HALF_WIDTH'(lane_product_p2[2]) + HALF_WIDTH'(lane_product_p2[3]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_p1 <= 1'b0;
      read_valid_p2 <= 1'b0;
      half_valid_p3 <= 1'b0;
    end else if (fp_fit_flush) begin
      read_valid_p1 <= 1'b0;
      read_valid_p2 <= 1'b0;
      half_valid_p3 <= 1'b0;
    end else begin
      read_valid_p1 <= read_issue;
      read_valid_p2 <= read_valid_p1;
      half_valid_p3 <= read_valid_p2 && read_tag_p2.energy;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FIT_SCALE) begin
      window_energy_q <= '0;
    end else if (half_valid_p3) begin
      window_energy_q <= window_energy_q + WINDOW_ENERGY_WIDTH'(half_p3[0]) + WINDOW_ENERGY_WIDTH'(half_p3[1]);
    end
  end

  // Square each stored point for the search
  mnr_rx_fp_fit_square #(
      .SCALED_WIDTH(SCALED_WIDTH)
  ) u_square (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .fit_square_flush        (fp_fit_flush),
      .fit_square_write        (correlation_write),
      .fit_square_point        (read_tag_p2.point),
      .fit_square_correlation  (correlation_write_word),
      .fit_square_read_p2      (search_valid_q[2]),
      .fit_square_read_point_p2(candidate_p2.second),
      .square_fit_power_p3     (power_p3)
  );

  // Walk the candidates and look up their weights
  mnr_rx_fp_fit_walk u_walk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fit_walk_restart      (state_q == FIT_SCALE),
      .fit_walk_search       (state_q == FIT_SEARCH),
      .fit_walk_sides        (state_q == FIT_SIDES),
      .fit_walk_single_point (single_point),
      .fit_walk_pair_point   (pair_point),
      .fit_walk_pair_second  (pair_second),
      .walk_fit_last         (issue_last),
      .walk_fit_sides_last   (sides_last),
      .walk_fit_single       (candidate_p0.single),
      .walk_fit_upper        (candidate_p0.upper),
      .walk_fit_first        (candidate_p0.point),
      .walk_fit_second       (candidate_p0.second),
      .walk_fit_weight_first (weights_p0.first),
      .walk_fit_weight_second(weights_p0.second),
      .walk_fit_weight_mixed (weights_p0.mixed)
  );

  assign issue_valid = (state_q == FIT_SEARCH) || (state_q == FIT_SIDES);
  assign candidate_p0.side = (state_q == FIT_SIDES);

  // Read the weights beside the correlation
  always_ff @(posedge clk) begin
    if (issue_valid) begin
      candidate_p1 <= candidate_p0;
      weights_p1   <= weights_p0;
    end
  end

  // Hold the point of a single candidate for the pairs that follow it
  always_ff @(posedge clk) begin
    if (search_valid_q[1]) begin
      candidate_p2 <= candidate_p1;
      weights_p2   <= weights_p1;
      if (candidate_p1.single) begin
        held_q <= own_p1;
      end
    end
  end

  // Form X
  // A single candidate leaves a stale cross product in the lanes, which its
  // zero cross weight removes.
  always_comb begin
    cross_sum = '0;
    for (int c = 0; c < COMPONENTS; c++) begin
      cross_sum = cross_sum + TERM_SUM_WIDTH'(lane_product_p2[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (search_valid_q[2]) begin
      candidate_p3 <= candidate_p2;
      weights_p3 <= weights_p2;
      cross_p3 <= SCALED_WIDTH'(cross_sum >>> TERM_SHIFT);
    end
  end

  // Weight the terms
  always_ff @(posedge clk) begin
    if (search_valid_q[3]) begin
      candidate_p4 <= candidate_p3;
      term_p4[0]   <= candidate_p3.single ? PRODUCT_WIDTH'(0) : weights_p3.first * held_power_q;
      term_p4[1]   <= weights_p3.second * power_p3;
      term_p4[2]   <= weights_p3.mixed * cross_p3;
      if (candidate_p3.single) begin
        held_power_q <= power_p3;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (search_valid_q[4]) begin
      candidate_p5 <= candidate_p4;
      fit_p5 <= FIT_WIDTH'(term_p4[0]) + FIT_WIDTH'(term_p4[1]) + FIT_WIDTH'(term_p4[2]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_valid_q <= '0;
    end else if (fp_fit_flush) begin
      search_valid_q <= '0;
    end else begin
      search_valid_q <= {search_valid_q[4:1], issue_valid};
    end
  end

  // Pick the winners and finish the fit
  mnr_rx_fp_fit_decide #(
      .POWER_WIDTH        (POWER_WIDTH),
      .FIT_WIDTH          (FIT_WIDTH),
      .WINDOW_ENERGY_WIDTH(WINDOW_ENERGY_WIDTH),
      .SCALE_WIDTH        (SCALE_WIDTH)
  ) u_decide (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_decide_shift       (cfg_fit_shift),
      .fit_decide_flush       (fp_fit_flush),
      .fit_decide_clear       (state_q == FIT_SCALE),
      .fit_decide_decide      (state_q == FIT_DECIDE),
      .fit_decide_curve       (state_q == FIT_CURVE),
      .fit_decide_divide      (state_q == FIT_DIVIDE),
      .fit_decide_residual    (state_q == FIT_RESIDUAL),
      .fit_decide_publish     (state_q == FIT_DONE),
      .fit_decide_valid_p5    (search_valid_q[5]),
      .fit_decide_single_p5   (candidate_p5.single),
      .fit_decide_side_p5     (candidate_p5.side),
      .fit_decide_upper_p5    (candidate_p5.upper),
      .fit_decide_point_p5    (candidate_p5.point),
      .fit_decide_second_p5   (candidate_p5.second),
      .fit_decide_fit_p5      (fit_p5),
      .fit_decide_scale       (scale_q),
      .fit_decide_energy      (window_energy_q),
      .fit_decide_floor       (fp_fit_floor),
      .decide_fit_single_point(single_point),
      .decide_fit_pair_point  (pair_point),
      .decide_fit_pair_second (pair_second),
      .decide_fit_two_paths   (fit_fp_two_paths),
      .decide_fit_point       (fit_fp_point),
      .decide_fit_offset      (fit_fp_offset),
      .decide_fit_residual    (fit_fp_residual)
  );

  // Step through the fit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FIT_IDLE;
      read_count_q <= '0;
      read_point_q <= '0;
      read_tap_q <= '0;
      divide_step_q <= '0;
      fit_fp_done <= 1'b0;
    end else if (fp_fit_flush) begin
      state_q <= FIT_IDLE;
      read_count_q <= '0;
      read_point_q <= '0;
      read_tap_q <= '0;
      divide_step_q <= '0;
      fit_fp_done <= 1'b0;
    end else begin
      fit_fp_done <= 1'b0;
      case (state_q)
        FIT_IDLE: begin
          if (fp_fit_start) begin
            state_q <= FIT_SCALE;
          end
        end
        FIT_SCALE: begin
          read_count_q <= '0;
          read_point_q <= '0;
          read_tap_q <= '0;
          state_q <= FIT_READ;
        end
        FIT_READ: begin
          read_count_q <= read_count_q + 1'b1;
          if (!read_energy) begin
            read_tap_q <= read_tap_q + 1'b1;
            if (read_tap_q == TAP_INDEX_WIDTH'(FIT_TEMPLATE_TAPS - 1)) begin
              read_point_q <= read_point_q + 1'b1;
            end
          end
          if (read_count_q == READ_COUNT_WIDTH'(READS - 1)) begin
            state_q <= FIT_SEARCH;
          end
        end
        FIT_SEARCH: begin
          if (issue_last) begin
            state_q <= FIT_DRAIN;
          end
        end
        FIT_DRAIN: begin
          if (search_valid_q == '0) begin
            state_q <= FIT_SIDES;
          end
        end
        FIT_SIDES: begin
          if (sides_last) begin
            state_q <= FIT_SETTLE;
          end
        end
        FIT_SETTLE: begin
          if (search_valid_q == '0) begin
            state_q <= FIT_DECIDE;
          end
        end
        FIT_DECIDE: state_q <= FIT_CURVE;
        FIT_CURVE: begin
          divide_step_q <= '0;
          state_q <= FIT_DIVIDE;
        end
        FIT_DIVIDE: begin
          divide_step_q <= divide_step_q + 1'b1;
          if (divide_step_q == STEP_COUNT_WIDTH'(QUOTIENT_STEPS - 1)) begin
            state_q <= FIT_RESIDUAL;
          end
        end
        FIT_RESIDUAL: state_q <= FIT_DONE;
        FIT_DONE: begin
          fit_fp_done <= 1'b1;
          state_q <= FIT_IDLE;
        end
        default: state_q <= FIT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FIT_SCALE) begin
      scale_q <= scale;
    end
  end

endmodule
