rtl/pkg/mnr_pkg.sv
rtl/rx/mnr_rx_delim.sv
rtl/checkers/mnr_rx_delim_chk.sv
dv/unit/delim_detect/mnr_delim_detect_tb.sv
