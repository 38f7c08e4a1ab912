rtl/pkg/mnr_pkg.sv
rtl/rx/mnr_rx_notch_table_pkg.sv
rtl/rx/mnr_rx_notch_pkg.sv
rtl/lib/mnr_cordic_stage.sv
rtl/lib/mnr_cordic.sv
rtl/rx/mnr_rx_notch_adapt.sv
rtl/rx/mnr_rx_notch.sv
rtl/checkers/mnr_cordic_chk.sv
rtl/checkers/mnr_rx_notch_chk.sv
rtl/checkers/mnr_rx_notch_adapt_chk.sv
+incdir+dv/unit/notch_cw
dv/unit/notch_cw/tb_notch_cw.sv
