rtl/pkg/mnr_pkg.sv
-f rtl/mnr_top.f
-f rtl/mnr_checkers.f
+incdir+dv/model
+incdir+dv/tb
+incdir+dv/tests/top
dv/model/mnr_model_pkg.sv
dv/tb/mnr_tb_sys_if.sv
dv/tb/mnr_tb_axil_if.sv
dv/tb/mnr_tb_axi_if.sv
dv/tb/mnr_tb_radio_if.sv
dv/tb/mnr_tb_pkg.sv
dv/tests/top/mnr_top_tests_pkg.sv
dv/tb/mnr_tb_protocol_chk.sv
dv/tb/mnr_tb_harness.sv
dv/tb/mnr_tb_track_probe.sv
dv/tb/mnr_tb_abort_probe.sv
dv/tb/mnr_tb_top.sv
