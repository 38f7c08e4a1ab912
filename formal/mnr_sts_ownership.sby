[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 27

[engines]
smtbmc bitwuzla

[script]
read_slang mnr_pkg.sv mnr_tx_pkg.sv mnr_aes128_pkg.sv mnr_aes128.sv mnr_sts_keystream.sv mnr_sts_owner.sv mnr_tx_launch.sv mnr_seq_spans.sv mnr_seq_record.sv mnr_seq_round.sv mnr_seq_timing.sv mnr_seq_requests.sv mnr_sequencer.sv mnr_formal_reset.sv mnr_sts_ownership_formal.sv --top mnr_sts_ownership_formal
prep -top mnr_sts_ownership_formal
cutpoint w:u_seq.u_spans.*_span_q w:u_seq.u_spans.payload_fixed_q w:u_seq.u_spans.reply_offset_q

[files]
../rtl/pkg/mnr_pkg.sv
../rtl/tx/mnr_tx_pkg.sv
../rtl/lib/mnr_aes128_pkg.sv
../rtl/lib/mnr_aes128.sv
../rtl/rx/mnr_sts_keystream.sv
../rtl/seq/mnr_sts_owner.sv
../rtl/tx/mnr_tx_launch.sv
../rtl/seq/mnr_seq_spans.sv
../rtl/seq/mnr_seq_record.sv
../rtl/seq/mnr_seq_round.sv
../rtl/seq/mnr_seq_timing.sv
../rtl/seq/mnr_seq_requests.sv
../rtl/seq/mnr_sequencer.sv
mnr_formal_reset.sv
mnr_sts_ownership_formal.sv
