rtl/pkg/mnr_pkg.sv
+incdir+dv/model
+incdir+dv/tests/cases
dv/model/mnr_model_pkg.sv
rtl/lib/mnr_aes128_pkg.sv
rtl/lib/mnr_aes128.sv
rtl/checkers/mnr_aes128_chk.sv
dv/unit/aes_kat/mnr_aes_kat_tb.sv
