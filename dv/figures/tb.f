rtl/pkg/mnr_pkg.sv
-f rtl/mnr_top.f
-f rtl/mnr_checkers.f
dv/figures/mnr_figures_tb.sv
