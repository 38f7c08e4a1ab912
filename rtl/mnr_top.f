rtl/pkg/mnr_pkg.sv
rtl/lib/mnr_reset_sync.sv
rtl/lib/mnr_ram_1r1w.sv
rtl/top/mnr_top.sv
