// Ternary correlator of both antennas

class mnr_model_correlator;

  int code[$];
  int span;
  int invalid;
  mnr_model_sample_t window[$];

  function new(int code[$]);
    this.code = code;
    span = SAMPLES_PER_ELEMENT * (code.size() - 1) + 1;
    invalid = 0;
  endfunction

  function bit push(mnr_model_sample_t sample, int clock, ref mnr_model_corr_t out);
    window.push_back(sample);
    if (!sample.label.valid) invalid++;
    if (window.size() < span) return 0;
    out = '0;
    out.label = window[0].label;
    out.valid = (invalid == 0);
    out.input_clock = window[0].input_clock;
    out.ready_clock = clock;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      int sum_i = 0;
      int sum_q = 0;
      foreach (code[k]) begin
        if (code[k] != 0) begin
          sum_i += code[k] * int'(window[SAMPLES_PER_ELEMENT*k].x[a].i);
          sum_q += code[k] * int'(window[SAMPLES_PER_ELEMENT*k].x[a].q);
        end
      end
      out.y[a].i = CORR_WIDTH'(sum_i);
      out.y[a].q = CORR_WIDTH'(sum_q);
    end
    if (!window[0].label.valid) invalid--;
    void'(window.pop_front());
    return 1;
  endfunction

endclass
