rtl/pkg/mnr_pkg.sv
rtl/rx/mnr_rx_sts_pkg.sv
rtl/rx/mnr_rx_result.sv
rtl/checkers/mnr_rx_result_chk.sv
+incdir+dv/tb
dv/unit/rx_result/mnr_rx_result_tb.sv
