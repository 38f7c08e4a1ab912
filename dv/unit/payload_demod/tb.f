rtl/pkg/mnr_pkg.sv
rtl/lib/mnr_ram_1r1w.sv
rtl/rx/mnr_rx_header_pkg.sv
rtl/rx/mnr_rx_viterbi_pkg.sv
rtl/tx/mnr_crc16.sv
rtl/rx/mnr_rx_header_rake.sv
rtl/rx/mnr_rx_header_track.sv
rtl/rx/mnr_rx_header.sv
rtl/rx/mnr_rx_viterbi_acs.sv
rtl/rx/mnr_rx_viterbi_trace.sv
rtl/rx/mnr_rx_viterbi.sv
rtl/rx/mnr_rx_payload.sv
rtl/checkers/mnr_rx_header_chk.sv
rtl/checkers/mnr_rx_viterbi_acs_chk.sv
rtl/checkers/mnr_rx_viterbi_trace_chk.sv
rtl/checkers/mnr_rx_viterbi_chk.sv
rtl/checkers/mnr_rx_payload_chk.sv
dv/unit/payload_demod/mnr_payload_demod_tb.sv
