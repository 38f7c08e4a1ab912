rtl/pkg/mnr_pkg.sv
rtl/rx/mnr_rx_derot_table_pkg.sv
rtl/rx/mnr_rx_derot.sv
rtl/checkers/mnr_rx_derot_chk.sv
dv/unit/front_derot/tb_front_derot.sv
