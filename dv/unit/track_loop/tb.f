rtl/pkg/mnr_pkg.sv
rtl/rx/mnr_rx_acq_recip.sv
rtl/rx/mnr_rx_track_divide.sv
rtl/rx/mnr_rx_track_phase.sv
rtl/lib/mnr_cordic_stage.sv
rtl/rx/mnr_rx_track_detect.sv
rtl/rx/mnr_rx_track_filter.sv
rtl/rx/mnr_rx_track.sv
rtl/checkers/mnr_rx_track_chk.sv
+incdir+dv/model
dv/unit/track_loop/tb_track_loop.sv
