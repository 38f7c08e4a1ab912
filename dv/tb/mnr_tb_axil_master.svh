// AXI4-Lite master

typedef enum int {
  AXIL_DONE,
  AXIL_RESET,
  AXIL_TIMEOUT
} mnr_tb_axil_status_e;

class mnr_tb_axil_master;
  virtual mnr_tb_axil_if vif;
  virtual mnr_tb_sys_if sys;

  // Timing knobs
  int max_valid_delay = 3;
  int ready_percent = 70;
  int access_timeout = 2000;

  // Clock of the last handshake that made a write or read take effect
  longint unsigned write_cycle;
  longint unsigned read_cycle;

  bit write_open;
  semaphore write_lock;
  semaphore read_lock;

  function new(virtual mnr_tb_axil_if vif, virtual mnr_tb_sys_if sys);
    this.vif   = vif;
    this.sys   = sys;
    write_lock = new(1);
    read_lock  = new(1);
  endfunction

  // Drive every master output idle
  task automatic idle();
    vif.awvalid <= 1'b0;
    vif.awaddr  <= '0;
    vif.awprot  <= '0;
    vif.wvalid  <= 1'b0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr  <= '0;
    vif.arprot  <= '0;
    vif.rready  <= 1'b0;
  endtask

  // Watch for responses nobody asked for
  task automatic run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n && vif.bvalid && !write_open)
        mnr_tb_log::error("axil", "BVALID without an open write");
    end
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp, output mnr_tb_axil_status_e status,
                       input bit quick = 0);
    longint unsigned aw_cycle;
    longint unsigned w_cycle;
    bit aw_done;
    bit w_done;
    bit lost;
    int wait_count;

    write_lock.get();
    status = AXIL_DONE;
    resp = 2'b00;
    aw_done = 0;
    w_done = 0;
    lost = 0;
    write_open = 1;

    // Send address and data with their own delays
    fork
      begin
        int delay = quick ? 0 : $urandom_range(0, max_valid_delay);
        repeat (delay) @(posedge vif.clk);
        vif.awvalid <= 1'b1;
        vif.awaddr  <= addr;
        vif.awprot  <= 3'b000;
        wait_count = 0;
        do begin
          @(posedge vif.clk);
          if (!vif.rst_n) lost = 1;
          if (vif.bvalid && !(aw_done && w_done))
            mnr_tb_log::error("axil", $sformatf("BVALID before the write to 0x%03h completed", addr
                              ));
          if (++wait_count > access_timeout) lost = 1;
        end while (!lost && !vif.awready);
        aw_cycle = sys.cycle;
        aw_done  = !lost;
        vif.awvalid <= 1'b0;
      end
      begin
        int delay = quick ? 0 : $urandom_range(0, max_valid_delay);
        int count = 0;
        repeat (delay) @(posedge vif.clk);
        vif.wvalid <= 1'b1;
        vif.wdata  <= data;
        vif.wstrb  <= strb;
        do begin
          @(posedge vif.clk);
          if (!vif.rst_n) lost = 1;
          if (++count > access_timeout) lost = 1;
        end while (!lost && !vif.wready);
        w_cycle = sys.cycle;
        w_done  = !lost;
        vif.wvalid <= 1'b0;
      end
    join
    write_cycle = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;

    // Take the response with random BREADY
    if (!lost) begin
      wait_count = 0;
      forever begin
        vif.bready <= quick ? 1'b1 : ($urandom_range(0, 99) < ready_percent);
        @(posedge vif.clk);
        if (!vif.rst_n || ++wait_count > access_timeout) begin
          lost = 1;
          break;
        end
        if (vif.bvalid && vif.bready) begin
          resp = vif.bresp;
          break;
        end
      end
      vif.bready <= 1'b0;
    end

    if (lost) begin
      status = vif.rst_n ? AXIL_TIMEOUT : AXIL_RESET;
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.bready  <= 1'b0;
    end
    write_open = 0;
    write_lock.put();
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp,
                      output mnr_tb_axil_status_e status, input bit quick = 0);
    bit lost;
    int wait_count;
    int delay;

    read_lock.get();
    status = AXIL_DONE;
    data   = '0;
    resp   = 2'b00;
    lost   = 0;

    // Send the address
    delay  = quick ? 0 : $urandom_range(0, max_valid_delay);
    repeat (delay) @(posedge vif.clk);
    vif.arvalid <= 1'b1;
    vif.araddr  <= addr;
    vif.arprot  <= 3'b000;
    wait_count = 0;
    do begin
      @(posedge vif.clk);
      if (!vif.rst_n || ++wait_count > access_timeout) lost = 1;
      if (vif.rvalid)
        mnr_tb_log::error("axil", $sformatf("RVALID before the read of 0x%03h", addr));
    end while (!lost && !vif.arready);
    read_cycle = sys.cycle;
    vif.arvalid <= 1'b0;

    // Take the data with random RREADY
    if (!lost) begin
      wait_count = 0;
      forever begin
        vif.rready <= quick ? 1'b1 : ($urandom_range(0, 99) < ready_percent);
        @(posedge vif.clk);
        if (!vif.rst_n || ++wait_count > access_timeout) begin
          lost = 1;
          break;
        end
        if (vif.rvalid && vif.rready) begin
          data = vif.rdata;
          resp = vif.rresp;
          break;
        end
      end
      vif.rready <= 1'b0;
    end

    if (lost) begin
      status = vif.rst_n ? AXIL_TIMEOUT : AXIL_RESET;
      vif.arvalid <= 1'b0;
      vif.rready  <= 1'b0;
    end
    read_lock.put();
  endtask
endclass
