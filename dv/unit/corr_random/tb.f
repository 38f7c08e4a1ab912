rtl/pkg/mnr_pkg.sv
rtl/rx/mnr_rx_corr_pkg.sv
rtl/rx/mnr_rx_corr_lane.sv
rtl/rx/mnr_rx_corr_label.sv
rtl/rx/mnr_rx_corr.sv
rtl/checkers/mnr_rx_corr_chk.sv
rtl/checkers/mnr_rx_corr_label_chk.sv
dv/unit/corr_random/mnr_corr_random_tb.sv
