`verilator_config
// The testbench drives and samples at the falling edge, half a clock away from the design's edge
lint_off -rule BLKSEQ -file "dv/figures/*"
// The clock, the cycle count and the driven ports start from a declared value before any process runs
lint_off -rule PROCASSINIT -file "dv/figures/*"
// The receive figures leave the DAC, RF and write data outputs unobserved
lint_off -rule UNUSEDSIGNAL -file "dv/figures/*"
// The file list names the package first, and the design's own list names it again
lint_off -rule MODDUP -file "rtl/pkg/mnr_pkg.sv"
