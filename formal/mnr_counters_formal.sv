// Event counter proof

module mnr_counters_formal
  import mnr_pkg::*;
#(
    parameter int WIDTH = 3
) (
    input logic        clk,
    input logic        rst_n,
    input mnr_events_t seq_counters_events,
    input mnr_events_t seq_counters_extra_events,
    input logic        regs_counters_clear
);

  localparam logic [WIDTH-1:0] Full = '1;

  logic [NUM_COUNTERS-1:0][WIDTH-1:0] value;
  logic checking_q;
  logic [NUM_COUNTERS-1:0][WIDTH-1:0] past_value_q;
  logic [NUM_COUNTERS-1:0] past_event_q;
  logic [NUM_COUNTERS-1:0] past_extra_q;
  logic past_clear_q;

  mnr_counters #(
      .WIDTH(WIDTH)
  ) u_counters (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .seq_counters_events      (seq_counters_events),
      .seq_counters_extra_events(seq_counters_extra_events),
      .regs_counters_clear      (regs_counters_clear),
      .counters_regs_value      (value)
  );

  // Start in reset
  mnr_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Keep the previous clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q   <= 1'b0;
      past_value_q <= '0;
      past_event_q <= '0;
      past_extra_q <= '0;
      past_clear_q <= 1'b0;
    end else begin
      checking_q   <= 1'b1;
      past_value_q <= value;
      past_event_q <= seq_counters_events;
      past_extra_q <= seq_counters_extra_events;
      past_clear_q <= regs_counters_clear;
    end
  end

  // Add both events, saturating
  function automatic logic [WIDTH-1:0] stepped(input logic [WIDTH-1:0] count, input logic first,
                                               input logic second);
    logic [WIDTH+1:0] sum;
    sum = (WIDTH + 2)'(count) + (WIDTH + 2)'(first) + (WIDTH + 2)'(second);
    return sum > (WIDTH + 2)'(Full) ? Full : sum[WIDTH-1:0];
  endfunction

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    // Check clear, step and saturation
    always_comb begin
      if (checking_q) begin
        counter_cleared : assert (!past_clear_q || value[index] == '0);
        counter_stepped :
        assert (past_clear_q || value[index] == stepped(
            past_value_q[index], past_event_q[index], past_extra_q[index]
        ));
        counter_held_full :
        assert (past_clear_q || past_value_q[index] != Full || value[index] == Full);
        counter_counts_two :
        assert (past_clear_q || !(past_event_q[index] && past_extra_q[index]) ||
                past_value_q[index] >= Full - WIDTH'(1) ||
                value[index] == past_value_q[index] + WIDTH'(2));
      end
    end

    // Reach saturation through a double event
    always_comb begin
      if (checking_q) begin
        reach_two :
        cover (!past_clear_q && past_event_q[index] && past_extra_q[index] &&
                           value[index] == past_value_q[index] + WIDTH'(2));
        reach_full :
        cover (!past_clear_q && past_event_q[index] && past_extra_q[index] &&
                            past_value_q[index] == Full - WIDTH'(1) && value[index] == Full);
      end
    end
  end

endmodule
