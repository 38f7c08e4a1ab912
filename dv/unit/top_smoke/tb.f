rtl/pkg/mnr_pkg.sv
-f rtl/mnr_top.f
-f rtl/mnr_checkers.f
dv/unit/top_smoke/mnr_top_smoke_tb.sv
