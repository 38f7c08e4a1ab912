rtl/pkg/mnr_pkg.sv
rtl/rx/mnr_rx_engine_pkg.sv
rtl/rx/mnr_rx_header_pkg.sv
rtl/rx/mnr_rx_fp_power.sv
rtl/rx/mnr_rx_fp_weight.sv
rtl/rx/mnr_rx_fp_fit_table_pkg.sv
rtl/lib/mnr_ram_1r1w.sv
rtl/rx/mnr_rx_fp_fit_decide.sv
rtl/rx/mnr_rx_fp_fit_square.sv
rtl/rx/mnr_rx_fp_fit_walk.sv
rtl/rx/mnr_rx_fp_fit.sv
rtl/lib/mnr_cordic_stage.sv
rtl/lib/mnr_cordic.sv
rtl/rx/mnr_rx_fp_angle.sv
rtl/rx/mnr_rx_fp_stamp.sv
rtl/rx/mnr_rx_fp_window.sv
rtl/rx/mnr_rx_fp_level.sv
rtl/rx/mnr_rx_fp.sv
rtl/checkers/mnr_cordic_chk.sv
rtl/checkers/mnr_rx_fp_chk.sv
rtl/checkers/mnr_rx_fp_weight_chk.sv
+incdir+dv/model
dv/model/mnr_model_pkg.sv
rtl/checkers/mnr_rx_fp_fit_chk.sv
dv/unit/fp_fit/mnr_fp_fit_model_pkg.sv
dv/unit/fp_search/mnr_fp_engine_stub.sv
dv/unit/fp_search/mnr_fp_search_tb.sv
