# Elaboration checks
yosys read_slang --unroll-limit 100000 -f rtl/mnr_top.f --top mnr_top
yosys hierarchy -check -top mnr_top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
