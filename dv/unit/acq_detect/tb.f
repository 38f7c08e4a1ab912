rtl/pkg/mnr_pkg.sv
rtl/rx/mnr_rx_acq_recip.sv
rtl/rx/mnr_rx_acq_pkg.sv
rtl/rx/mnr_rx_acq_peak.sv
rtl/lib/mnr_cordic_stage.sv
rtl/lib/mnr_cordic.sv
rtl/rx/mnr_rx_acq.sv
rtl/checkers/mnr_cordic_chk.sv
rtl/checkers/mnr_rx_acq_chk.sv
dv/unit/acq_detect/mnr_acq_detect_tb.sv
