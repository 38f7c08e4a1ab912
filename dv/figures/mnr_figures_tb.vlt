`verilator_config
// The clock starts at zero in its declaration and toggles in an always block
lint_off -rule PROCASSINIT -file "dv/figures/mnr_figures_tb.sv"
