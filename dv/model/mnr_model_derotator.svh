// Carrier NCO and derotator

class mnr_model_derotator;

  localparam int TABLE_SIZE = 256;
  localparam int OUT_LIMIT = 127;

  int cos_table[TABLE_SIZE];
  int sin_table[TABLE_SIZE];
  logic [31:0] phase;
  logic signed [31:0] rate;

  function new(logic signed [31:0] rate);
    for (int n = 0; n < TABLE_SIZE; n++) begin
      real angle = 2.0 * 3.14159265358979323846 * n / TABLE_SIZE;
      cos_table[n] = int'(255.0 * $cos(angle));
      sin_table[n] = int'(255.0 * $sin(angle));
    end
    phase = '0;
    this.rate = rate;
  endfunction

  function mnr_iq8_t rotate(mnr_iq8_t sample, int index);
    mnr_iq8_t result;
    longint   i = sample.i;
    longint   q = sample.q;
    longint   c = cos_table[index];
    longint   s = sin_table[index];
    result.i = 8'(mnr_model_math::saturate((i * c + q * s + 128) >>> 8, OUT_LIMIT));
    result.q = 8'(mnr_model_math::saturate((q * c - i * s + 128) >>> 8, OUT_LIMIT));
    return result;
  endfunction

  function mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] run(
      mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] samples);
    mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] result;
    for (int l = 0; l < NUM_LANES; l++) begin
      logic [31:0] lane_phase = phase + 32'(l) * rate;
      int index = int'(((lane_phase + 32'h0080_0000) >> 24) & 8'hFF);
      for (int a = 0; a < NUM_ANTENNAS; a++) result[a][l] = rotate(samples[a][l], index);
    end
    phase = phase + 32'd3 * rate;
    return result;
  endfunction

endclass
