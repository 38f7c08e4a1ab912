[tasks]
prove_small
prove_full
cover

[options]
prove_small: mode prove
prove_small: depth 2
prove_full: mode prove
prove_full: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
prove_small: read_slang mnr_pkg.sv mnr_counters.sv mnr_formal_reset.sv mnr_counters_formal.sv --top mnr_counters_formal -G WIDTH=3
prove_full: read_slang mnr_pkg.sv mnr_counters.sv mnr_formal_reset.sv mnr_counters_formal.sv --top mnr_counters_formal -G WIDTH=32
cover: read_slang mnr_pkg.sv mnr_counters.sv mnr_formal_reset.sv mnr_counters_formal.sv --top mnr_counters_formal -G WIDTH=3
prep -top mnr_counters_formal

[files]
../rtl/pkg/mnr_pkg.sv
../rtl/host/mnr_counters.sv
mnr_formal_reset.sv
mnr_counters_formal.sv
