// AXI4 slave memory for the DMA tests

`timescale 1ns / 1ps

module mnr_dma_tb_memory
  import mnr_pkg::*;
#(
    parameter int ADDR_WIDTH = 40
) (
    input logic clk,
    input logic rst_n,

    input  logic                      s_axi_awvalid,
    output logic                      s_axi_awready,
    input  logic [  AXI_ID_WIDTH-1:0] s_axi_awid,
    input  logic [    ADDR_WIDTH-1:0] s_axi_awaddr,
    input  logic [               7:0] s_axi_awlen,
    input  logic [               2:0] s_axi_awsize,
    input  logic [               1:0] s_axi_awburst,
    input  logic                      s_axi_wvalid,
    output logic                      s_axi_wready,
    input  logic [AXI_DATA_WIDTH-1:0] s_axi_wdata,
    input  logic [               7:0] s_axi_wstrb,
    input  logic                      s_axi_wlast,
    output logic                      s_axi_bvalid,
    input  logic                      s_axi_bready,
    output logic [  AXI_ID_WIDTH-1:0] s_axi_bid,
    output logic [               1:0] s_axi_bresp,
    input  logic                      s_axi_arvalid,
    output logic                      s_axi_arready,
    input  logic [  AXI_ID_WIDTH-1:0] s_axi_arid,
    input  logic [    ADDR_WIDTH-1:0] s_axi_araddr,
    input  logic [               7:0] s_axi_arlen,
    input  logic [               2:0] s_axi_arsize,
    input  logic [               1:0] s_axi_arburst,
    output logic                      s_axi_rvalid,
    input  logic                      s_axi_rready,
    output logic [  AXI_ID_WIDTH-1:0] s_axi_rid,
    output logic [AXI_DATA_WIDTH-1:0] s_axi_rdata,
    output logic [               1:0] s_axi_rresp,
    output logic                      s_axi_rlast
);

  localparam int BytesPerBeat = AXI_DATA_WIDTH / 8;
  localparam logic [1:0] RespOkay = 2'b00;

  typedef struct {
    logic [AXI_ID_WIDTH-1:0] id;
    longint unsigned addr;
    int len;
    logic [1:0] resp;
    longint due;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_WIDTH-1:0] data;
    logic [7:0] strobe;
    logic last;
  } beat_t;

  // Knobs, set by the test
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  int ar_ready_percent = 100;
  int r_valid_percent = 100;
  int b_valid_percent = 100;
  bit aw_hold_low = 1'b0;
  bit w_hold_low = 1'b0;
  bit ar_hold_low = 1'b0;
  int delay_min = 0;
  int delay_max = 0;
  longint unsigned error_base = 0;
  longint unsigned error_limit = 0;
  logic [1:0] error_code = 2'b10;
  longint unsigned late_base = 0;
  longint unsigned late_limit = 0;
  int late_delay = 0;

  // Observed traffic
  int protocol_errors = 0;
  int aw_count = 0;
  int ar_count = 0;
  int b_count = 0;
  int r_count = 0;
  int writes_open = 0;
  int reads_open = 0;
  int writes_open_by_id[1<<AXI_ID_WIDTH];
  int reads_open_by_id[1<<AXI_ID_WIDTH];
  int max_writes_open = 0;
  int max_reads_open = 0;
  int max_burst_beats = 0;
  int partial_strobes = 0;
  int zero_strobes = 0;
  int boundary_bursts = 0;

  logic [7:0] memory[longint unsigned];

  burst_t aw_queue[$];
  beat_t w_queue[$];
  int w_beat_index;
  burst_t b_pending[$];
  burst_t ar_pending[$];
  burst_t r_current;
  bit r_active;
  int r_beat;
  longint cycle;

  // Unwritten bytes read as a fixed pattern of their address
  function automatic logic [7:0] background(longint unsigned addr);
    return 8'((addr * 37) ^ (addr >> 7) ^ 64'h5a);
  endfunction

  function automatic logic [7:0] read_byte(longint unsigned addr);
    if (memory.exists(addr)) begin
      return memory[addr];
    end
    return background(addr);
  endfunction

  function automatic bit in_range(longint unsigned addr, longint unsigned base,
                                  longint unsigned limit);
    return addr >= base && addr < limit;
  endfunction

  function automatic longint response_due(longint unsigned addr);
    if (in_range(addr, late_base, late_limit)) begin
      return cycle + late_delay;
    end
    return cycle + $urandom_range(delay_max, delay_min);
  endfunction

  function automatic logic [1:0] response_code(longint unsigned addr);
    return in_range(addr, error_base, error_limit) ? error_code : RespOkay;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Check one address against the burst rules
  function automatic void check_address(string channel, longint unsigned addr, int len,
                                        logic [2:0] size, logic [1:0] burst);
    if (len >= AXI_MAX_BURST || size != 3'd3 || burst != 2'b01 || addr % BytesPerBeat != 0) begin
      protocol_errors++;
      $display("[memory] %s bad burst: addr %h len %0d size %0d burst %0d", channel, addr, len,
               size, burst);
    end
    if ((addr % 4096) + (len + 1) * BytesPerBeat > 4096) begin
      protocol_errors++;
      $display("[memory] %s crosses 4 KB: addr %h len %0d", channel, addr, len);
    end
    if ((addr % 4096) + (len + 1) * BytesPerBeat == 4096) begin
      boundary_bursts++;
    end
    if (len + 1 > max_burst_beats) begin
      max_burst_beats = len + 1;
    end
  endfunction

  // Pick a response whose ID has no older one waiting
  function automatic int pick_response();
    int candidates[$];
    bit seen[logic [AXI_ID_WIDTH-1:0]];
    foreach (b_pending[index]) begin
      if (!seen.exists(b_pending[index].id)) begin
        seen[b_pending[index].id] = 1'b1;
        if (b_pending[index].due <= cycle) begin
          candidates.push_back(index);
        end
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      b_pending.delete();
      ar_pending.delete();
      w_beat_index = 0;
      r_active = 1'b0;
      r_beat = 0;
      writes_open = 0;
      reads_open = 0;
      writes_open_by_id = '{default: 0};
      reads_open_by_id = '{default: 0};
      s_axi_awready <= 1'b0;
      s_axi_wready <= 1'b0;
      s_axi_arready <= 1'b0;
      s_axi_bvalid <= 1'b0;
      s_axi_bid <= '0;
      s_axi_bresp <= '0;
      s_axi_rvalid <= 1'b0;
      s_axi_rid <= '0;
      s_axi_rdata <= '0;
      s_axi_rresp <= '0;
      s_axi_rlast <= 1'b0;
    end else begin
      cycle++;

      // Accept addresses and data
      if (s_axi_awvalid && s_axi_awready) begin
        burst_t burst;
        burst.id   = s_axi_awid;
        burst.addr = longint'(s_axi_awaddr);
        burst.len  = int'(s_axi_awlen);
        check_address("AW", burst.addr, burst.len, s_axi_awsize, s_axi_awburst);
        aw_queue.push_back(burst);
        aw_count++;
        writes_open++;
        writes_open_by_id[s_axi_awid]++;
        if (writes_open > max_writes_open) begin
          max_writes_open = writes_open;
        end
      end
      if (s_axi_wvalid && s_axi_wready) begin
        beat_t beat;
        beat.data   = s_axi_wdata;
        beat.strobe = s_axi_wstrb;
        beat.last   = s_axi_wlast;
        w_queue.push_back(beat);
        if (s_axi_wstrb == '0) begin
          zero_strobes++;
        end else if (s_axi_wstrb != '1) begin
          partial_strobes++;
        end
      end

      // Apply beats in address order
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        beat_t  beat;
        burst_t burst;
        beat  = w_queue.pop_front();
        burst = aw_queue[0];
        for (int lane = 0; lane < BytesPerBeat; lane++) begin
          if (beat.strobe[lane]) begin
            memory[burst.addr+w_beat_index*BytesPerBeat+lane] = beat.data[8*lane+:8];
          end
        end
        if (beat.last != (w_beat_index == burst.len)) begin
          protocol_errors++;
          $display("[memory] WLAST %0d on beat %0d of len %0d at %h", beat.last, w_beat_index,
                   burst.len, burst.addr);
        end
        if (w_beat_index == burst.len) begin
          burst.resp = response_code(burst.addr);
          burst.due  = response_due(burst.addr);
          b_pending.push_back(burst);
          void'(aw_queue.pop_front());
          w_beat_index = 0;
        end else begin
          w_beat_index++;
        end
      end

      // Write responses
      if (s_axi_bvalid && s_axi_bready) begin
        b_count++;
        writes_open--;
        writes_open_by_id[s_axi_bid]--;
      end
      if (!s_axi_bvalid || s_axi_bready) begin
        int pick;
        pick = chance(b_valid_percent) ? pick_response() : -1;
        if (pick >= 0) begin
          s_axi_bvalid <= 1'b1;
          s_axi_bid <= b_pending[pick].id;
          s_axi_bresp <= b_pending[pick].resp;
          b_pending.delete(pick);
        end else begin
          s_axi_bvalid <= 1'b0;
        end
      end

      // Read addresses
      if (s_axi_arvalid && s_axi_arready) begin
        burst_t burst;
        burst.id   = s_axi_arid;
        burst.addr = longint'(s_axi_araddr);
        burst.len  = int'(s_axi_arlen);
        burst.resp = response_code(burst.addr);
        burst.due  = response_due(burst.addr);
        check_address("AR", burst.addr, burst.len, s_axi_arsize, s_axi_arburst);
        ar_pending.push_back(burst);
        ar_count++;
        reads_open++;
        reads_open_by_id[s_axi_arid]++;
        if (reads_open > max_reads_open) begin
          max_reads_open = reads_open;
        end
      end

      // Read data
      if (s_axi_rvalid && s_axi_rready) begin
        r_count++;
        if (s_axi_rlast) begin
          reads_open--;
          reads_open_by_id[s_axi_rid]--;
        end
      end
      if (!s_axi_rvalid || s_axi_rready) begin
        if (!r_active && ar_pending.size() != 0 && ar_pending[0].due <= cycle) begin
          r_current = ar_pending.pop_front();
          r_active = 1'b1;
          r_beat = 0;
        end
        if (r_active && chance(r_valid_percent)) begin
          logic [AXI_DATA_WIDTH-1:0] data;
          for (int lane = 0; lane < BytesPerBeat; lane++) begin
            data[8*lane+:8] = read_byte(r_current.addr + r_beat * BytesPerBeat + lane);
          end
          s_axi_rvalid <= 1'b1;
          s_axi_rid <= r_current.id;
          s_axi_rdata <= data;
          s_axi_rresp <= r_current.resp;
          s_axi_rlast <= r_beat == r_current.len;
          if (r_beat == r_current.len) begin
            r_active = 1'b0;
          end else begin
            r_beat++;
          end
        end else begin
          s_axi_rvalid <= 1'b0;
        end
      end

      // Random ready
      s_axi_awready <= !aw_hold_low && chance(aw_ready_percent);
      s_axi_wready  <= !w_hold_low && chance(w_ready_percent);
      s_axi_arready <= !ar_hold_low && chance(ar_ready_percent);
    end
  end

endmodule
