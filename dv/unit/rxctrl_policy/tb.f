rtl/pkg/mnr_pkg.sv
rtl/rx/mnr_rx_ctrl.sv
rtl/checkers/mnr_rx_ctrl_chk.sv
dv/unit/rxctrl_policy/mnr_rxctrl_policy_tb.sv
