rtl/pkg/mnr_pkg.sv
rtl/rx/mnr_rx_ctrl.sv
rtl/rx/mnr_rx_delim.sv
rtl/checkers/mnr_rx_ctrl_chk.sv
rtl/checkers/mnr_rx_delim_chk.sv
dv/unit/rxctrl_policy/mnr_rxctrl_policy_tb.sv
