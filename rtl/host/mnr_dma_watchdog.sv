// DMA bus wait watchdog

module mnr_dma_watchdog #(
    parameter int TIMEOUT_WIDTH = 16
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     client_watchdog_open,
    input  logic                     client_watchdog_waiting,
    input  logic                     client_watchdog_progress,
    input  logic [TIMEOUT_WIDTH-1:0] cfg_watchdog_timeout,
    output logic                     watchdog_client_expire
);

  logic [TIMEOUT_WIDTH-1:0] stall_count_q;
  logic [TIMEOUT_WIDTH-1:0] stall_limit;
  logic stalled;

  // A timeout of zero acts as one, so every wait stays bounded
  assign stall_limit = (cfg_watchdog_timeout == '0) ? '0 : cfg_watchdog_timeout - 1'b1;

  assign stalled = client_watchdog_open && client_watchdog_waiting && !client_watchdog_progress;
  assign watchdog_client_expire = stalled && stall_count_q >= stall_limit;

  // Count clocks without progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_count_q <= '0;
    end else if (stalled && !watchdog_client_expire) begin
      stall_count_q <= stall_count_q + 1'b1;
    end else begin
      stall_count_q <= '0;
    end
  end

endmodule
