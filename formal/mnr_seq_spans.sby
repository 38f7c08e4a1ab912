[tasks]
prove

[options]
prove: mode prove
prove: depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang mnr_pkg.sv mnr_seq_spans.sv mnr_formal_reset.sv mnr_seq_spans_formal.sv --top mnr_seq_spans_formal
prep -top mnr_seq_spans_formal

[files]
../rtl/pkg/mnr_pkg.sv
../rtl/seq/mnr_seq_spans.sv
mnr_formal_reset.sv
mnr_seq_spans_formal.sv
