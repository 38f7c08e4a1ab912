rtl/pkg/mnr_pkg.sv
rtl/rx/mnr_rx_engine_pkg.sv
rtl/rx/mnr_rx_sts_pkg.sv
rtl/rx/mnr_rx_dump.sv
rtl/checkers/mnr_rx_dump_chk.sv
dv/unit/fp_search/mnr_fp_engine_stub.sv
dv/unit/fp_dump/mnr_fp_dump_tb.sv
