[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang mnr_pkg.sv mnr_rf_ctrl.sv mnr_rf_ctrl_watch.sv mnr_formal_reset.sv mnr_rf_ctrl_formal.sv --top mnr_rf_ctrl_formal
prep -top mnr_rf_ctrl_formal

[files]
../rtl/pkg/mnr_pkg.sv
../rtl/seq/mnr_rf_ctrl.sv
../rtl/checkers/mnr_rf_ctrl_watch.sv
mnr_formal_reset.sv
mnr_rf_ctrl_formal.sv
