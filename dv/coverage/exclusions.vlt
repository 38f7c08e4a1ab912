`verilator_config
// Coverage exclusions
//
// Every entry removes code from the line and branch figures of make coverage
// and gives its reason. A line range must be moved with the code it names.
// Cover properties are counted wherever they sit.

// Testbenches, models and unit test tops are verification code
coverage_off -file "*dv/*"

// The bound checkers hold assertions and their own bookkeeping, which is
// verification code placed beside the design
coverage_off -file "*rtl/checkers/*"

// The correlator delay line (generate block g_line) repeats one register in
// about 1,000 slots for each antenna. Its counters would more than double the
// coverage points of the design and run in every clock of every receive, while
// the slots differ only in their index.
coverage_off -file "*rtl/rx/mnr_rx_corr.sv" -lines 153-191
