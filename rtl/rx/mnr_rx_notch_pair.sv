// Two cascaded notches and their search engine

module mnr_rx_notch_pair
  import mnr_pkg::*;
  import mnr_rx_notch_pkg::*;
#(
    parameter int NOTCHES = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input mnr_notch_cfg_t [1:0] cfg,

    input logic                          cond_pair_enable_p0,
    input logic                          cond_pair_freeze,
    input logic          [NUM_LANES-1:0] cond_pair_valid_p0,
    input mnr_notch_iq_t [NUM_LANES-1:0] cond_pair_sample_p0,

    output logic          [NUM_LANES-1:0] pair_cond_valid_p14,
    output mnr_notch_iq_t [NUM_LANES-1:0] pair_cond_sample_p14,
    output logic                          pair_cond_restart_q,

    output logic [1:0]                            pair_host_found_q,
    output logic [1:0][NOTCH_FREQUENCY_WIDTH-1:0] pair_host_frequency_q
);

  // Enable of the second notch, one notch latency later
  logic [NOTCH_LATENCY:1] enable_p;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_p <= '0;
    end else begin
      enable_p <= {enable_p[NOTCH_LATENCY-1:1], cond_pair_enable_p0};
    end
  end

  // Count the clocks for which the first notch has held its tone
  // The first notch takes about a hundred clocks to settle on a new tone, and a window for the
  // second notch that overlaps that settling would find the same tone again.
  logic [NOTCH_HOLD_LOG2:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (!pair_host_found_q[0]) begin
      held_q <= '0;
    end else if (!held_q[NOTCH_HOLD_LOG2]) begin
      held_q <= held_q + 1'b1;
    end
  end

  // Notches
  logic [NUM_LANES-1:0] middle_valid;
  mnr_notch_iq_t [NUM_LANES-1:0] middle_sample;
  logic [1:0] restart, find;
  logic first_find;
  // The search reads the record flag of the first notch and the state of the second.
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] open_record, open_state;
  // verilator lint_on UNUSEDSIGNAL
  logic [NOTCH_FFT_LOG2-1:0] bin;

  mnr_rx_notch u_first (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg[0]),
      .cond_notch_enable_p0  (cond_pair_enable_p0),
      .cond_notch_freeze_p0  (cond_pair_freeze),
      .cond_notch_valid_p0   (cond_pair_valid_p0),
      .cond_notch_sample_p0  (cond_pair_sample_p0),
      .search_notch_find_q   (first_find),
      .search_notch_bin_q    (bin),
      .notch_cond_valid_p7   (middle_valid),
      .notch_cond_sample_p7  (middle_sample),
      .notch_search_open_p7  (open_record[0]),
      .notch_search_open_q   (open_state[0]),
      .notch_cond_restart_q  (restart[0]),
      .notch_host_found_q    (pair_host_found_q[0]),
      .notch_host_frequency_q(pair_host_frequency_q[0])
  );

  // The layout runs of the conditioning unit build it with one notch to save time
  if (NOTCHES > 1) begin : g_second
    mnr_rx_notch u_second (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .cfg                   (cfg[1]),
        .cond_notch_enable_p0  (enable_p[NOTCH_LATENCY]),
        .cond_notch_freeze_p0  (cond_pair_freeze),
        .cond_notch_valid_p0   (middle_valid),
        .cond_notch_sample_p0  (middle_sample),
        .search_notch_find_q   (find[1]),
        .search_notch_bin_q    (bin),
        .notch_cond_valid_p7   (pair_cond_valid_p14),
        .notch_cond_sample_p7  (pair_cond_sample_p14),
        .notch_search_open_p7  (open_record[1]),
        .notch_search_open_q   (open_state[1]),
        .notch_cond_restart_q  (restart[1]),
        .notch_host_found_q    (pair_host_found_q[1]),
        .notch_host_frequency_q(pair_host_frequency_q[1])
    );
  end else begin : g_single
    assign pair_cond_valid_p14 = middle_valid;
    assign pair_cond_sample_p14 = middle_sample;
    assign open_record[1] = 1'b0;
    assign open_state[1] = 1'b0;
    assign restart[1] = 1'b0;
    assign pair_host_found_q[1] = 1'b0;
    assign pair_host_frequency_q[1] = '0;
  end

  assign pair_cond_restart_q = |restart;

  // Drop a find that the engine made before it saw the last low enable
  // The engine runs NOTCH_LATENCY clocks behind the first notch, so for that long after a
  // restart of the first notch its decisions still come from the records of the old run.
  assign first_find = find[0] && (&enable_p);

  // Pick the notch that the search serves for the record entering the second notch
  // A searching first notch passes its input unchanged, so both notches search on these records.
  logic [1:0] target;

  always_comb begin
    target = '0;
    if (open_record[0]) begin
      target[0] = 1'b1;
    end else if (open_state[1] && (held_q[NOTCH_HOLD_LOG2] || !cfg[0].enable)) begin
      target[1] = 1'b1;
    end
  end

  mnr_rx_notch_search u_search (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pair_search_find_level(cfg[0].find_level),
      .pair_search_enable_p0 (enable_p[NOTCH_LATENCY]),
      .pair_search_valid_p0  (&middle_valid),
      .pair_search_target_p0 (target),
      .pair_search_sample_p0 (middle_sample),
      .search_pair_find_q    (find),
      .search_pair_bin_q     (bin)
  );

endmodule
