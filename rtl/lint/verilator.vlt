`verilator_config
// The package defines widths and offsets for every unit, and a build uses only some
lint_off -rule UNUSEDPARAM -file "*/mnr_pkg.sv"
// The field name abort clashes only with a C library name, which Verilator renames in its output
lint_off -rule SYMRSVDWORD -file "*/mnr_pkg.sv"
// Outputs kept for the AGC, the payload decoder and debug are left open on purpose
lint_off -rule PINCONNECTEMPTY -file "*/mnr_top.sv"
lint_off -rule PINCONNECTEMPTY -file "*/mnr_rx.sv"
// The synchronizer chain is reset asynchronously and shifts on the clock, as every reset synchronizer does
lint_off -rule SYNCASYNCNET -file "*/mnr_reset_sync.sv"
