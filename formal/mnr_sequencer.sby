[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang mnr_pkg.sv mnr_seq_spans.sv mnr_seq_record.sv mnr_seq_round.sv mnr_seq_timing.sv mnr_seq_requests.sv mnr_sequencer.sv mnr_formal_reset.sv mnr_sequencer_formal.sv --top mnr_sequencer_formal
prep -top mnr_sequencer_formal
cutpoint w:u_seq.u_spans.*_span_q w:u_seq.u_spans.payload_fixed_q w:u_seq.u_spans.reply_offset_q

[files]
../rtl/pkg/mnr_pkg.sv
../rtl/seq/mnr_seq_spans.sv
../rtl/seq/mnr_seq_record.sv
../rtl/seq/mnr_seq_round.sv
../rtl/seq/mnr_seq_timing.sv
../rtl/seq/mnr_seq_requests.sv
../rtl/seq/mnr_sequencer.sv
mnr_formal_reset.sv
mnr_sequencer_formal.sv
