rtl/pkg/mnr_pkg.sv
+incdir+dv/model
dv/model/mnr_model_pkg.sv
dv/unit/model_loopback/mnr_model_loopback_tb.sv
