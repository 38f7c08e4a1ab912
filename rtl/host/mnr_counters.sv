// Event counters

module mnr_counters
  import mnr_pkg::*;
#(
    parameter  int WIDTH      = COUNTER_WIDTH,
    localparam int STEP_WIDTH = 2
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  mnr_events_t                               seq_counters_events,
    input  mnr_events_t                               seq_counters_extra_events,
    input  logic                                      regs_counters_clear,
    output logic        [NUM_COUNTERS-1:0][WIDTH-1:0] counters_regs_value
);

  logic [NUM_COUNTERS-1:0] event_p0;
  logic [NUM_COUNTERS-1:0] extra_event_p0;
  logic [NUM_COUNTERS-1:0][WIDTH-1:0] count_q;

  assign event_p0 = seq_counters_events;
  assign extra_event_p0 = seq_counters_extra_events;

  // Add both event inputs, saturating, with the clear first
  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    logic [STEP_WIDTH-1:0] step_p0;
    logic [WIDTH:0] sum_p0;
    logic full_p0;
    logic enable_p0;

    assign step_p0 = STEP_WIDTH'(event_p0[index]) + STEP_WIDTH'(extra_event_p0[index]);
    assign sum_p0 = (WIDTH + 1)'(count_q[index]) + (WIDTH + 1)'(step_p0);
    assign full_p0 = &count_q[index];
    assign enable_p0 = regs_counters_clear || (step_p0 != '0 && !full_p0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[index] <= '0;
      end else if (enable_p0) begin
        count_q[index] <= regs_counters_clear ? '0 : sum_p0[WIDTH] ? '1 : sum_p0[WIDTH-1:0];
      end
    end
  end

  assign counters_regs_value = count_q;

endmodule
