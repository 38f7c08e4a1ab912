// AES-128 encryption core

module mnr_aes128
  import mnr_aes128_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       client_aes_start,
    input logic       client_aes_abort,
    input aes_key_t   client_aes_key,
    input aes_block_t client_aes_block,

    output logic       aes_client_busy,
    output logic       aes_client_done,
    output aes_block_t aes_client_block
);

  typedef enum logic [1:0] {
    AES_IDLE,
    AES_SUBSTITUTE,
    AES_MIX
  } aes_phase_t;

  aes_phase_t                       phase_q;
  logic       [AES_ROUND_WIDTH-1:0] round_q;
  aes_byte_t                        round_constant_q;
  logic                             done_q;
  aes_block_t                       state_q;
  aes_key_t                         round_key_q;
  aes_word_t                        key_word_q;

  logic                             start;
  logic                             last_round;
  aes_key_t                         next_key;
  aes_block_t                       shifted;
  aes_block_t                       mixed;

  assign start = client_aes_start && !client_aes_abort && (phase_q == AES_IDLE);
  assign last_round = (round_q == AES_ROUND_WIDTH'(AES_ROUNDS));

  // Step through the rounds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= AES_IDLE;
    end else if (client_aes_abort) begin
      phase_q <= AES_IDLE;
    end else begin
      unique case (phase_q)
        AES_IDLE: phase_q <= start ? AES_SUBSTITUTE : AES_IDLE;
        AES_SUBSTITUTE: phase_q <= AES_MIX;
        AES_MIX: phase_q <= last_round ? AES_IDLE : AES_SUBSTITUTE;
        default: phase_q <= AES_IDLE;
      endcase
    end
  end

  // Count rounds and double the round constant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_q          <= '0;
      round_constant_q <= '0;
    end else if (start) begin
      round_q          <= AES_ROUND_WIDTH'(1);
      round_constant_q <= FIRST_ROUND_CONSTANT;
    end else if (phase_q == AES_MIX) begin
      round_q          <= round_q + AES_ROUND_WIDTH'(1);
      round_constant_q <= xtime(round_constant_q);
    end
  end

  // Flag the end of the last round
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= (phase_q == AES_MIX) && last_round && !client_aes_abort;
    end
  end

  // Form the next round key and the round output
  assign next_key = expand_key(round_key_q, key_word_q);
  assign shifted  = shift_rows(state_q);
  assign mixed    = last_round ? shifted : mix_columns(shifted);

  // Substitute in one clock and mix in the next
  always_ff @(posedge clk) begin
    if (start) begin
      state_q <= client_aes_block ^ client_aes_key;
    end else if (phase_q == AES_SUBSTITUTE) begin
      state_q <= sub_bytes(state_q);
    end else if (phase_q == AES_MIX) begin
      state_q <= mixed ^ next_key;
    end
  end

  // Load or expand the round key
  always_ff @(posedge clk) begin
    if (start) begin
      round_key_q <= client_aes_key;
    end else if (phase_q == AES_MIX) begin
      round_key_q <= next_key;
    end
  end

  // Substitute the last key word
  always_ff @(posedge clk) begin
    if (phase_q == AES_SUBSTITUTE) begin
      key_word_q <= key_word(round_key_q, round_constant_q);
    end
  end

  assign aes_client_busy  = (phase_q != AES_IDLE);
  assign aes_client_done  = done_q;
  assign aes_client_block = state_q;

endmodule
