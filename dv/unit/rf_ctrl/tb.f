rtl/pkg/mnr_pkg.sv
rtl/seq/mnr_rf_ctrl.sv
rtl/checkers/mnr_rf_ctrl_watch.sv
rtl/checkers/mnr_rf_ctrl_chk.sv
+incdir+dv/tb
dv/unit/rf_ctrl/mnr_rf_ctrl_tb.sv
