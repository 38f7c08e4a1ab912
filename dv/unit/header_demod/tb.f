rtl/pkg/mnr_pkg.sv
rtl/rx/mnr_rx_header_pkg.sv
rtl/tx/mnr_crc16.sv
rtl/rx/mnr_rx_header_rake.sv
rtl/rx/mnr_rx_header_track.sv
rtl/rx/mnr_rx_header.sv
rtl/checkers/mnr_rx_header_chk.sv
dv/unit/header_demod/mnr_header_demod_tb.sv
