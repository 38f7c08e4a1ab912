// Receive payload byte packer

module mnr_dma_pack
  import mnr_pkg::*;
#(
    localparam int STROBE_WIDTH = AXI_DATA_WIDTH / 8,
    localparam int INDEX_WIDTH  = $clog2(STROBE_WIDTH)
) (
    input logic clk,
    input logic rst_n,

    // Operation control
    input logic                            client_pack_started,
    input logic                            client_pack_open,
    input logic [PAYLOAD_LENGTH_WIDTH-1:0] seq_pack_length,

    // Byte stream without backpressure
    input logic       rx_pack_byte_valid,
    input logic [7:0] rx_pack_byte,

    // Word feed
    input  logic                      client_pack_ready,
    output logic                      pack_client_push,
    output logic [AXI_DATA_WIDTH-1:0] pack_client_data,
    output logic [  STROBE_WIDTH-1:0] pack_client_strobe,
    output logic                      pack_client_finished,
    output logic                      pack_client_truncated,

    // Overrun, registered one-clock pulse
    output logic pack_seq_overrun
);

  logic [PAYLOAD_LENGTH_WIDTH-1:0] bytes_left_q;
  logic [INDEX_WIDTH-1:0] index_q;
  logic [AXI_DATA_WIDTH-1:0] word_q;
  logic [STROBE_WIDTH-1:0] strobe_q;
  logic complete_q;
  logic overrun_q;
  logic overrun_event_q;

  logic accept;
  logic room;
  logic take;
  logic overrun;
  logic [STROBE_WIDTH-1:0] byte_select;

  // Accept or drop a byte
  assign pack_client_push = complete_q && client_pack_ready;
  assign room = !complete_q || pack_client_push;
  assign accept = client_pack_open && rx_pack_byte_valid && bytes_left_q != '0 && !overrun_q;
  assign take = accept && room;
  assign overrun = accept && !room;
  assign byte_select = STROBE_WIDTH'(1) << index_q;

  // Place the byte
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < STROBE_WIDTH; lane++) begin
      if (take && byte_select[lane]) begin
        word_q[8*lane+:8] <= rx_pack_byte;
      end
    end
  end

  // Track the packed word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bytes_left_q <= '0;
      index_q <= '0;
      strobe_q <= '0;
      complete_q <= 1'b0;
      overrun_q <= 1'b0;
    end else if (client_pack_started) begin
      bytes_left_q <= seq_pack_length;
      index_q <= '0;
      strobe_q <= '0;
      complete_q <= 1'b0;
      overrun_q <= 1'b0;
    end else begin
      if (take) begin
        bytes_left_q <= bytes_left_q - 1'b1;
        index_q <= (bytes_left_q == 1) ? '0 : index_q + 1'b1;
        strobe_q <= (pack_client_push ? '0 : strobe_q) | byte_select;
        complete_q <= index_q == INDEX_WIDTH'(STROBE_WIDTH - 1) || bytes_left_q == 1;
      end else if (pack_client_push) begin
        strobe_q   <= '0;
        complete_q <= 1'b0;
      end
      if (overrun) begin
        overrun_q <= 1'b1;
      end
    end
  end

  // Flag the overrun
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_event_q <= 1'b0;
    end else begin
      overrun_event_q <= overrun;
    end
  end

  assign pack_client_data = word_q;
  assign pack_client_strobe = strobe_q;
  assign pack_client_finished = (bytes_left_q == '0 || overrun_q) && !complete_q;
  assign pack_client_truncated = overrun_q;
  assign pack_seq_overrun = overrun_event_q;

endmodule
