rtl/pkg/mnr_pkg.sv
-f rtl/mnr_top.f
-f rtl/mnr_checkers.f
+incdir+dv/model
+incdir+dv/tb
dv/model/mnr_model_pkg.sv
dv/tb/mnr_tb_sys_if.sv
dv/tb/mnr_tb_axil_if.sv
dv/tb/mnr_tb_axi_if.sv
dv/tb/mnr_tb_radio_if.sv
dv/tb/mnr_tb_pkg.sv
dv/tb/mnr_tb_protocol_chk.sv
dv/tb/mnr_tb_harness.sv
dv/unit/top_smoke/mnr_top_smoke_tb.sv
