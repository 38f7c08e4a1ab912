// Header demodulation and check

localparam int MODEL_HEADER_SAMPLES = HEADER_BITS * HEADER_PERIODS_PER_BIT * DATA_PERIOD_SAMPLES;
localparam int MODEL_HEADER_GUARD_FRAMES = GUARD_SYMBOLS + 1;
localparam int MODEL_RAKE_LEAD = 2;

class mnr_model_header;

  int taps;
  int p_ref;
  int sequence_samples;
  bit armed;
  bit complete;
  bit late_start;
  int header_frame;
  longint sum_i[HEADER_BITS][NUM_ANTENNAS][MODEL_RAKE_TAPS];
  longint sum_q[HEADER_BITS][NUM_ANTENNAS][MODEL_RAKE_TAPS];
  longint soft_value[HEADER_BITS];
  longint quadrature[HEADER_BITS];
  bit bits[HEADER_BITS];
  logic [HEADER_FIELD_BITS-1:0] fields;
  bit crc_ok;
  int open_bit;
  bit span_closed;
  int closed_bit;

  function new();
    armed = 0;
    complete = 0;
    late_start = 0;
    fields = '0;
    crc_ok = 0;
  endfunction

  function void start(mnr_cfg_t cfg, int last_frame);
    taps = SAMPLES_PER_ELEMENT * int'(cfg.code_len);
    p_ref = int'(cfg.p_ref);
    sequence_samples = STS_PULSE_SPACING * int'(cfg.sts_pulses);
    header_frame = last_frame + MODEL_HEADER_GUARD_FRAMES;
    foreach (sum_i[j, a, w]) begin
      sum_i[j][a][w] = 0;
      sum_q[j][a][w] = 0;
    end
    armed = 1;
    complete = 0;
    late_start = 0;
    open_bit = 0;
    span_closed = 0;
  endfunction

  function void push(mnr_model_label_t label, mnr_iq8_t x[NUM_ANTENNAS], bit sample_valid);
    longint position;
    int bit_index;
    int pulse;
    int w;
    if (!armed || complete || label.repeat_tap) return;
    if (label.frame < header_frame - 1) return;

    // Position from the labels alone
    position = longint'(taps) * (label.frame - header_frame) + label.tap - (p_ref - MODEL_RAKE_LEAD) -
        sequence_samples;

    // Close the open bit on the first position past it, usable or not
    if (open_bit < HEADER_BITS &&
        position >= longint'(open_bit + 1) * HEADER_PERIODS_PER_BIT * DATA_PERIOD_SAMPLES) begin
      span_closed = 1;
      closed_bit  = open_bit;
      open_bit++;
    end
    if (position >= MODEL_HEADER_SAMPLES) begin
      complete = 1;
      return;
    end
    if (position < 0 || !label.valid || !sample_valid) return;
    bit_index = int'(position / (HEADER_PERIODS_PER_BIT * DATA_PERIOD_SAMPLES));
    pulse = int'((position / SAMPLES_PER_ELEMENT) % DATA_PULSES);
    w = int'(position % MODEL_RAKE_TAPS);

    // Despread into the tap sums of the bit
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      sum_i[bit_index][a][w] += MODEL_SPREAD[pulse] * int'(x[a].i);
      sum_q[bit_index][a][w] += MODEL_SPREAD[pulse] * int'(x[a].q);
    end
  endfunction

  // Flag a start that comes after the first header frame has begun
  function void note_front(int frame);
    if (armed && frame >= header_frame && !complete) late_start = 1;
  endfunction

  function void bit_value(int j, mnr_model_complex_t weight[NUM_ANTENNAS][MODEL_RAKE_TAPS],
                          output longint soft_sum, output longint imaginary);
    soft_sum  = 0;
    imaginary = 0;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int w = 0; w < MODEL_RAKE_TAPS; w++) begin
        soft_sum += weight[a][w].i * sum_i[j][a][w] + weight[a][w].q * sum_q[j][a][w];
        imaginary += weight[a][w].i * sum_q[j][a][w] - weight[a][w].q * sum_i[j][a][w];
      end
    end
  endfunction

  function void decide(mnr_model_complex_t weight[NUM_ANTENNAS][MODEL_RAKE_TAPS]);
    logic [15:0] crc = HEADER_CRC_INIT;
    for (int j = 0; j < HEADER_BITS; j++) begin
      bit_value(j, weight, soft_value[j], quadrature[j]);
      bits[j] = (soft_value[j] < 0);
      crc = mnr_model_crc::update(crc, bits[j]);
      if (j < HEADER_FIELD_BITS) fields[j] = bits[j];
    end
    crc_ok = (crc == 16'h0000);
  endfunction

endclass
