// Register file checker

module mnr_regs_chk
  import mnr_pkg::*;
(
    input logic                                                 clk,
    // The reset only disables the properties and is checked in reset.
    // verilator lint_off SYNCASYNCNET
    input logic                                                 rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic                                                 s_axil_awvalid,
    input logic                                                 s_axil_awready,
    input logic                                                 s_axil_wvalid,
    input logic                                                 s_axil_wready,
    input logic                                                 s_axil_bvalid,
    input logic                                                 s_axil_bready,
    input logic        [                1:0]                    s_axil_bresp,
    input logic                                                 s_axil_arvalid,
    input logic                                                 s_axil_arready,
    input logic                                                 s_axil_rvalid,
    input logic                                                 s_axil_rready,
    input logic        [AXIL_DATA_WIDTH-1:0]                    s_axil_rdata,
    input logic        [                1:0]                    s_axil_rresp,
    input logic                                                 write_fire_p0,
    input logic                                                 counter_clear_p0,
    input logic                                                 key_commit_p0,
    // Bit 2 has no source, so its set is never checked.
    // verilator lint_off UNUSEDSIGNAL
    input logic        [       NUM_IRQS-1:0]                    irq_set_p0,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [       NUM_IRQS-1:0]                    irq_status,
    input logic        [       NUM_IRQS-1:0]                    irq_enable,
    input logic                                                 mnr_host_irq,
    input mnr_events_t                                          seq_regs_events,
    input mnr_events_t                                          seq_regs_extra_events,
    input logic        [   NUM_COUNTERS-1:0][COUNTER_WIDTH-1:0] counter_value,
    input logic                                                 seq_regs_counter_advance,
    input logic        [  COUNTER_WIDTH-1:0]                    seq_regs_counter_amount,
    input logic        [  COUNTER_WIDTH-1:0]                    counter_base,
    input logic        [  COUNTER_WIDTH-1:0]                    regs_sts_counter,
    input logic        [AXIL_ADDR_WIDTH-1:0]                    write_address_p0,
    input logic                                                 seq_regs_busy,
    input logic                                                 regs_timebase_load
);

  localparam logic [NUM_IRQS-1:0] IRQ_IMPLEMENTED = NUM_IRQS'((1 << IRQ_TX_DONE) |
                                                             (1 << IRQ_RX_DONE) |
                                                             (1 << IRQ_RX_TIMESTAMP) |
                                                             (1 << IRQ_ERROR) |
                                                             (1 << IRQ_DUMP_DONE) |
                                                             (1 << IRQ_ABORT_DONE) |
                                                             (1 << IRQ_ROUND_DONE));

  // No transfer while in reset
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("regs: ready while in reset");

  assert property (@(posedge clk) !rst_n |-> !s_axil_bvalid && !s_axil_rvalid && !mnr_host_irq)
  else $error("regs: response or interrupt while in reset");

  // Responses held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("regs: B response dropped or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("regs: R response dropped or changed");

  // One write and one read at a time
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid |-> !s_axil_awready && !s_axil_wready)
  else $error("regs: write accepted while a response is open");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready)
  else $error("regs: read accepted while a response is open");

  assert property (@(posedge clk) disable iff (!rst_n) write_fire_p0 |=> s_axil_bvalid)
  else $error("regs: write without a response");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_arvalid && s_axil_arready |=> s_axil_rvalid)
  else $error("regs: read without a response");

  // Count requests and responses at the port
  // A write is complete once both its address and its data are taken.
  logic aw_take;
  logic w_take;
  logic b_take;
  logic ar_take;
  logic r_take;
  logic write_complete;
  logic [1:0] address_open_q;
  logic [1:0] data_open_q;
  logic [1:0] writes_owed_q;
  logic [1:0] reads_owed_q;
  logic accepting_q;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign b_take = s_axil_bvalid && s_axil_bready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign r_take = s_axil_rvalid && s_axil_rready;
  assign write_complete = (address_open_q != '0 || aw_take) && (data_open_q != '0 || w_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_open_q <= '0;
      data_open_q <= '0;
      writes_owed_q <= '0;
      reads_owed_q <= '0;
    end else begin
      address_open_q <= address_open_q + 2'(aw_take) - 2'(write_complete);
      data_open_q <= data_open_q + 2'(w_take) - 2'(write_complete);
      writes_owed_q <= writes_owed_q + 2'(write_complete) - 2'(b_take);
      reads_owed_q <= reads_owed_q + 2'(ar_take) - 2'(r_take);
    end
  end

  // Follow the port from the first clock that can accept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepting_q <= 1'b0;
    end else begin
      accepting_q <= 1'b1;
    end
  end

  // Answer every request exactly once
  write_answered :
  assert property (@(posedge clk) disable iff (!accepting_q) s_axil_bvalid == (writes_owed_q != '0))
  else $error("regs: B responses do not match the completed writes");

  writes_single :
  assert property (@(posedge clk) disable iff (!accepting_q)
                   writes_owed_q <= 2'd1 && address_open_q <= 2'd1 && data_open_q <= 2'd1)
  else $error("regs: more than one write open");

  read_answered :
  assert property (@(posedge clk) disable iff (!accepting_q) s_axil_rvalid == (reads_owed_q != '0))
  else $error("regs: R responses do not match the accepted reads");

  reads_single :
  assert property (@(posedge clk) disable iff (!accepting_q) reads_owed_q <= 2'd1)
  else $error("regs: more than one read open");

  // Block the channel of a held half write or an open response
  address_ready :
  assert property (@(posedge clk) disable iff (!accepting_q)
                   s_axil_awready == (address_open_q == '0 && !s_axil_bvalid))
  else $error("regs: AWREADY does not follow the open write");

  data_ready :
  assert property (@(posedge clk) disable iff (!accepting_q)
                   s_axil_wready == (data_open_q == '0 && !s_axil_bvalid))
  else $error("regs: WREADY does not follow the open write");

  read_ready :
  assert property (@(posedge clk) disable iff (!accepting_q) s_axil_arready == !s_axil_rvalid)
  else $error("regs: ARREADY does not follow the open read");

  response_alone :
  assert property (@(posedge clk) disable iff (!accepting_q)
                   writes_owed_q == '0 || (address_open_q == '0 && data_open_q == '0))
  else $error("regs: write half held while a response is open");

  halves_paired :
  assert property (@(posedge clk) disable iff (!accepting_q) address_open_q == '0 || data_open_q == '0)
  else $error("regs: address and data both held without a write");

  // Interrupt level and status
  assert property (@(posedge clk) disable iff (!rst_n) mnr_host_irq == |(irq_status & irq_enable))
  else $error("regs: interrupt level does not match status and enable");

  assert property (@(posedge clk) disable iff (!rst_n)
                   ((irq_status | irq_enable) & ~IRQ_IMPLEMENTED) == '0)
  else $error("regs: unimplemented interrupt bit set");

  for (genvar bit_index = 0; bit_index < NUM_IRQS; bit_index++) begin : g_irq
    if (IRQ_IMPLEMENTED[bit_index]) begin : g_set
      assert property (@(posedge clk) disable iff (!rst_n)
                       irq_set_p0[bit_index] |=> irq_status[bit_index])
      else $error("regs: interrupt set lost against a clear");
    end
  end

  // Counters count both event inputs, saturate and clear
  function automatic logic [COUNTER_WIDTH-1:0] stepped(input logic [COUNTER_WIDTH-1:0] value,
                                                       input logic first, input logic second);
    logic [COUNTER_WIDTH+1:0] sum;
    sum = (COUNTER_WIDTH + 2)'(value) + (COUNTER_WIDTH + 2)'(first) + (COUNTER_WIDTH + 2)'(second);
    return sum > (COUNTER_WIDTH + 2)'({COUNTER_WIDTH{1'b1}}) ? '1 : sum[COUNTER_WIDTH-1:0];
  endfunction

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    assert property (@(posedge clk) disable iff (!rst_n)
                     counter_clear_p0 |=> counter_value[index] == '0)
    else $error("regs: counter %0d not cleared", index);

    assert property (@(posedge clk) disable iff (!rst_n)
                     !counter_clear_p0 |=>
                     counter_value[index] == stepped(
        $past(
            counter_value[index]
        ),
        $past(
            seq_regs_events[index]
        ),
        $past(
            seq_regs_extra_events[index])
    ))
    else $error("regs: counter %0d stepped wrongly", index);
  end

  // Saturate, and count two events of one clock as two
  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter_rules
    counter_held_full :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !counter_clear_p0 && counter_value[index] == '1 |=> counter_value[index] == '1)
    else $error("regs: counter %0d left saturation without a clear", index);

    counter_counts_two :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !counter_clear_p0 && seq_regs_events[index] && seq_regs_extra_events[index] &&
                     counter_value[index] < COUNTER_WIDTH'(32'hFFFF_FFFE) |=>
                     counter_value[index] == $past(
        counter_value[index]
    ) + COUNTER_WIDTH'(2))
    else $error("regs: counter %0d did not count two events as two", index);
  end

  // Stored counter, commit before advance
  assert property (@(posedge clk) disable iff (!rst_n) key_commit_p0 |=> regs_sts_counter == $past(
      counter_base
  ))
  else $error("regs: commit did not load the counter base");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !key_commit_p0 |=>
                   regs_sts_counter == ($past(
      seq_regs_counter_advance
  ) ? $past(
      regs_sts_counter
  ) + $past(
      seq_regs_counter_amount
  ) : $past(
      regs_sts_counter
  )))
  else $error("regs: stored counter changed without a commit or an advance");

  // Time base load from an idle TIME_HI write only
  assert property (@(posedge clk) disable iff (!rst_n) regs_timebase_load == $past(
      write_fire_p0 && write_address_p0 == REG_TIME_HI && !seq_regs_busy
  ))
  else $error("regs: time base load without an idle TIME_HI write");

  // Cover every counter event
  c_event_rx_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_regs_events.rx_timeout || seq_regs_extra_events.rx_timeout);

  c_event_delim_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_regs_events.delim_timeout || seq_regs_extra_events.delim_timeout);

  c_event_header_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_regs_events.header_error || seq_regs_extra_events.header_error);

  c_event_payload_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_regs_events.payload_error || seq_regs_extra_events.payload_error);

  c_event_tamper :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_regs_events.tamper || seq_regs_extra_events.tamper);

  c_event_unverified :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_regs_events.unverified || seq_regs_extra_events.unverified);

  c_event_late_tx :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_regs_events.late_tx || seq_regs_extra_events.late_tx);

  c_event_tx_underrun :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_regs_events.tx_underrun || seq_regs_extra_events.tx_underrun);

  c_event_rx_overrun :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_regs_events.rx_overrun || seq_regs_extra_events.rx_overrun);

  c_event_dma_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_regs_events.dma_error || seq_regs_extra_events.dma_error);

  c_event_dma_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_regs_events.dma_timeout || seq_regs_extra_events.dma_timeout);

  c_event_agc_restart :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_regs_events.agc_restart || seq_regs_extra_events.agc_restart);

  c_event_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_regs_events.abort || seq_regs_extra_events.abort);

  c_event_config_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_regs_events.config_error || seq_regs_extra_events.config_error);

  // Cover key commits that meet a frame or the counter advance
  c_commit_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n) key_commit_p0 && seq_regs_busy);

  c_commit_with_advance :
  cover property (@(posedge clk) disable iff (!rst_n) key_commit_p0 && seq_regs_counter_advance);

