// Delimiter decisions, metric and confirmation
//
// API
//   new(cfg)
//   decision(y, h)          z of one frame from the reference taps of both antennas
//   step(frame, z)          returns DELIM_IDLE, DELIM_CANDIDATE or DELIM_CONFIRM
//   reference, metric       A and M_s after the last step
//   last_frame              frame named by a confirmed candidate
//   decisions[frame], metrics[frame]

typedef enum int {
  DELIM_IDLE,
  DELIM_CANDIDATE,
  DELIM_CONFIRM
} mnr_model_delim_e;

class mnr_model_delimiter;

  localparam longint H_LIMIT = 32767;

  mnr_cfg_t cfg;
  longint decisions[int];
  longint metrics[int];
  longint reference;
  bit started;
  bit pending;
  int candidate_frame;
  longint candidate_metric;
  longint metric;
  int last_frame;

  function new(mnr_cfg_t cfg);
    this.cfg = cfg;
    reference = 0;
    started = 0;
    pending = 0;
    last_frame = -1;
  endfunction

  function longint decision(mnr_iq15_t y[NUM_ANTENNAS][3], mnr_model_complex_t h[NUM_ANTENNAS][3]);
    longint z = 0;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int n = 0; n < 3; n++) begin
        longint h_i = mnr_model_math::saturate(h[a][n].i >>> cfg.delim_shift, H_LIMIT);
        longint h_q = mnr_model_math::saturate(h[a][n].q >>> cfg.delim_shift, H_LIMIT);
        z += longint'(y[a][n].i) * h_i + longint'(y[a][n].q) * h_q;
      end
    end
    return z;
  endfunction

  function mnr_model_delim_e step(int frame, longint z);
    bit candidate;
    decisions[frame] = z;
    metric = 0;
    for (int i = 0; i < DELIM_SYMBOLS; i++) begin
      int index = frame - (DELIM_SYMBOLS - 1) + i;
      if (decisions.exists(index)) metric += MODEL_DELIM[i] * decisions[index];
    end
    metrics[frame] = metric;

    // Start the reference at the first decision
    if (!started) begin
      started   = 1;
      reference = z;
      return DELIM_IDLE;
    end

    // Confirm a pending candidate
    if (pending && metric < candidate_metric) begin
      pending = 0;
      last_frame = candidate_frame;
      return DELIM_CONFIRM;
    end

    candidate = (16 * metric >= longint'(cfg.delim_beta) * reference) && (reference > 0);
    if (candidate) begin
      pending = 1;
      candidate_frame = frame;
      candidate_metric = metric;
      return DELIM_CANDIDATE;
    end
    pending = 0;
    reference += (z - reference) >>> 3;
    return DELIM_IDLE;
  endfunction

endclass
