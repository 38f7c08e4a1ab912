rtl/pkg/mnr_pkg.sv
rtl/rx/mnr_rx_cond.sv
rtl/checkers/mnr_rx_cond_chk.sv
dv/unit/front_cond/tb_front_cond.sv
