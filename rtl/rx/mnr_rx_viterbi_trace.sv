// Viterbi traceback

module mnr_rx_viterbi_trace
  import mnr_pkg::*;
  import mnr_rx_viterbi_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                             vit_trace_restart,
    input logic                             vit_trace_start,
    input vit_state_t                       vit_trace_state,
    input logic       [ VIT_ADDR_WIDTH-1:0] vit_trace_addr,
    input logic       [VIT_COUNT_WIDTH-1:0] vit_trace_reads,
    input logic       [VIT_COUNT_WIDTH-1:0] vit_trace_bits,
    input logic                             vit_trace_last,

    output logic                                trace_ram_read_enable,
    output logic           [VIT_ADDR_WIDTH-1:0] trace_ram_read_addr,
    input  vit_decisions_t                      ram_trace_read_data,

    output logic trace_vit_busy,
    output logic trace_vit_bit_valid,
    output logic trace_vit_bit,
    output logic trace_vit_bit_last
);

  typedef enum logic [1:0] {
    TRACE_IDLE,
    TRACE_READ,
    TRACE_OUTPUT
  } trace_state_t;

  trace_state_t state_q;
  logic [VIT_COUNT_WIDTH-1:0] reads_q;
  logic [VIT_COUNT_WIDTH-1:0] bits_q;
  logic [VIT_ADDR_WIDTH-1:0] addr_q;
  logic last_q;
  logic data_valid_q;
  logic [VIT_DEPTH-1:0] path_q;
  logic decision;
  logic reads_done;
  logic final_bit;

  // Read one word a clock, newest step first
  assign trace_ram_read_enable = (state_q == TRACE_READ) && (reads_q != '0);
  assign trace_ram_read_addr = addr_q;
  assign reads_done = (state_q == TRACE_READ) && (reads_q == '0) && !data_valid_q;
  assign final_bit = (state_q == TRACE_OUTPUT) && (bits_q == VIT_COUNT_WIDTH'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TRACE_IDLE;
      reads_q <= '0;
      bits_q <= '0;
      last_q <= 1'b0;
      data_valid_q <= 1'b0;
    end else if (vit_trace_restart) begin
      state_q <= TRACE_IDLE;
      reads_q <= '0;
      bits_q <= '0;
      last_q <= 1'b0;
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= trace_ram_read_enable;
      unique case (state_q)
        TRACE_IDLE: begin
          if (vit_trace_start) begin
            state_q <= TRACE_READ;
            reads_q <= vit_trace_reads;
            bits_q  <= vit_trace_bits;
            last_q  <= vit_trace_last;
          end
        end
        TRACE_READ: begin
          if (trace_ram_read_enable) begin
            reads_q <= reads_q - 1'b1;
          end
          if (reads_done) begin
            state_q <= (bits_q == '0) ? TRACE_IDLE : TRACE_OUTPUT;
          end
        end
        TRACE_OUTPUT: begin
          bits_q <= bits_q - 1'b1;
          if (final_bit) begin
            state_q <= TRACE_IDLE;
          end
        end
        default: state_q <= TRACE_IDLE;
      endcase
    end
  end

  assign trace_vit_busy = (state_q != TRACE_IDLE);

  // Step the read address
  always_ff @(posedge clk) begin
    if (vit_trace_start && (state_q == TRACE_IDLE)) begin
      addr_q <= vit_trace_addr;
    end else if (trace_ram_read_enable) begin
      addr_q <= addr_q - 1'b1;
    end
  end

  // Follow the survivor, then shift the path out oldest first
  assign decision = ram_trace_read_data[path_q[VIT_STATE_BITS-1:0]];

  always_ff @(posedge clk) begin
    if (vit_trace_start && (state_q == TRACE_IDLE)) begin
      path_q <= VIT_DEPTH'(vit_trace_state);
    end else if (data_valid_q) begin
      path_q <= {path_q[VIT_DEPTH-2:0], decision};
    end else if (state_q == TRACE_OUTPUT) begin
      path_q <= {1'b0, path_q[VIT_DEPTH-1:1]};
    end
  end

  // Register the output bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_vit_bit_valid <= 1'b0;
      trace_vit_bit_last  <= 1'b0;
    end else if (vit_trace_restart) begin
      trace_vit_bit_valid <= 1'b0;
      trace_vit_bit_last  <= 1'b0;
    end else begin
      trace_vit_bit_valid <= (state_q == TRACE_OUTPUT);
      trace_vit_bit_last  <= final_bit && last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == TRACE_OUTPUT) begin
      trace_vit_bit <= path_q[0];
    end
  end

endmodule
