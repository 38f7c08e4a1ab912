`verilator_config
// The package defines widths and offsets for every unit, and a build uses only some
lint_off -rule UNUSEDPARAM -file "*/mnr_pkg.sv"
