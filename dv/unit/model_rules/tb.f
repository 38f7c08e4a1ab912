rtl/pkg/mnr_pkg.sv
+incdir+dv/model
+incdir+dv/tests/cases
dv/model/mnr_model_pkg.sv
dv/unit/model_rules/mnr_model_rules_tb.sv
