rtl/pkg/mnr_pkg.sv
rtl/seq/mnr_timebase.sv
rtl/seq/mnr_rf_ctrl.sv
rtl/seq/mnr_seq_spans.sv
rtl/seq/mnr_seq_record.sv
rtl/seq/mnr_seq_round.sv
rtl/seq/mnr_seq_timing.sv
rtl/seq/mnr_seq_requests.sv
rtl/seq/mnr_sequencer.sv
rtl/checkers/mnr_timebase_chk.sv
rtl/checkers/mnr_rf_ctrl_watch.sv
rtl/checkers/mnr_rf_ctrl_chk.sv
rtl/checkers/mnr_sequencer_chk.sv
+incdir+dv/tb
dv/unit/seq_round/mnr_seq_round_tb.sv
