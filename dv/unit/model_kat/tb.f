rtl/pkg/mnr_pkg.sv
+incdir+dv/model
+incdir+dv/tests/cases
dv/model/mnr_model_pkg.sv
dv/unit/model_kat/mnr_model_kat_tb.sv
