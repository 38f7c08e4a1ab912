// Notch search FFT

module mnr_rx_notch_fft
  import mnr_rx_notch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          search_fft_restart,
    input logic          search_fft_advance,
    input mnr_notch_iq_t search_fft_sample,

    output logic signed [NOTCH_FFT_WIDTH-1:0] fft_search_i_q,
    output logic signed [NOTCH_FFT_WIDTH-1:0] fft_search_q_q
);

  localparam int STAGES = NOTCH_FFT_LOG2;
  localparam int STAGE_REGISTERS = 2;

  // Advances before the first sample of a block reaches a stage
  function automatic int stage_lead(input int stage);
    int lead = 0;
    for (int earlier = 0; earlier < stage; earlier++) begin
      lead += (NOTCH_FFT_POINTS >> (earlier + 1)) + STAGE_REGISTERS;
    end
    return lead;
  endfunction

  // Count of a stage at the restart, so that the first sample finds it at zero
  function automatic int stage_start(input int stage);
    int span = NOTCH_FFT_POINTS >> stage;
    return (span - stage_lead(stage) % span) % span;
  endfunction

  logic signed [NOTCH_FFT_WIDTH-1:0] chain_i[STAGES+1];
  logic signed [NOTCH_FFT_WIDTH-1:0] chain_q[STAGES+1];

  assign chain_i[0] = NOTCH_FFT_WIDTH'(search_fft_sample.i) <<< NOTCH_FFT_LIFT;
  assign chain_q[0] = NOTCH_FFT_WIDTH'(search_fft_sample.q) <<< NOTCH_FFT_LIFT;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    mnr_rx_notch_fft_stage #(
        .STAGE(stage),
        .START(stage_start(stage))
    ) u_stage (
        .clk              (clk),
        .rst_n            (rst_n),
        .fft_stage_restart(search_fft_restart),
        .fft_stage_advance(search_fft_advance),
        .fft_stage_i      (chain_i[stage]),
        .fft_stage_q      (chain_q[stage]),
        .stage_fft_i_q    (chain_i[stage+1]),
        .stage_fft_q_q    (chain_q[stage+1])
    );
  end

  assign fft_search_i_q = chain_i[STAGES];
  assign fft_search_q_q = chain_q[STAGES];

endmodule
