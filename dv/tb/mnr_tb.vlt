`verilator_config
// Class members are driven and read through virtual interfaces, which lint cannot follow
lint_off -rule UNUSEDSIGNAL -file "dv/*"
lint_off -rule UNDRIVEN -file "dv/*"
lint_off -rule UNUSEDPARAM -file "dv/*"
// Constructors name their arguments after the members they set
lint_off -rule VARHIDDEN -file "dv/*"
// Testbench arithmetic mixes int constants with longint clock counts and sample indices
lint_off -rule WIDTHEXPAND -file "dv/*"
lint_off -rule WIDTHTRUNC -file "dv/*"
// The clock starts at zero in its declaration and toggles in an always block
lint_off -rule PROCASSINIT -file "dv/tb/mnr_tb_top.sv"
// Each clock edge waits for its own absolute time, which always lies ahead, so no delay is zero
lint_off -rule ZERODLY -file "dv/tb/mnr_tb_top.sv"
// The reset counter in the port checker takes rst_n as an asynchronous reset on purpose
lint_off -rule SYNCASYNCNET
// The file list names the package first, and the design's own list names it again
lint_off -rule MODDUP -file "rtl/pkg/mnr_pkg.sv"
// A class file holds a family of related classes and is named after the family
lint_off -rule DECLFILENAME -file "dv/*"
