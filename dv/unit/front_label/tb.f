rtl/pkg/mnr_pkg.sv
rtl/rx/mnr_rx_label.sv
rtl/checkers/mnr_rx_label_chk.sv
dv/unit/front_label/tb_front_label.sv
