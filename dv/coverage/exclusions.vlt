`verilator_config
// Coverage exclusions
//
// Every entry removes code from the line and branch figures of make coverage
// and gives its reason. Code left out inside a design file is marked there
// instead, between coverage_off and coverage_on metacomments with the reason
// beside them, so that the exclusion moves with its code.
// Cover properties are counted wherever they sit.

// Testbenches, models and unit test tops are verification code
coverage_off -file "*dv/*"

// The bound checkers hold assertions and their own bookkeeping, which is
// verification code placed beside the design
coverage_off -file "*rtl/checkers/*"
