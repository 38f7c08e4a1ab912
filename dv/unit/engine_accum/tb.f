rtl/pkg/mnr_pkg.sv
rtl/lib/mnr_ram_1r1w.sv
rtl/rx/mnr_rx_corr_pkg.sv
rtl/rx/mnr_rx_corr_lane.sv
rtl/rx/mnr_rx_corr_label.sv
rtl/rx/mnr_rx_corr.sv
rtl/rx/mnr_rx_engine_pkg.sv
rtl/rx/mnr_rx_engine_update.sv
rtl/rx/mnr_rx_engine_read.sv
rtl/rx/mnr_rx_engine.sv
rtl/checkers/mnr_rx_corr_chk.sv
rtl/checkers/mnr_rx_corr_label_chk.sv
rtl/checkers/mnr_rx_engine_chk.sv
rtl/checkers/mnr_rx_engine_read_chk.sv
dv/unit/engine_accum/mnr_engine_accum_tb.sv
