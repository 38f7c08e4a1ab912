// Event counters

module mnr_counters
  import mnr_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  mnr_events_t                                       seq_counters_events,
    input  logic                                              regs_counters_clear,
    output logic        [NUM_COUNTERS-1:0][COUNTER_WIDTH-1:0] counters_regs_value
);

  logic [NUM_COUNTERS-1:0] event_p0;
  logic [NUM_COUNTERS-1:0][COUNTER_WIDTH-1:0] count_q;

  assign event_p0 = seq_counters_events;

  // Saturating counters, clear wins over a same-clock event
  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    logic full_p0;
    logic enable_p0;

    assign full_p0   = &count_q[index];
    assign enable_p0 = regs_counters_clear || (event_p0[index] && !full_p0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[index] <= '0;
      end else if (enable_p0) begin
        count_q[index] <= regs_counters_clear ? '0 : count_q[index] + 1'b1;
      end
    end
  end

  assign counters_regs_value = count_q;

endmodule
