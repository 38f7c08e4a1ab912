+define+MNR_GLS
rtl/pkg/mnr_pkg.sv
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
dv/tb/mnr_tb_top.sv
dv/gls/fakeregfile_128x64.v
dv/gls/fakeregfile_32x46.v
