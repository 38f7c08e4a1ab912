// Label checker

module mnr_rx_label_chk
  import mnr_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic              [TAP_WIDTH-1:0] frame_taps,
    input logic                              enable_p2,
    input logic              [         15:0] history_valid_q,
    input mnr_label_bundle_t                 label_corr_bundle_p2
);

  default clocking @(posedge clk);
  endclocking

  // The reset only disables the properties and drives no flop here.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  typedef struct packed {
    logic [FRAME_WIDTH-1:0] frame;
    logic [TAP_WIDTH-1:0]   tap;
  } position_t;

  // The valid and repeat bits of a label are not part of its position.
  // verilator lint_off UNUSEDSIGNAL
  function automatic position_t position(input mnr_label_t label);
    return '{frame: label.frame, tap: label.tap};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic position_t advance(input position_t from, input int steps,
                                        input logic [TAP_WIDTH-1:0] taps);
    position_t to;
    to = from;
    for (int step = 0; step < steps; step++) begin
      if (to.tap == taps - 1'b1) begin
        to.tap   = '0;
        to.frame = to.frame + 1'b1;
      end else begin
        to.tap = to.tap + 1'b1;
      end
    end
    return to;
  endfunction

  mnr_label_t [NUM_LANES-1:0] lane;
  mnr_label_t previous_last;
  int lane_zero_step;

  assign lane = label_corr_bundle_p2.lane;
  assign lane_zero_step = label_corr_bundle_p2.skip ? 2 : lane[0].repeat_tap ? 0 : 1;

  always_ff @(posedge clk) begin
    previous_last <= lane[NUM_LANES-1];
  end

  // Taps within the frame and lanes in order
  for (genvar index = 0; index < NUM_LANES; index++) begin : g_lane
    tap_range :
    assert property (enable_p2 |-> lane[index].tap < frame_taps)
    else $error("lane %0d tap %0d beyond the frame", index, lane[index].tap);

    if (index > 0) begin : g_order
      lane_order :
      assert property (enable_p2 |-> position(
          lane[index]
      ) == advance(
          position(lane[index-1]), 1, frame_taps
      ))
      else $error("lane %0d does not follow lane %0d", index, index - 1);

      repeat_lane_zero :
      assert property (!lane[index].repeat_tap)
      else $error("repeat flag on lane %0d", index);
    end
  end

  // Slips
  one_slip :
  assert property (!(label_corr_bundle_p2.skip && lane[0].repeat_tap))
  else $error("skip and repeat in one clock");

  lane_zero_follows :
  assert property (enable_p2 && $past(
      enable_p2
  ) && !label_corr_bundle_p2.jump |-> position(
      lane[0]
  ) == advance(
      position(previous_last), lane_zero_step, frame_taps
  ))
  else $error("lane 0 does not follow the previous label");

  skipped_tap :
  assert property (enable_p2 && label_corr_bundle_p2.skip |->
                   label_corr_bundle_p2.skip_frame == advance(
      position(previous_last), 1, frame_taps
  ).frame && label_corr_bundle_p2.skip_tap == advance(
      position(previous_last), 1, frame_taps
  ).tap)
  else $error("skip report does not name the passed tap");

  // Restart and idle values
  first_label :
  assert property (enable_p2 && !$past(enable_p2) |-> position(lane[0]) == '0)
  else $error("first label after enable is not tap 0 of frame 0");

  idle_output :
  assert property (!enable_p2 |-> label_corr_bundle_p2 == '0)
  else $error("labels not idle while disabled");

  idle_history :
  assert property (!enable_p2 |=> history_valid_q == '0)
  else $error("boundary history kept while disabled");

  // Gather repeated taps over the lanes
  logic repeat_seen;

  always_comb begin
    repeat_seen = 1'b0;
    for (int index = 0; index < NUM_LANES; index++) begin
      repeat_seen = repeat_seen || (lane[index].valid && lane[index].repeat_tap);
    end
  end

  // Cover both slip directions
  c_slip_skip :
  cover property (enable_p2 && label_corr_bundle_p2.skip);

  c_slip_repeat :
  cover property (enable_p2 && repeat_seen);

endmodule

bind mnr_rx_label mnr_rx_label_chk u_mnr_rx_label_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .frame_taps          (frame_taps),
    .enable_p2           (enable_p2),
    .history_valid_q     (history_valid_q),
    .label_corr_bundle_p2(label_corr_bundle_p2)
);
