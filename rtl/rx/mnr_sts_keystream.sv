// Sequence keystream generator

module mnr_sts_keystream
  import mnr_pkg::*;
  import mnr_aes128_pkg::*;
#(
    localparam int NONCE_WIDTH = AES_BLOCK_WIDTH - COUNTER_WIDTH,
    localparam int PULSE_WIDTH = $clog2(STS_PULSES_MAX + 1),
    localparam int BIT_COUNT_WIDTH = $clog2(STS_PULSES_PER_BLOCK + 1),
    localparam int BLOCK_COUNT_WIDTH = $clog2(STS_BLOCKS_PER_MESSAGE + 1)
) (
    input logic clk,
    input logic rst_n,

    input aes_key_t                     regs_sts_key,
    input logic     [  NONCE_WIDTH-1:0] regs_sts_nonce,
    input logic     [COUNTER_WIDTH-1:0] regs_sts_counter,

    input logic seq_sts_capture,
    input logic seq_sts_abort,

    input  logic                   client_sts_ready,
    output logic                   sts_client_valid,
    output logic                   sts_client_bit,
    output logic [PULSE_WIDTH-1:0] sts_client_pulse
);

  logic                                  active_q;
  aes_key_t                              key_q;
  logic       [         NONCE_WIDTH-1:0] nonce_q;
  logic       [       COUNTER_WIDTH-1:0] counter_q;
  logic       [   BLOCK_COUNT_WIDTH-1:0] blocks_q;
  logic                                  held_q;
  logic       [     BIT_COUNT_WIDTH-1:0] remaining_q;
  logic       [STS_PULSES_PER_BLOCK-1:0] bits_q;
  logic       [         PULSE_WIDTH-1:0] pulse_q;

  logic                                  restart;
  logic                                  take;
  logic                                  result_ready;
  logic                                  emptying;
  logic                                  load;
  logic                                  more_blocks;
  logic                                  start;
  logic                                  aes_busy;
  logic                                  aes_done;
  aes_block_t                            aes_block;

  // Decide loads and block starts
  assign restart = seq_sts_capture || seq_sts_abort;
  assign take = sts_client_valid && client_sts_ready;
  assign result_ready = aes_done || held_q;
  assign emptying = (remaining_q == '0) || ((remaining_q == BIT_COUNT_WIDTH'(1)) && take);
  assign load = active_q && !restart && result_ready && emptying;
  assign more_blocks = (blocks_q != BLOCK_COUNT_WIDTH'(STS_BLOCKS_PER_MESSAGE));

  // Start a block only once the finished one has been loaded, because the
  // state register of the core is its only copy.
  assign start = active_q && !restart && !aes_busy && more_blocks && (!result_ready || load);

  // Capture key and nonce
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q   <= '0;
      nonce_q <= '0;
    end else if (seq_sts_capture) begin
      key_q   <= regs_sts_key;
      nonce_q <= regs_sts_nonce;
    end
  end

  // Step the counter per block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else if (seq_sts_capture) begin
      counter_q <= regs_sts_counter;
    end else if (start) begin
      counter_q <= counter_q + COUNTER_WIDTH'(1);
    end
  end

  // Track the frame. An abort wins over a capture in the same clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (restart) begin
      active_q <= !seq_sts_abort;
    end
  end

  // Count blocks started
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks_q <= '0;
    end else if (restart) begin
      blocks_q <= '0;
    end else if (start) begin
      blocks_q <= blocks_q + BLOCK_COUNT_WIDTH'(1);
    end
  end

  // Hold a finished block in the core
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (restart || load) begin
      held_q <= 1'b0;
    end else if (aes_done) begin
      held_q <= 1'b1;
    end
  end

  // Shift bits out, most significant first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q <= '0;
    end else if (restart) begin
      remaining_q <= '0;
    end else if (load) begin
      remaining_q <= BIT_COUNT_WIDTH'(STS_PULSES_PER_BLOCK);
    end else if (take) begin
      remaining_q <= remaining_q - BIT_COUNT_WIDTH'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      bits_q <= aes_block;
    end else if (take) begin
      bits_q <= {bits_q[STS_PULSES_PER_BLOCK-2:0], 1'b0};
    end
  end

  // Count pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_q <= '0;
    end else if (restart) begin
      pulse_q <= '0;
    end else if (take) begin
      pulse_q <= pulse_q + PULSE_WIDTH'(1);
    end
  end

  // Encrypt the nonce and the big-endian counter
  mnr_aes128 u_aes (
      .clk             (clk),
      .rst_n           (rst_n),
      .client_aes_start(start),
      .client_aes_abort(restart),
      .client_aes_key  (key_q),
      .client_aes_block({nonce_q, counter_q}),
      .aes_client_busy (aes_busy),
      .aes_client_done (aes_done),
      .aes_client_block(aes_block)
  );

  assign sts_client_valid = (remaining_q != '0);
  assign sts_client_bit   = bits_q[STS_PULSES_PER_BLOCK-1];
  assign sts_client_pulse = pulse_q;

endmodule
