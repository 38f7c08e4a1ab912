// Sequence key, nonce and counter

module mnr_key
  import mnr_pkg::*;
#(
    localparam int KEY_WIDTH = 128,
    localparam int NONCE_WIDTH = 96,
    localparam int KEY_WORDS = KEY_WIDTH / AXIL_DATA_WIDTH,
    localparam int NONCE_WORDS = NONCE_WIDTH / AXIL_DATA_WIDTH,
    localparam int WORD_INDEX_WIDTH = 2
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        regs_key_write_key,
    input  logic                        regs_key_write_nonce,
    input  logic                        regs_key_write_base,
    input  logic [WORD_INDEX_WIDTH-1:0] regs_key_word,
    input  logic [ AXIL_DATA_WIDTH-1:0] regs_key_data,
    input  logic [ AXIL_DATA_WIDTH-1:0] regs_key_mask,
    input  logic                        regs_key_commit,
    input  logic                        seq_key_capture,
    input  logic                        seq_key_advance,
    input  logic [   COUNTER_WIDTH-1:0] seq_key_amount,
    output logic [       KEY_WIDTH-1:0] key_sts_key,
    output logic [     NONCE_WIDTH-1:0] key_sts_nonce,
    output logic [   COUNTER_WIDTH-1:0] key_sts_counter,
    output logic [   COUNTER_WIDTH-1:0] key_regs_base
);

  logic [    KEY_WORDS-1:0][AXIL_DATA_WIDTH-1:0] shadow_key_q;
  logic [  NONCE_WORDS-1:0][AXIL_DATA_WIDTH-1:0] shadow_nonce_q;
  logic [    KEY_WIDTH-1:0]                      key_q;
  logic [  NONCE_WIDTH-1:0]                      nonce_q;
  logic [COUNTER_WIDTH-1:0]                      base_q;
  logic [COUNTER_WIDTH-1:0]                      counter_q;
  logic                                          pending_q;
  logic                                          cancel_q;
  logic                                          advance;

  // Shadow key, word 0 in the top bits
  for (genvar word = 0; word < KEY_WORDS; word++) begin : g_key_word
    logic enable_p0;

    assign enable_p0 = regs_key_write_key && (regs_key_word == WORD_INDEX_WIDTH'(word));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_key_q[KEY_WORDS-1-word] <= '0;
      end else if (enable_p0) begin
        shadow_key_q[KEY_WORDS-1-word] <= (shadow_key_q[KEY_WORDS-1-word] & ~regs_key_mask) |
                                         (regs_key_data & regs_key_mask);
      end
    end
  end

  // Shadow nonce, word 0 in the top bits
  for (genvar word = 0; word < NONCE_WORDS; word++) begin : g_nonce_word
    logic enable_p0;

    assign enable_p0 = regs_key_write_nonce && (regs_key_word == WORD_INDEX_WIDTH'(word));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_nonce_q[NONCE_WORDS-1-word] <= '0;
      end else if (enable_p0) begin
        shadow_nonce_q[NONCE_WORDS-1-word] <= (shadow_nonce_q[NONCE_WORDS-1-word] & ~regs_key_mask) |
                                             (regs_key_data & regs_key_mask);
      end
    end
  end

  // Counter base
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
    end else if (regs_key_write_base) begin
      base_q <= (base_q & ~regs_key_mask) | (regs_key_data & regs_key_mask);
    end
  end

  // Committed key and nonce
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q   <= '0;
      nonce_q <= '0;
    end else if (regs_key_commit) begin
      key_q   <= shadow_key_q;
      nonce_q <= shadow_nonce_q;
    end
  end

  // Track the advance owed by the frame that captured the counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (seq_key_capture || seq_key_advance) begin
      pending_q <= seq_key_capture;
    end
  end

  // A commit in the capture clock also cancels, because that capture took
  // the counter from before the commit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q <= 1'b0;
    end else if (regs_key_commit && (pending_q || seq_key_capture)) begin
      cancel_q <= 1'b1;
    end else if (seq_key_capture || seq_key_advance) begin
      cancel_q <= 1'b0;
    end
  end

  // Stored counter, a commit wins over a same-clock advance
  assign advance = seq_key_advance && !cancel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else if (regs_key_commit || advance) begin
      counter_q <= regs_key_commit ? base_q : counter_q + seq_key_amount;
    end
  end

  assign key_sts_key     = key_q;
  assign key_sts_nonce   = nonce_q;
  assign key_sts_counter = counter_q;
  assign key_regs_base   = base_q;

endmodule
