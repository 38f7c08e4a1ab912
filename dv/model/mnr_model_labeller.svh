// Clock NCO, labels and frame boundaries

class mnr_model_labeller;

  int taps;
  longint tau;
  logic signed [31:0] rate;
  bit started;
  int last_frame;
  int last_tap;
  bit jump_pending;
  int jump_delta;
  int skips;
  int repeats;
  logic [TIME_WIDTH-1:0] boundaries[int];
  int reference_tap;
  longint reference_phase[int];
  longint boundary_phase[int];

  function new(int code_len, logic signed [31:0] rate);
    taps = SAMPLES_PER_ELEMENT * code_len;
    tau = 0;
    this.rate = rate;
    started = 0;
    last_frame = 0;
    last_tap = 0;
    jump_pending = 0;
    jump_delta = 0;
    skips = 0;
    repeats = 0;
    reference_tap = 0;
  endfunction

  // Keep tau16 of the clock that carries tap P_REF or tap 0, a later copy replacing it
  function void note_phase(int frame, int tap);
    if (tap == reference_tap) reference_phase[frame] = tau >>> 16;
    if (tap == 0) boundary_phase[frame] = tau >>> 16;
  endfunction

  function void request_jump(int delta);
    jump_pending = 1;
    jump_delta   = delta;
  endfunction

  // Step one tap forward
  function void advance(ref int frame, ref int tap);
    tap++;
    if (tap == taps) begin
      tap = 0;
      frame++;
    end
  endfunction

  // A later tap 0 of the same frame, possible only after a jump, replaces the entry
  function void note_boundary(int frame, logic [TIME_WIDTH-1:0] port_time);
    boundaries[frame] = port_time;
  endfunction

  function void run(logic [TIME_WIDTH-1:0] time_base, ref mnr_model_label_t labels[NUM_LANES]);
    int frame = last_frame;
    int tap = last_tap;
    bit skip = 0;
    bit repeat_tap = 0;
    int skip_frame = 0;
    int skip_tap = 0;

    // Advance the timing phase
    if (!started) begin
      started = 1;
      frame = 0;
      tap = 0;
    end else begin
      tau += 3 * longint'(rate);
      if (tau >= (longint'(1) << 31)) begin
        skip = 1;
        tau -= longint'(1) << 32;
      end else if (tau < -(longint'(1) << 31)) begin
        repeat_tap = 1;
        tau += longint'(1) << 32;
      end
      if (skip) begin
        advance(frame, tap);
        skip_frame = frame;
        skip_tap   = tap;
        skips++;
      end
      if (repeat_tap) repeats++;
      else advance(frame, tap);
    end

    // Apply a pending re-phase
    labels[0] = '0;
    if (jump_pending) begin
      tap = (tap + jump_delta) % taps;
      labels[0].jump = 1;
      jump_pending = 0;
    end

    // Label the three lanes
    for (int l = 0; l < NUM_LANES; l++) begin
      if (l > 0) begin
        labels[l] = '0;
        advance(frame, tap);
      end
      labels[l].valid = 1;
      labels[l].frame = frame;
      labels[l].tap = tap;
      labels[l].port_time = mnr_model_math::time_add(time_base, UNITS_PER_SAMPLE * l);
      if (!(l == 0 && repeat_tap) && tap == 0) note_boundary(frame, labels[l].port_time);
      if (!(l == 0 && repeat_tap)) note_phase(frame, tap);
    end
    labels[0].repeat_tap = repeat_tap;
    labels[0].skip = skip;
    labels[0].skip_frame = skip_frame;
    labels[0].skip_tap = skip_tap;
    if (skip && skip_tap == 0)
      note_boundary(skip_frame, mnr_model_math::time_add(time_base, -UNITS_PER_SAMPLE));
    if (skip) note_phase(skip_frame, skip_tap);

    last_frame = frame;
    last_tap   = tap;
  endfunction

  function longint reference_at(int frame);
    return reference_phase.exists(frame) ? reference_phase[frame] : 0;
  endfunction

  function longint boundary_at(int frame);
    return boundary_phase.exists(frame) ? boundary_phase[frame] : 0;
  endfunction

  function bit has_boundary(int frame);
    return boundaries.exists(frame);
  endfunction

  function logic [TIME_WIDTH-1:0] boundary(int frame);
    return boundaries.exists(frame) ? boundaries[frame] : '0;
  endfunction

endclass
