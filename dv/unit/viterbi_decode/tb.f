rtl/pkg/mnr_pkg.sv
rtl/lib/mnr_ram_1r1w.sv
rtl/rx/mnr_rx_viterbi_pkg.sv
rtl/rx/mnr_rx_viterbi_acs.sv
rtl/rx/mnr_rx_viterbi_trace.sv
rtl/rx/mnr_rx_viterbi.sv
rtl/checkers/mnr_rx_viterbi_acs_chk.sv
rtl/checkers/mnr_rx_viterbi_trace_chk.sv
rtl/checkers/mnr_rx_viterbi_chk.sv
dv/unit/viterbi_decode/mnr_viterbi_decode_tb.sv
