rtl/pkg/mnr_pkg.sv
rtl/rx/mnr_rx_engine_pkg.sv
rtl/rx/mnr_rx_header_pkg.sv
rtl/rx/mnr_rx_cordic.sv
rtl/rx/mnr_rx_fp_power.sv
rtl/rx/mnr_rx_fp_weight.sv
rtl/rx/mnr_rx_fp_fit_table_pkg.sv
rtl/rx/mnr_rx_fp_fit.sv
rtl/rx/mnr_rx_fp_stamp.sv
rtl/rx/mnr_rx_fp.sv
rtl/checkers/mnr_rx_fp_chk.sv
rtl/checkers/mnr_rx_fp_weight_chk.sv
+incdir+dv/model
dv/model/mnr_model_pkg.sv
dv/unit/fp_fit/mnr_fp_fit_model_pkg.sv
dv/unit/fp_search/mnr_fp_engine_stub.sv
dv/unit/fp_search/mnr_fp_search_tb.sv
