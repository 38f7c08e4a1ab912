// Transmitter

module mnr_tx
  import mnr_pkg::*;
  import mnr_tx_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the transmit fields of the shared configuration are read here.
    input  mnr_cfg_t                            cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [2*CODE_LEN_MAX-1:0] reg_tx_code,
    input  logic           [    TIME_WIDTH-1:0] time_now,
    input  mnr_tx_arm_t                         seq_tx_arm,
    input  logic                                seq_tx_abort,
    input  logic                                dma_tx_byte_valid,
    input  logic           [               7:0] dma_tx_byte,
    output logic                                tx_dma_byte_ready,
    input  logic                                sts_tx_valid,
    input  logic                                sts_tx_bit,
    output logic                                tx_sts_ready,
    output mnr_iq8_t       [     NUM_LANES-1:0] mnr_dac_sample,
    output logic                                mnr_dac_enable,
    output mnr_tx_status_t                      tx_seq_status,
    output logic                                tx_seq_config_error,
    output logic                                tx_seq_busy
);

  // Slot to DAC port: description, polarity, window, DAC register
  localparam int TOKEN_TO_DAC_CLOCKS = 4;

  logic launch_builder_capture;
  mnr_tx_slot_t launch_builder_slot;
  logic builder_launch_stop;
  mnr_tx_impulse_t builder_shaper_impulse;
  logic shaper_seq_started;
  logic shaper_seq_done;
  logic shaper_seq_underrun;
  logic launch_seq_late;
  logic [TIME_WIDTH-1:0] launch_seq_timestamp;

  mnr_tx_launch #(
      .TOKEN_TO_DAC_CLOCKS(TOKEN_TO_DAC_CLOCKS)
  ) u_launch (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg_code_len             (cfg.code_len),
      .cfg_pre_symbols          (cfg.pre_symbols),
      .cfg_sts_pulses           (cfg.sts_pulses),
      .cfg_tx_ant_delay         (cfg.tx_ant_delay),
      .time_now                 (time_now),
      .seq_tx_arm               (seq_tx_arm),
      .seq_tx_abort             (seq_tx_abort),
      .builder_launch_stop_p1   (builder_launch_stop),
      .shaper_launch_done_q     (shaper_seq_done),
      .launch_builder_capture_p0(launch_builder_capture),
      .launch_builder_slot_p0   (launch_builder_slot),
      .launch_seq_late_q        (launch_seq_late),
      .launch_seq_config_error_q(tx_seq_config_error),
      .launch_seq_timestamp_q   (launch_seq_timestamp),
      .launch_seq_busy_q        (tx_seq_busy)
  );

  mnr_tx_builder u_builder (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg_code_len             (cfg.code_len),
      .cfg_pre_symbols          (cfg.pre_symbols),
      .cfg_sts_pulses           (cfg.sts_pulses),
      .cfg_tx_header            (cfg.tx_header[HEADER_SENT_BITS-1:0]),
      .reg_tx_code              (reg_tx_code),
      .seq_tx_abort             (seq_tx_abort),
      .launch_builder_capture_p0(launch_builder_capture),
      .launch_builder_slot_p0   (launch_builder_slot),
      .dma_tx_byte_valid        (dma_tx_byte_valid),
      .dma_tx_byte              (dma_tx_byte),
      .tx_dma_byte_ready        (tx_dma_byte_ready),
      .sts_builder_valid        (sts_tx_valid),
      .sts_builder_bit          (sts_tx_bit),
      .builder_sts_ready        (tx_sts_ready),
      .builder_launch_stop_p1   (builder_launch_stop),
      .builder_shaper_impulse_p2(builder_shaper_impulse)
  );

  mnr_tx_shaper u_shaper (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .seq_tx_abort             (seq_tx_abort),
      .builder_shaper_impulse_p0(builder_shaper_impulse),
      .mnr_dac_sample           (mnr_dac_sample),
      .mnr_dac_enable           (mnr_dac_enable),
      .shaper_seq_started_q     (shaper_seq_started),
      .shaper_seq_done_q        (shaper_seq_done),
      .shaper_seq_underrun_q    (shaper_seq_underrun)
  );

  // Collect the status for the sequencer
  always_comb begin
    tx_seq_status.started = shaper_seq_started;
    tx_seq_status.done = shaper_seq_done;
    tx_seq_status.late = launch_seq_late;
    tx_seq_status.underrun = shaper_seq_underrun;
    tx_seq_status.timestamp = launch_seq_timestamp;
  end

endmodule
