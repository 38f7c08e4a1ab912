// Transmit pulse shaper

module mnr_tx_shaper
  import mnr_pkg::*;
  import mnr_tx_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            seq_tx_abort,
    input  mnr_tx_impulse_t                 builder_shaper_impulse_p0,
    output mnr_iq8_t        [NUM_LANES-1:0] mnr_dac_sample,
    output logic                            mnr_dac_enable,
    output logic                            shaper_seq_started_q,
    output logic                            shaper_seq_done_q,
    output logic                            shaper_seq_underrun_q
);

  // Window of the newest clock and the two before it
  localparam int HISTORY_CLOCKS = (PULSE_TAPS - 1 + NUM_LANES - 1) / NUM_LANES;
  localparam int WINDOW_SAMPLES = NUM_LANES * (HISTORY_CLOCKS + 1);
  localparam int NEWEST_BASE = NUM_LANES * HISTORY_CLOCKS;
  localparam logic signed [DAC_WIDTH-1:0] PULSE_SHAPE[PULSE_TAPS] = '{-8, 0, 38, 63, 38, 0, -8};

  mnr_tx_pulse_t [WINDOW_SAMPLES-1:0] window_p1;
  mnr_tx_pulse_t [NUM_LANES-1:0] placed;
  logic slot_p1;
  logic first_p1;
  logic stop_p1;
  logic underrun_p1;
  logic [LANE_WIDTH-1:0] lane_p1;
  logic frame_q;
  logic end_pending_q;
  logic underrun_pending_q;
  logic frame_open;
  logic stop_now;
  logic stop_before_lane0;
  logic enable_next;
  logic signed [DAC_WIDTH-1:0] shaped[NUM_LANES];

  // Put the pulse on its lane
  always_comb begin
    placed = '0;
    if (builder_shaper_impulse_p0.valid && !builder_shaper_impulse_p0.stop) begin
      placed[builder_shaper_impulse_p0.lane] = builder_shaper_impulse_p0.pulse;
    end
  end

  // Shift the impulse window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_p1 <= '0;
      slot_p1 <= 1'b0;
      first_p1 <= 1'b0;
      stop_p1 <= 1'b0;
      underrun_p1 <= 1'b0;
      lane_p1 <= '0;
    end else if (seq_tx_abort) begin
      window_p1 <= '0;
      slot_p1 <= 1'b0;
      first_p1 <= 1'b0;
      stop_p1 <= 1'b0;
      underrun_p1 <= 1'b0;
      lane_p1 <= '0;
    end else begin
      window_p1 <= {placed, window_p1[WINDOW_SAMPLES-1:NUM_LANES]};
      slot_p1 <= builder_shaper_impulse_p0.valid;
      first_p1 <= builder_shaper_impulse_p0.first;
      stop_p1 <= builder_shaper_impulse_p0.stop;
      underrun_p1 <= builder_shaper_impulse_p0.underrun;
      lane_p1 <= builder_shaper_impulse_p0.lane;
    end
  end

  // Sum the taps of each lane
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      shaped[lane] = '0;
      for (int tap = 0; tap < PULSE_TAPS; tap++) begin
        if (window_p1[NEWEST_BASE+lane-tap].active) begin
          shaped[lane] = window_p1[NEWEST_BASE+lane-tap].negative ?
              shaped[lane] - PULSE_SHAPE[tap] : shaped[lane] + PULSE_SHAPE[tap];
        end
      end
    end
  end

  // Track the frame on the DAC port
  assign stop_now = slot_p1 && stop_p1;
  assign stop_before_lane0 = stop_now && (lane_p1 == '0);
  assign frame_open = frame_q || (slot_p1 && first_p1);
  assign enable_next = frame_open && !stop_before_lane0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= 1'b0;
      end_pending_q <= 1'b0;
      underrun_pending_q <= 1'b0;
    end else if (seq_tx_abort) begin
      frame_q <= 1'b0;
      end_pending_q <= 1'b0;
      underrun_pending_q <= 1'b0;
    end else begin
      frame_q <= frame_open && !stop_now;
      end_pending_q <= stop_now && !stop_before_lane0;
      underrun_pending_q <= stop_now && !stop_before_lane0 && underrun_p1;
    end
  end

  // Drive the DAC port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnr_dac_sample <= '0;
      mnr_dac_enable <= 1'b0;
    end else if (seq_tx_abort) begin
      mnr_dac_sample <= '0;
      mnr_dac_enable <= 1'b0;
    end else begin
      mnr_dac_enable <= enable_next;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        mnr_dac_sample[lane].i <= enable_next ? shaped[lane] : '0;
        mnr_dac_sample[lane].q <= '0;
      end
    end
  end

  // Report the start and the end of the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shaper_seq_started_q <= 1'b0;
      shaper_seq_done_q <= 1'b0;
      shaper_seq_underrun_q <= 1'b0;
    end else if (seq_tx_abort) begin
      shaper_seq_started_q <= 1'b0;
      shaper_seq_done_q <= 1'b0;
      shaper_seq_underrun_q <= 1'b0;
    end else begin
      shaper_seq_started_q <= slot_p1 && first_p1;
      shaper_seq_done_q <= stop_before_lane0 || end_pending_q;
      shaper_seq_underrun_q <= (stop_before_lane0 && underrun_p1) || underrun_pending_q;
    end
  end

endmodule
