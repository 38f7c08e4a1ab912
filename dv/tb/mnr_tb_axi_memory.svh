// AXI4 slave memory

class mnr_tb_axi_burst;
  logic [mnr_pkg::AXI_ID_WIDTH-1:0] id;
  logic [63:0] addr;
  int len;
  int beat;
  logic [1:0] resp;
  longint unsigned due;
endclass

class mnr_tb_axi_beat;
  logic [63:0] data;
  logic [7:0] strb;
  logic last;
endclass

class mnr_tb_axi_memory #(
    parameter int ADDR_WIDTH = 40
);
  virtual mnr_tb_axi_if #(ADDR_WIDTH) vif;
  virtual mnr_tb_sys_if sys;

  // Backpressure and delays
  int aw_ready_percent = 60;
  int w_ready_percent = 60;
  int ar_ready_percent = 60;
  int b_valid_percent = 70;
  int r_valid_percent = 70;
  int min_delay = 1;
  int max_delay = 20;

  // Error injection
  int error_percent = 0;
  logic [1:0] error_resp = 2'b10;
  logic [63:0] error_low = '1;
  logic [63:0] error_high = '0;

  // Permanent stalls
  bit stall_aw;
  bit stall_w;
  bit stall_b;
  bit stall_ar;
  bit stall_r;

  // Contents and traffic
  logic [7:0] mem[logic [63:0]];
  int write_bursts;
  int read_bursts;
  int write_beats;
  int read_beats;
  int error_count;
  longint unsigned last_read_cycle;
  longint unsigned last_write_cycle;

  mnr_tb_axi_burst aw_queue[$];
  mnr_tb_axi_beat w_queue[$];
  mnr_tb_axi_burst b_queue[$];
  mnr_tb_axi_burst r_queue[$];
  bit b_busy;
  bit r_busy;

  function new(virtual mnr_tb_axi_if #(ADDR_WIDTH) vif, virtual mnr_tb_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  function void configure_backpressure(int ready_percent, int valid_percent, int min_wait,
                                       int max_wait);
    aw_ready_percent = ready_percent;
    w_ready_percent = ready_percent;
    ar_ready_percent = ready_percent;
    b_valid_percent = valid_percent;
    r_valid_percent = valid_percent;
    min_delay = min_wait;
    max_delay = max_wait;
  endfunction

  function void clear_stalls();
    stall_aw = 0;
    stall_w  = 0;
    stall_b  = 0;
    stall_ar = 0;
    stall_r  = 0;
  endfunction

  function void write_byte(logic [63:0] addr, logic [7:0] value);
    mem[addr] = value;
  endfunction

  function logic [7:0] read_byte(logic [63:0] addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function logic [63:0] read_word(logic [63:0] addr);
    logic [63:0] word;
    for (int b = 0; b < 8; b++) word[8*b+:8] = read_byte(addr + 64'(b));
    return word;
  endfunction

  // Drop everything in flight, as the interconnect does on reset
  function void flush();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    r_queue.delete();
    b_busy = 0;
    r_busy = 0;
  endfunction

  function logic [1:0] pick_response(logic [63:0] addr);
    if (addr >= error_low && addr < error_high) return error_resp;
    if (error_percent > 0 && $urandom_range(0, 99) < error_percent) return error_resp;
    return 2'b00;
  endfunction

  function void check_request(string channel, logic [63:0] addr, logic [7:0] len, logic [2:0] size,
                              logic [1:0] burst);
    int bytes = (int'(len) + 1) * 8;
    if (len > 8'(mnr_pkg::AXI_MAX_BURST - 1))
      mnr_tb_log::error("axi", $sformatf("%s burst of %0d beats", channel, len + 1));
    if (size != 3'd3) mnr_tb_log::error("axi", $sformatf("%s size %0d", channel, size));
    if (burst != 2'b01) mnr_tb_log::error("axi", $sformatf("%s burst type %0d", channel, burst));
    if ((addr & 64'hFFF) + 64'(bytes) - 64'(addr & 64'h7) > 64'h1000)
      mnr_tb_log::error("axi", $sformatf(
                        "%s burst at 0x%0h of %0d beats crosses 4 KB", channel, addr, len + 1));
  endfunction

  function longint unsigned due_cycle();
    return sys.cycle + longint'($urandom_range(min_delay, max_delay));
  endfunction

  task automatic drive_idle();
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
    vif.arready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.rid <= '0;
    vif.rdata <= '0;
    vif.rresp <= '0;
    vif.rlast <= 1'b0;
  endtask

  task automatic run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        flush();
        drive_idle();
        continue;
      end
      sample ();
      match_writes();
      drive();
    end
  endtask

  // Take the handshakes of this edge
  function void sample ();
    if (vif.awvalid && vif.awready) begin
      mnr_tb_axi_burst burst = new();
      burst.id   = vif.awid;
      burst.addr = 64'(vif.awaddr);
      burst.len  = int'(vif.awlen);
      burst.beat = 0;
      check_request("write", burst.addr, vif.awlen, vif.awsize, vif.awburst);
      burst.resp = pick_response(burst.addr);
      aw_queue.push_back(burst);
      write_bursts++;
    end
    if (vif.wvalid && vif.wready) begin
      mnr_tb_axi_beat beat = new();
      beat.data = vif.wdata;
      beat.strb = vif.wstrb;
      beat.last = vif.wlast;
      w_queue.push_back(beat);
      write_beats++;
    end
    if (vif.bvalid && vif.bready) begin
      void'(b_queue.pop_front());
      b_busy = 0;
    end
    if (vif.arvalid && vif.arready) begin
      mnr_tb_axi_burst burst = new();
      burst.id   = vif.arid;
      burst.addr = 64'(vif.araddr);
      burst.len  = int'(vif.arlen);
      burst.beat = 0;
      check_request("read", burst.addr, vif.arlen, vif.arsize, vif.arburst);
      burst.resp = pick_response(burst.addr);
      burst.due  = due_cycle();
      r_queue.push_back(burst);
      read_bursts++;
      last_read_cycle = sys.cycle;
    end
    if (vif.rvalid && vif.rready) begin
      r_queue[0].beat++;
      read_beats++;
      r_busy = 0;
      if (r_queue[0].beat > r_queue[0].len) void'(r_queue.pop_front());
    end
  endfunction

  // Apply write data beats to their bursts in order
  function void match_writes();
    while (aw_queue.size() > 0 && w_queue.size() > 0) begin
      mnr_tb_axi_burst burst = aw_queue[0];
      mnr_tb_axi_beat beat = w_queue.pop_front();
      logic [63:0] base = (burst.addr & ~64'h7) + 64'(8 * burst.beat);
      bit final_beat = (burst.beat == burst.len);
      if (beat.last != final_beat)
        mnr_tb_log::error("axi", $sformatf(
                          "WLAST %0d on beat %0d of %0d at 0x%0h",
                          beat.last,
                          burst.beat,
                          burst.len + 1,
                          burst.addr
                          ));
      if (burst.resp == 2'b00)
        for (int b = 0; b < 8; b++) if (beat.strb[b]) mem[base+64'(b)] = beat.data[8*b+:8];
      burst.beat++;
      if (final_beat) begin
        void'(aw_queue.pop_front());
        burst.due = due_cycle();
        b_queue.push_back(burst);
        last_write_cycle = sys.cycle;
      end
    end
  endfunction

  // Choose the outputs for the next clock
  task automatic drive();
    vif.awready <= !stall_aw && ($urandom_range(0, 99) < aw_ready_percent);
    vif.wready  <= !stall_w && ($urandom_range(0, 99) < w_ready_percent);
    vif.arready <= !stall_ar && ($urandom_range(0, 99) < ar_ready_percent);

    // Raise a write response and hold it
    if (!b_busy && b_queue.size() > 0 && b_queue[0].due <= sys.cycle && !stall_b && $urandom_range(
            0, 99
        ) < b_valid_percent) begin
      b_busy = 1;
      if (b_queue[0].resp != 2'b00) error_count++;
    end
    vif.bvalid <= b_busy;
    vif.bid <= b_busy ? b_queue[0].id : '0;
    vif.bresp <= b_busy ? b_queue[0].resp : '0;

    // Raise read data and hold it
    if (!r_busy && r_queue.size() > 0 && r_queue[0].due <= sys.cycle && !stall_r && $urandom_range(
            0, 99
        ) < r_valid_percent) begin
      r_busy = 1;
      if (r_queue[0].resp != 2'b00 && r_queue[0].beat == 0) error_count++;
    end
    if (r_busy) begin
      mnr_tb_axi_burst burst = r_queue[0];
      logic [63:0] base = (burst.addr & ~64'h7) + 64'(8 * burst.beat);
      vif.rvalid <= 1'b1;
      vif.rid <= burst.id;
      vif.rdata <= read_word(base);
      vif.rresp <= burst.resp;
      vif.rlast <= (burst.beat == burst.len);
    end else begin
      vif.rvalid <= 1'b0;
      vif.rlast  <= 1'b0;
    end
  endtask
endclass
