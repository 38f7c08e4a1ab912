// Payload Viterbi decoder

module mnr_rx_viterbi
  import mnr_pkg::*;
  import mnr_rx_viterbi_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_vit_start,
    input logic ctl_vit_end,
    input logic ctl_vit_abort,

    input logic           dem_vit_soft_valid_p0,
    input vit_soft_pair_t dem_vit_soft_p0,

    output logic vit_ctl_busy,
    output logic vit_ctl_overrun,
    output logic vit_pack_bit_valid,
    output logic vit_pack_bit,
    output logic vit_pack_bit_last
);

  typedef enum logic [1:0] {
    FRAME_IDLE,
    FRAME_RUN,
    FRAME_END,
    FRAME_FLUSH
  } frame_state_t;

  frame_state_t state_q;
  logic restart;
  logic accept;
  logic [VIT_ADDR_WIDTH-1:0] addr_base;
  logic [VIT_COUNT_WIDTH-1:0] steps_base;
  logic [VIT_ADDR_WIDTH-1:0] next_addr_q;
  logic [VIT_COUNT_WIDTH-1:0] steps_q;
  logic [VIT_ADDR_WIDTH-1:0] step_addr_q;
  logic step_traced_q;

  logic acs_busy;
  logic word_valid;
  vit_decisions_t word;
  logic best_valid;
  vit_state_t best_state;

  logic trace_normal;
  logic flush_ready;
  logic trace_start;
  vit_state_t trace_state;
  logic [VIT_ADDR_WIDTH-1:0] trace_addr;
  logic [VIT_COUNT_WIDTH-1:0] trace_reads;
  logic [VIT_COUNT_WIDTH-1:0] trace_bits;
  logic [VIT_COUNT_WIDTH-1:0] flush_reads;
  logic trace_busy;
  logic read_enable;
  logic [VIT_ADDR_WIDTH-1:0] read_addr;
  vit_decisions_t read_data;

  // Accept a pair in a running frame or with a start
  assign restart = ctl_vit_start || ctl_vit_abort;
  assign accept = dem_vit_soft_valid_p0 && !ctl_vit_abort
      && (ctl_vit_start || ((state_q == FRAME_RUN) && !acs_busy));
  assign addr_base = ctl_vit_start ? '0 : next_addr_q;
  assign steps_base = ctl_vit_start ? '0 : steps_q;

  // Track the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FRAME_IDLE;
    end else if (ctl_vit_abort) begin
      state_q <= FRAME_IDLE;
    end else if (ctl_vit_start) begin
      state_q <= FRAME_RUN;
    end else begin
      unique case (state_q)
        FRAME_IDLE: state_q <= FRAME_IDLE;
        FRAME_RUN: begin
          if (ctl_vit_end) begin
            state_q <= FRAME_END;
          end
        end
        FRAME_END: begin
          if (flush_ready) begin
            state_q <= FRAME_FLUSH;
          end
        end
        FRAME_FLUSH: begin
          if (!trace_busy) begin
            state_q <= FRAME_IDLE;
          end
        end
        default: state_q <= FRAME_IDLE;
      endcase
    end
  end

  assign vit_ctl_busy = (state_q != FRAME_IDLE);

  // Count steps up to the depth, all the flush needs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_addr_q <= '0;
      steps_q <= '0;
      step_traced_q <= 1'b0;
    end else if (accept) begin
      next_addr_q <= addr_base + 1'b1;
      steps_q <= (steps_base == VIT_COUNT_WIDTH'(VIT_DEPTH)) ? steps_base : steps_base + 1'b1;
      step_traced_q <= (steps_base == VIT_COUNT_WIDTH'(VIT_DEPTH));
    end else if (restart) begin
      next_addr_q <= '0;
      steps_q <= '0;
      step_traced_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      step_addr_q <= addr_base;
    end
  end

  mnr_rx_viterbi_acs u_acs (
      .clk               (clk),
      .rst_n             (rst_n),
      .vit_acs_restart   (restart),
      .vit_acs_step_p0   (accept),
      .vit_acs_soft_p0   (dem_vit_soft_p0),
      .acs_vit_busy      (acs_busy),
      .acs_vit_word_valid(word_valid),
      .acs_vit_word      (word),
      .acs_vit_best_valid(best_valid),
      .acs_vit_best_state(best_state)
  );

  mnr_ram_1r1w #(
      .DEPTH(VIT_MEMORY_WORDS),
      .WIDTH(VIT_STATES)
  ) u_survivors (
      .clk         (clk),
      .read_enable (read_enable),
      .read_addr   (read_addr),
      .read_data   (read_data),
      .write_enable(word_valid && !restart),
      .write_addr  (step_addr_q),
      .write_data  (word)
  );

  // Trace each step from the depth on, then flush from state zero
  assign trace_normal = best_valid && step_traced_q && !restart;
  assign flush_ready = (state_q == FRAME_END) && !restart && !acs_busy && !trace_busy;
  assign trace_start = (trace_normal && !trace_busy) || flush_ready;
  assign flush_reads = (steps_q > VIT_COUNT_WIDTH'(VIT_STATE_BITS))
      ? steps_q - VIT_COUNT_WIDTH'(VIT_STATE_BITS) : '0;

  always_comb begin
    if (flush_ready) begin
      trace_state = '0;
      trace_addr  = next_addr_q - 1'b1;
      trace_reads = flush_reads;
      trace_bits  = steps_q;
    end else begin
      trace_state = best_state;
      trace_addr  = step_addr_q;
      trace_reads = VIT_COUNT_WIDTH'(VIT_TRACE_READS);
      trace_bits  = VIT_COUNT_WIDTH'(1);
    end
  end

  mnr_rx_viterbi_trace u_trace (
      .clk                  (clk),
      .rst_n                (rst_n),
      .vit_trace_restart    (restart),
      .vit_trace_start      (trace_start),
      .vit_trace_state      (trace_state),
      .vit_trace_addr       (trace_addr),
      .vit_trace_reads      (trace_reads),
      .vit_trace_bits       (trace_bits),
      .vit_trace_last       (flush_ready),
      .trace_ram_read_enable(read_enable),
      .trace_ram_read_addr  (read_addr),
      .ram_trace_read_data  (read_data),
      .trace_vit_busy       (trace_busy),
      .trace_vit_bit_valid  (vit_pack_bit_valid),
      .trace_vit_bit        (vit_pack_bit),
      .trace_vit_bit_last   (vit_pack_bit_last)
  );

  // Report a dropped pair or a lost traceback
  // A pair that meets an abort is dropped with its frame and is no overrun.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_ctl_overrun <= 1'b0;
    end else begin
      vit_ctl_overrun <= (dem_vit_soft_valid_p0 && !accept && !ctl_vit_abort)
          || (trace_normal && trace_busy);
    end
  end

endmodule
