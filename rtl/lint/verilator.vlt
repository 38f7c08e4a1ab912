`verilator_config
// The package defines widths and offsets for every unit, and a build uses only some
lint_off -rule UNUSEDPARAM -file "*/mnr_pkg.sv"
// The field name abort clashes only with a C library name, which Verilator renames in its output
lint_off -rule SYMRSVDWORD -file "*/mnr_pkg.sv"