endmodule

// The stored counter follows the advances that mnr_key keeps, because a commit
// cancels the advance owed by a frame that captured the old counter.
bind mnr_regs mnr_regs_chk u_regs_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .s_axil_awvalid          (s_axil_awvalid),
    .s_axil_awready          (s_axil_awready),
    .s_axil_wvalid           (s_axil_wvalid),
    .s_axil_wready           (s_axil_wready),
    .s_axil_bvalid           (s_axil_bvalid),
    .s_axil_bready           (s_axil_bready),
    .s_axil_bresp            (s_axil_bresp),
    .s_axil_arvalid          (s_axil_arvalid),
    .s_axil_arready          (s_axil_arready),
    .s_axil_rvalid           (s_axil_rvalid),
    .s_axil_rready           (s_axil_rready),
    .s_axil_rdata            (s_axil_rdata),
    .s_axil_rresp            (s_axil_rresp),
    .write_fire_p0           (write_fire_p0),
    .counter_clear_p0        (counter_clear_p0),
    .key_commit_p0           (key_commit_p0),
    .irq_set_p0              (irq_set_p0),
    .irq_status              (irq_status),
    .irq_enable              (irq_enable),
    .mnr_host_irq            (mnr_host_irq),
    .seq_regs_events         (counter_events),
    .seq_regs_extra_events   (seq_regs_extra_events),
    .counter_value           (counter_value),
    .seq_regs_counter_advance(u_key.advance),
    .seq_regs_counter_amount (seq_regs_counter_amount),
    .counter_base            (counter_base),
    .regs_sts_counter        (regs_sts_counter),
    .write_address_p0        (write_address_p0),
    .seq_regs_busy           (seq_regs_busy),
    .regs_timebase_load      (regs_timebase_load)
);
