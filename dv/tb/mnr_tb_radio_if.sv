// ADC, DAC and RF control ports

interface mnr_tb_radio_if (
    input logic clk,
    input logic rst_n
);
  import mnr_pkg::*;

  mnr_iq8_t [ NUM_ANTENNAS-1:0][NUM_LANES-1:0] adc_sample;
  mnr_iq8_t [    NUM_LANES-1:0]                dac_sample;
  logic                                        dac_enable;
  logic                                        rf_valid;
  logic                                        rf_ready;
  logic     [RF_GAIN_WIDTH-1:0]                rf_gain;
  logic     [              1:0]                rf_mode;
endinterface
