[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang mnr_pkg.sv mnr_irq.sv mnr_counters.sv mnr_key.sv mnr_regs_axil.sv mnr_regs_map.sv mnr_regs_cfg.sv mnr_regs.sv mnr_formal_reset.sv mnr_regs_formal.sv --top mnr_regs_formal
prep -top mnr_regs_formal

[files]
../rtl/pkg/mnr_pkg.sv
../rtl/host/mnr_irq.sv
../rtl/host/mnr_counters.sv
../rtl/host/mnr_key.sv
../rtl/host/mnr_regs_axil.sv
../rtl/host/mnr_regs_map.sv
../rtl/host/mnr_regs_cfg.sv
../rtl/host/mnr_regs.sv
mnr_formal_reset.sv
mnr_regs_formal.sv
