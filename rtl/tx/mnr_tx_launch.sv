// Transmit launch control

module mnr_tx_launch
  import mnr_pkg::*;
  import mnr_tx_pkg::*;
#(
    parameter int TOKEN_TO_DAC_CLOCKS = 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic         [    CODE_LEN_WIDTH-1:0] cfg_code_len,
    input  logic         [SYMBOL_COUNT_WIDTH-1:0] cfg_pre_symbols,
    input  logic         [SYMBOL_COUNT_WIDTH-1:0] cfg_sts_pulses,
    input  logic         [                  15:0] cfg_tx_ant_delay,
    input  logic         [        TIME_WIDTH-1:0] time_now,
    input  mnr_tx_arm_t                           seq_tx_arm,
    input  logic                                  seq_tx_abort,
    input  logic                                  builder_launch_stop_p1,
    input  logic                                  shaper_launch_done_q,
    output logic                                  launch_builder_capture_p0,
    output mnr_tx_slot_t                          launch_builder_slot_p0,
    output logic                                  launch_seq_late_q,
    output logic                                  launch_seq_config_error_q,
    output logic         [        TIME_WIDTH-1:0] launch_seq_timestamp_q,
    output logic                                  launch_seq_busy_q
);

  localparam int LATE_UNITS_VALUE = UNITS_PER_CLOCK * TX_LEAD_CLOCKS;
  localparam int START_UNITS_VALUE = LATE_UNITS_VALUE + UNITS_PER_CLOCK;
  localparam logic signed [TIME_WIDTH-1:0] LATE_UNITS = TIME_WIDTH'(LATE_UNITS_VALUE);
  localparam logic signed [TIME_WIDTH-1:0] START_UNITS = TIME_WIDTH'(START_UNITS_VALUE);
  localparam int LANE_MSB = UNIT_FRACTION_WIDTH + LANE_WIDTH - 1;
  localparam int LEAD_WAIT_CLOCKS = TX_LEAD_CLOCKS - TOKEN_TO_DAC_CLOCKS - 1;
  localparam int LEAD_COUNT_WIDTH = $clog2(TX_LEAD_CLOCKS);
  localparam int SPAN_WIDTH = CODE_LEN_WIDTH + SYMBOL_COUNT_WIDTH + 1;
  localparam int SPAN_SHIFT = $clog2(UNITS_PER_SAMPLE * SAMPLES_PER_ELEMENT);
  localparam int TIMESTAMP_STAGES = 2;
  localparam int STS_STEP_WIDTH = $clog2(STS_PULSES_PER_BLOCK);

  typedef enum logic [2:0] {
    LAUNCH_IDLE,
    LAUNCH_WAIT,
    LAUNCH_LEAD,
    LAUNCH_PLACE,
    LAUNCH_DRAIN
  } launch_state_t;

  launch_state_t state_q;
  launch_state_t state_next;
  logic [TIME_WIDTH-1:0] launch_q;
  logic [TIME_WIDTH-1:0] arm_launch;
  logic [TIME_WIDTH-1:0] launch_select;
  logic signed [TIME_WIDTH-1:0] difference;
  logic [LANE_WIDTH-1:0] lead_lane;
  logic late_now;
  logic near_now;
  logic config_bad;
  logic arm_seen;
  logic fire;
  logic [LEAD_COUNT_WIDTH-1:0] lead_count_q;
  logic [LANE_WIDTH-1:0] lane_q;
  logic [SLOT_PHASE_WIDTH-1:0] phase_q;
  logic [SLOT_PHASE_WIDTH-1:0] phase_next;
  logic [SLOT_PHASE_WIDTH-1:0] phase_lane;
  logic first_slot;
  logic [SPAN_WIDTH-1:0] span_q;
  logic [15:0] ant_delay_q;
  logic [TIME_WIDTH-1:0] partial_q;
  logic [TIMESTAMP_STAGES-1:0] stamp_valid_q;

  // Compare the launch time with the time base
  assign arm_launch = {
    seq_tx_arm.launch_time[TIME_WIDTH-1:UNIT_FRACTION_WIDTH], UNIT_FRACTION_WIDTH'(0)
  };
  assign launch_select = (state_q == LAUNCH_IDLE) ? arm_launch : launch_q;
  assign difference = time_diff(launch_select, time_now);
  assign late_now = difference < LATE_UNITS;
  assign near_now = difference < START_UNITS;

  // Take the lane from the sample bits, both operands being sample aligned
  assign lead_lane = difference[LANE_MSB:UNIT_FRACTION_WIDTH] -
      LATE_UNITS[LANE_MSB:UNIT_FRACTION_WIDTH];

  // Refuse a configuration outside the air format
  assign config_bad = (cfg_sts_pulses[STS_STEP_WIDTH-1:0] != '0) ||
      (cfg_sts_pulses > SYMBOL_COUNT_WIDTH'(STS_PULSES_MAX)) ||
      (cfg_code_len < CODE_LEN_WIDTH'(CODE_LEN_MIN)) ||
      (cfg_pre_symbols < SYMBOL_COUNT_WIDTH'(PRE_SYMBOLS_MIN)) ||
      (cfg_pre_symbols > SYMBOL_COUNT_WIDTH'(PRE_SYMBOLS_MAX));

  // Accept an arm only when idle and not aborted
  assign arm_seen = seq_tx_arm.arm && (state_q == LAUNCH_IDLE) && !seq_tx_abort;
  assign launch_builder_capture_p0 = arm_seen && !config_bad && !late_now;
  assign fire = (launch_builder_capture_p0 || (state_q == LAUNCH_WAIT)) && near_now;

  // Place the first slot on the launch lane, then every eighth sample
  assign first_slot = (state_q == LAUNCH_LEAD) && (lead_count_q == '0);
  assign phase_lane = SLOT_PHASE_WIDTH'(0) - phase_q;

  always_comb begin
    launch_builder_slot_p0 = '0;
    phase_next = phase_q + SLOT_PHASE_WIDTH'(NUM_LANES);
    if (first_slot) begin
      launch_builder_slot_p0.valid = 1'b1;
      launch_builder_slot_p0.first = 1'b1;
      launch_builder_slot_p0.lane = lane_q;
      phase_next = SLOT_PHASE_WIDTH'(NUM_LANES) - SLOT_PHASE_WIDTH'(lane_q);
    end else if (state_q == LAUNCH_PLACE) begin
      launch_builder_slot_p0.valid = phase_lane < SLOT_PHASE_WIDTH'(NUM_LANES);
      launch_builder_slot_p0.lane  = phase_lane[LANE_WIDTH-1:0];
    end
  end

  // Step the launch state
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      LAUNCH_IDLE: begin
        if (launch_builder_capture_p0) begin
          state_next = near_now ? LAUNCH_LEAD : LAUNCH_WAIT;
        end
      end
      LAUNCH_WAIT: begin
        if (near_now) begin
          state_next = LAUNCH_LEAD;
        end
      end
      LAUNCH_LEAD: begin
        if (first_slot) begin
          state_next = LAUNCH_PLACE;
        end
      end
      LAUNCH_PLACE: begin
        if (builder_launch_stop_p1) begin
          state_next = LAUNCH_DRAIN;
        end
      end
      LAUNCH_DRAIN: begin
        if (shaper_launch_done_q) begin
          state_next = LAUNCH_IDLE;
        end
      end
      default: state_next = LAUNCH_IDLE;
    endcase
    if (seq_tx_abort) begin
      state_next = LAUNCH_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LAUNCH_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  // Hold the launch time and lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_q <= '0;
    end else if (launch_builder_capture_p0) begin
      launch_q <= launch_select;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q <= '0;
    end else if (fire) begin
      lane_q <= lead_lane;
    end
  end

  // Count out the rest of the lead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_count_q <= '0;
    end else if (fire) begin
      lead_count_q <= LEAD_COUNT_WIDTH'(LEAD_WAIT_CLOCKS);
    end else if (state_q == LAUNCH_LEAD && lead_count_q != '0) begin
      lead_count_q <= lead_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (first_slot || state_q == LAUNCH_PLACE) begin
      phase_q <= phase_next;
    end
  end

  // Report refused arms
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_seq_late_q <= 1'b0;
      launch_seq_config_error_q <= 1'b0;
    end else begin
      launch_seq_late_q <= arm_seen && !config_bad && late_now;
      launch_seq_config_error_q <= arm_seen && config_bad;
    end
  end

  assign launch_seq_busy_q = state_q != LAUNCH_IDLE;

  // Compute the timestamp from the captured settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_q <= '0;
      ant_delay_q <= '0;
    end else if (launch_builder_capture_p0) begin
      span_q <= SPAN_WIDTH'(cfg_code_len) * SPAN_WIDTH'(cfg_pre_symbols + DELIM_SYMBOLS);
      ant_delay_q <= cfg_tx_ant_delay;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_valid_q <= '0;
    end else begin
      stamp_valid_q <= {stamp_valid_q[TIMESTAMP_STAGES-2:0], launch_builder_capture_p0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_q <= '0;
    end else if (stamp_valid_q[0]) begin
      partial_q <= launch_q + (TIME_WIDTH'(span_q) << SPAN_SHIFT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_seq_timestamp_q <= '0;
    end else if (stamp_valid_q[1]) begin
      launch_seq_timestamp_q <= partial_q + TIME_WIDTH'(PULSE_GROUP_DELAY_UNITS) +
          TIME_WIDTH'(ant_delay_q);
    end
  end

endmodule
