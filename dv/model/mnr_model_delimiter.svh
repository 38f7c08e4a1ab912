// Delimiter decisions, metric and confirmation

typedef enum int {
  DELIM_NONE,
  DELIM_CANDIDATE,
  DELIM_CONFIRM,
  DELIM_REPLACE,
  DELIM_REJECT
} mnr_model_delim_e;

localparam int MODEL_DELIM_WEIGHT_BITS = 16;
localparam int MODEL_DELIM_BETA_SCALE = 256;

class mnr_model_delimiter;

  mnr_cfg_t cfg;
  longint decisions[int];
  longint metrics[int];
  longint references[int];
  longint window[$];
  int count;
  bit pending;
  int candidate_frame;
  longint candidate_metric;
  mnr_model_complex_t candidate_h[NUM_ANTENNAS][3];
  longint metric;
  longint reference;
  int start_frame;
  int last_frame;

  function new(mnr_cfg_t cfg);
    this.cfg = cfg;
    count = 0;
    pending = 0;
    metric = 0;
    reference = 0;
    start_frame = 0;
    last_frame = -1;
  endfunction

  function void restart(int frame);
    start_frame = frame;
    window.delete();
    count   = 0;
    pending = 0;
  endfunction

  // The decision takes the whole H, and DELIM_SHIFT does not enter it
  function longint weight(longint h);
    return h;
  endfunction

  function longint decision(mnr_iq15_t y[NUM_ANTENNAS][3], mnr_model_complex_t h[NUM_ANTENNAS][3]);
    longint z = 0;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int n = 0; n < 3; n++) begin
        mnr_model_complex_t taps = pending ? candidate_h[a][n] : h[a][n];
        z += longint'(y[a][n].i) * weight(taps.i) + longint'(y[a][n].q) * weight(taps.q);
      end
    end
    return z;
  endfunction

  // Candidate rule of the latest window
  function bit is_candidate();
    return count >= DELIM_SYMBOLS && metric > 0 &&
        MODEL_DELIM_BETA_SCALE * metric >= longint'(cfg.delim_beta) * reference;
  endfunction

  function mnr_model_delim_e step(int frame, longint z, mnr_model_complex_t h[NUM_ANTENNAS][3],
                                  bit allowed);
    bit candidate;

    // Slide the window of the last eight decisions
    window.push_back(z);
    if (window.size() > DELIM_SYMBOLS) void'(window.pop_front());
    count++;
    metric = 0;
    reference = 0;
    foreach (window[n]) begin
      int index = DELIM_SYMBOLS - window.size() + n;
      metric += MODEL_DELIM[index] * window[n];
      reference += (window[n] < 0) ? -window[n] : window[n];
    end
    decisions[frame] = z;
    metrics[frame] = metric;
    references[frame] = reference;
    candidate = allowed && is_candidate();

    // Settle a pending candidate
    if (pending) begin
      if (metric < candidate_metric) begin
        pending = 0;
        last_frame = candidate_frame;
        return DELIM_CONFIRM;
      end
      if (candidate) begin
        candidate_frame  = frame;
        candidate_metric = metric;
        return DELIM_REPLACE;
      end
      pending = 0;
      return DELIM_REJECT;
    end

    if (candidate) begin
      pending = 1;
      candidate_frame = frame;
      candidate_metric = metric;
      candidate_h = h;
      return DELIM_CANDIDATE;
    end
    return DELIM_NONE;
  endfunction

endclass
