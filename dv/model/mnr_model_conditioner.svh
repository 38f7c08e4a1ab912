// Receive conditioning of one antenna

class mnr_model_conditioner;

  localparam int DC_WIDTH = 24;
  localparam int DC_FRACTION = 16;
  localparam int OUT_LIMIT = 127;

  mnr_cfg_t cfg;
  longint dc_i;
  longint dc_q;
  int hold;
  bit [NUM_LANES-1:0] clipped;

  function new(mnr_cfg_t cfg);
    this.cfg = cfg;
    dc_i = 0;
    dc_q = 0;
    hold = 0;
    clipped = '0;
  endfunction

  // Update one component of the DC estimate
  // The 24-bit estimate saturates, which only happens when DC_SHIFT is below 2.
  function longint dc_update(longint estimate, longint sum);
    int k = int'(cfg.dc_shift);
    longint limit = (longint'(1) << (DC_WIDTH - 1)) - 1;
    longint next = estimate + ((sum <<< DC_FRACTION) >>> k) - ((3 * estimate) >>> k);
    if (next > limit) return limit;
    if (next < -limit - 1) return -limit - 1;
    return next;
  endfunction

  function mnr_iq8_t [NUM_LANES-1:0] run(mnr_iq8_t [NUM_LANES-1:0] raw);
    mnr_iq8_t [NUM_LANES-1:0] result;
    longint offset_i = (dc_i + (longint'(1) << (DC_FRACTION - 1))) >>> DC_FRACTION;
    longint offset_q = (dc_q + (longint'(1) << (DC_FRACTION - 1))) >>> DC_FRACTION;
    longint sum_i = 0;
    longint sum_q = 0;

    for (int l = 0; l < NUM_LANES; l++) begin
      longint i = raw[l].i;
      longint q = raw[l].q;
      longint level;

      // Flag clipping
      clipped[l] = (i == -128 || i == 127 || q == -128 || q == 127);
      sum_i += i;
      sum_q += q;

      // Remove DC
      i -= offset_i;
      q -= offset_q;

      // Blank impulses
      level = ((i < 0) ? -i : i) + ((q < 0) ? -q : q);
      if (cfg.blank_level != 0 && level > cfg.blank_level) begin
        hold = int'(cfg.blank_hold);
        i = 0;
        q = 0;
      end else if (cfg.blank_level != 0 && hold > 0) begin
        hold--;
        i = 0;
        q = 0;
      end

      // Requantize
      result[l].i = 8'(mnr_model_math::saturate(i, OUT_LIMIT));
      result[l].q = 8'(mnr_model_math::saturate(q, OUT_LIMIT));
    end

    if (cfg.dc_enable) begin
      dc_i = dc_update(dc_i, sum_i);
      dc_q = dc_update(dc_q, sum_q);
    end
    return result;
  endfunction

endclass
