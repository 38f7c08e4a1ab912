rtl/pkg/mnr_pkg.sv
+incdir+dv/tests/cases
rtl/tx/mnr_tx_pkg.sv
rtl/tx/mnr_crc16.sv
rtl/tx/mnr_tx_conv_enc.sv
rtl/tx/mnr_tx_launch.sv
rtl/tx/mnr_tx_builder.sv
rtl/tx/mnr_tx_shaper.sv
rtl/tx/mnr_tx.sv
rtl/lib/mnr_aes128_pkg.sv
rtl/lib/mnr_aes128.sv
rtl/rx/mnr_sts_keystream.sv
rtl/checkers/mnr_tx_chk.sv
rtl/checkers/mnr_tx_builder_chk.sv
rtl/checkers/mnr_tx_shaper_chk.sv
rtl/checkers/mnr_aes128_chk.sv
rtl/checkers/mnr_sts_keystream_chk.sv
dv/unit/tx_frame/mnr_tx_frame_model_pkg.sv
dv/unit/tx_frame/mnr_tx_frame_tb.sv
