rtl/pkg/mnr_pkg.sv
rtl/rx/mnr_rx_fp_fit_table_pkg.sv
rtl/lib/mnr_ram_1r1w.sv
rtl/rx/mnr_rx_fp_fit_decide.sv
rtl/rx/mnr_rx_fp_fit_square.sv
rtl/rx/mnr_rx_fp_fit_walk.sv
rtl/rx/mnr_rx_fp_fit.sv
rtl/checkers/mnr_rx_fp_fit_chk.sv
dv/unit/fp_fit/mnr_fp_fit_model_pkg.sv
dv/unit/fp_fit/mnr_fp_fit_tb.sv
