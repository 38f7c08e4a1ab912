// Menorca-UWB testbench classes

package mnr_tb_pkg;
  import mnr_pkg::*;

  localparam int AXI_ADDR_WIDTH = 40;

  typedef class mnr_tb_env;

  `include "mnr_tb_log.svh"
  `include "mnr_tb_track_log.svh"
  `include "mnr_tb_abort_log.svh"
  `include "mnr_tb_regmap.svh"
  `include "mnr_tb_axil_master.svh"
  `include "mnr_tb_axi_memory.svh"
  `include "mnr_tb_dac_monitor.svh"
  `include "mnr_tb_channel.svh"
  `include "mnr_tb_adc_driver.svh"
  `include "mnr_tb_rf_model.svh"
  `include "mnr_tb_scoreboard.svh"
  `include "mnr_tb_env.svh"
  `include "mnr_tb_test.svh"
endpackage
