rtl/pkg/mnr_pkg.sv
+incdir+dv/model
dv/model/mnr_model_pkg.sv
dv/unit/model_channel/mnr_model_channel_tb.sv
