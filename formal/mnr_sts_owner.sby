[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang mnr_pkg.sv mnr_sts_owner.sv mnr_sts_owner_formal.sv --top mnr_sts_owner_formal
prep -top mnr_sts_owner_formal

[files]
../rtl/pkg/mnr_pkg.sv
../rtl/seq/mnr_sts_owner.sv
mnr_sts_owner_formal.sv
