rtl/pkg/mnr_pkg.sv
+incdir+dv/model
+incdir+dv/tests/cases
dv/model/mnr_model_pkg.sv
rtl/lib/mnr_aes128_pkg.sv
rtl/lib/mnr_aes128.sv
rtl/host/mnr_key.sv
rtl/rx/mnr_sts_keystream.sv
rtl/checkers/mnr_aes128_chk.sv
rtl/checkers/mnr_sts_keystream_chk.sv
dv/unit/sts_keystream/mnr_sts_keystream_tb.sv
