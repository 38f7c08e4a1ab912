+incdir+dv/unit/sts_accum
rtl/pkg/mnr_pkg.sv
rtl/lib/mnr_ram_1r1w.sv
rtl/rx/mnr_rx_header_pkg.sv
rtl/rx/mnr_rx_fp_power.sv
rtl/rx/mnr_rx_sts_pkg.sv
rtl/rx/mnr_rx_sts_place.sv
rtl/rx/mnr_rx_engine_pkg.sv
rtl/rx/mnr_rx_engine_read.sv
rtl/checkers/mnr_rx_engine_read_chk.sv
rtl/rx/mnr_rx_sts.sv
rtl/rx/mnr_rx_sts_multiply.sv
rtl/rx/mnr_rx_sts_scale.sv
rtl/rx/mnr_rx_sts_edge.sv
rtl/rx/mnr_rx_sts_check.sv
rtl/checkers/mnr_rx_sts_place_chk.sv
rtl/checkers/mnr_rx_sts_chk.sv
rtl/checkers/mnr_rx_sts_check_chk.sv
dv/unit/sts_accum/mnr_sts_accum_tb.sv
