rtl/pkg/mnr_pkg.sv
rtl/rx/mnr_rx_notch_table_pkg.sv
rtl/rx/mnr_rx_notch_pkg.sv
rtl/lib/mnr_ram_1r1w.sv
rtl/lib/mnr_cordic_stage.sv
rtl/lib/mnr_cordic.sv
rtl/rx/mnr_rx_notch_adapt.sv
rtl/rx/mnr_rx_notch.sv
rtl/rx/mnr_rx_notch_fft_stage.sv
rtl/rx/mnr_rx_notch_fft.sv
rtl/rx/mnr_rx_notch_search.sv
rtl/rx/mnr_rx_notch_pair.sv
rtl/checkers/mnr_cordic_chk.sv
rtl/checkers/mnr_rx_notch_chk.sv
rtl/checkers/mnr_rx_notch_adapt_chk.sv
rtl/checkers/mnr_rx_notch_fft_stage_chk.sv
rtl/checkers/mnr_rx_notch_search_chk.sv
rtl/checkers/mnr_rx_notch_pair_chk.sv
+incdir+dv/unit/notch_cw
dv/unit/notch_cw/tb_notch_cw.sv
