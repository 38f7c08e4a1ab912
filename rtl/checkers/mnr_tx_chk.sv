// Transmitter port checks

module mnr_tx_chk
  import mnr_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic     [TIME_WIDTH-1:0] time_now,
    input logic                      seq_tx_arm,
    input logic                      seq_tx_abort,
    input logic                      dma_tx_byte_valid,
    input logic     [           7:0] dma_tx_byte,
    input logic                      tx_dma_byte_ready,
    input logic                      sts_tx_valid,
    input logic                      tx_sts_ready,
    input mnr_iq8_t [ NUM_LANES-1:0] mnr_dac_sample,
    input logic                      mnr_dac_enable,
    input logic                      tx_seq_started,
    input logic                      tx_seq_done,
    input logic                      tx_seq_late,
    input logic                      tx_seq_underrun,
    input logic                      tx_seq_config_error,
    input logic                      tx_seq_busy
);

  logic checking_q;

  // Gate the checks with a flop so that reset is only used asynchronously
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!checking_q);

  // Arming and time base
  arm_when_idle :
  assert property (seq_tx_arm |-> !tx_seq_busy)
  else $error("mnr_tx_chk: arm while busy");

  time_base_steps :
  assert property (tx_seq_busy |=> !tx_seq_busy || time_now == $past(
      time_now
  ) + TIME_WIDTH'(UNITS_PER_CLOCK))
  else $error("mnr_tx_chk: time base did not advance by one clock");

  // Byte stream handshake
  ready_only_busy :
  assert property (tx_dma_byte_ready |-> tx_seq_busy)
  else $error("mnr_tx_chk: byte ready while idle");

  ready_single :
  assert property (tx_dma_byte_ready |=> !tx_dma_byte_ready)
  else $error("mnr_tx_chk: byte ready on two clocks in a row");

  byte_held :
  assert property (tx_seq_busy && !seq_tx_abort && dma_tx_byte_valid && !tx_dma_byte_ready |=>
      !tx_seq_busy || (dma_tx_byte_valid && $stable(
      dma_tx_byte
  )))
  else $error("mnr_tx_chk: byte withdrawn before it was taken");

  // Keystream bits
  sts_bit_on_time :
  assert property (tx_sts_ready |-> sts_tx_valid)
  else $error("mnr_tx_chk: keystream bit missing when a sequence pulse needed it");

  sts_ready_busy :
  assert property (tx_sts_ready |-> tx_seq_busy)
  else $error("mnr_tx_chk: keystream bit taken while idle");

  // DAC port
  dac_zero_idle :
  assert property (!mnr_dac_enable |-> mnr_dac_sample == '0)
  else $error("mnr_tx_chk: DAC sample while disabled");

  dac_q_zero :
  assert property (mnr_dac_sample[0].q == '0 && mnr_dac_sample[1].q == '0 &&
      mnr_dac_sample[2].q == '0)
  else $error("mnr_tx_chk: DAC Q not zero");

  enable_busy :
  assert property (mnr_dac_enable |-> tx_seq_busy)
  else $error("mnr_tx_chk: DAC enabled while idle");

  // Status pulses
  started_at_rise :
  assert property (tx_seq_started |-> mnr_dac_enable && !$past(mnr_dac_enable))
  else $error("mnr_tx_chk: started away from the enable rise");

  done_at_fall :
  assert property (tx_seq_done |-> !mnr_dac_enable && $past(mnr_dac_enable))
  else $error("mnr_tx_chk: done away from the enable fall");

  underrun_ends :
  assert property (tx_seq_underrun |-> tx_seq_done)
  else $error("mnr_tx_chk: underrun without done");

  refusal_idle :
  assert property (tx_seq_late || tx_seq_config_error |-> !tx_seq_busy)
  else $error("mnr_tx_chk: refused arm left the transmitter busy");

  refusal_single :
  assert property (!(tx_seq_late && tx_seq_config_error))
  else $error("mnr_tx_chk: late and configuration error together");

  // Abort
  abort_idle :
  assert property (seq_tx_abort |=> !tx_seq_busy && !mnr_dac_enable && mnr_dac_sample == '0)
  else $error("mnr_tx_chk: abort did not return to idle");

  // Note a wrap of the time base between arming and the launch
  logic wrapped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrapped_q <= 1'b0;
    end else if (seq_tx_arm) begin
      wrapped_q <= 1'b0;
    end else if (tx_seq_busy && time_now < TIME_WIDTH'(UNITS_PER_CLOCK)) begin
      wrapped_q <= 1'b1;
    end
  end

  // Cover a launch across the wrap
  c_launch_across_wrap :
  cover property (tx_seq_started && wrapped_q);

endmodule

bind mnr_tx mnr_tx_chk u_mnr_tx_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .time_now           (time_now),
    .seq_tx_arm         (seq_tx_arm.arm),
    .seq_tx_abort       (seq_tx_abort),
    .dma_tx_byte_valid  (dma_tx_byte_valid),
    .dma_tx_byte        (dma_tx_byte),
    .tx_dma_byte_ready  (tx_dma_byte_ready),
    .sts_tx_valid       (sts_tx_valid),
    .tx_sts_ready       (tx_sts_ready),
    .mnr_dac_sample     (mnr_dac_sample),
    .mnr_dac_enable     (mnr_dac_enable),
    .tx_seq_started     (tx_seq_status.started),
    .tx_seq_done        (tx_seq_status.done),
    .tx_seq_late        (tx_seq_status.late),
    .tx_seq_underrun    (tx_seq_status.underrun),
    .tx_seq_config_error(tx_seq_config_error),
    .tx_seq_busy        (tx_seq_busy)
);
