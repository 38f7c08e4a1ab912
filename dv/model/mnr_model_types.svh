// Model record types

// One DAC clock as the model predicts it
typedef struct packed {
  logic [TIME_WIDTH-1:0] time_base;
  logic enable;
  mnr_iq8_t [NUM_LANES-1:0] sample;
} mnr_model_dac_clock_t;

// One ADC clock of both antennas
typedef struct packed {
  logic [TIME_WIDTH-1:0] time_base;
  mnr_iq8_t [NUM_ANTENNAS-1:0][NUM_LANES-1:0] sample;
} mnr_model_adc_clock_t;

// Wide complex value
typedef struct packed {
  longint i;
  longint q;
} mnr_model_complex_t;

// Label of one sample, with the skip that precedes it on lane 0
typedef struct packed {
  logic valid;
  logic repeat_tap;
  logic jump;
  int frame;
  int tap;
  logic skip;
  int skip_frame;
  int skip_tap;
  logic [TIME_WIDTH-1:0] port_time;
} mnr_model_label_t;

// Derotated sample of both antennas with its label
typedef struct packed {
  mnr_model_label_t label;
  int input_clock;
  mnr_iq8_t [NUM_ANTENNAS-1:0] x;
} mnr_model_sample_t;

// Correlator output of both antennas with its label and window validity
typedef struct packed {
  mnr_model_label_t label;
  logic valid;
  int input_clock;
  int ready_clock;
  mnr_iq15_t [NUM_ANTENNAS-1:0] y;
} mnr_model_corr_t;
