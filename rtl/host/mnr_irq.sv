// Interrupt status and enable

module mnr_irq
  import mnr_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic [NUM_IRQS-1:0] regs_irq_set,
    input  logic [NUM_IRQS-1:0] regs_irq_clear,
    input  logic                regs_irq_enable_write,
    input  logic [NUM_IRQS-1:0] regs_irq_enable_data,
    output logic [NUM_IRQS-1:0] irq_regs_status,
    output logic [NUM_IRQS-1:0] irq_regs_enable,
    output logic                mnr_host_irq
);

  localparam logic [NUM_IRQS-1:0] IRQ_IMPLEMENTED = NUM_IRQS'((1 << IRQ_TX_DONE) |
                                                             (1 << IRQ_RX_DONE) |
                                                             (1 << IRQ_RX_TIMESTAMP) |
                                                             (1 << IRQ_ERROR) |
                                                             (1 << IRQ_DUMP_DONE) |
                                                             (1 << IRQ_ABORT_DONE) |
                                                             (1 << IRQ_ROUND_DONE));

  logic [NUM_IRQS-1:0] status_q;
  logic [NUM_IRQS-1:0] status_d;
  logic [NUM_IRQS-1:0] enable_q;
  logic [NUM_IRQS-1:0] enable_d;
  logic                irq_q;

  // Set wins over a same-clock clear
  assign status_d = ((status_q & ~regs_irq_clear) | regs_irq_set) & IRQ_IMPLEMENTED;
  assign enable_d = regs_irq_enable_write ? (regs_irq_enable_data & IRQ_IMPLEMENTED) : enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else if (|regs_irq_set || |regs_irq_clear) begin
      status_q <= status_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
    end else if (regs_irq_enable_write) begin
      enable_q <= enable_d;
    end
  end

  // Register the level so it follows status and enable in the same clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(status_d & enable_d);
    end
  end

  assign irq_regs_status = status_q;
  assign irq_regs_enable = enable_q;
  assign mnr_host_irq    = irq_q;

endmodule
