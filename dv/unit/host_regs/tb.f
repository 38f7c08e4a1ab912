rtl/pkg/mnr_pkg.sv
rtl/host/mnr_irq.sv
rtl/host/mnr_counters.sv
rtl/host/mnr_key.sv
rtl/host/mnr_regs_axil.sv
rtl/host/mnr_regs_map.sv
rtl/host/mnr_regs_cfg.sv
rtl/host/mnr_regs.sv
rtl/checkers/mnr_regs_chk.sv
+incdir+dv/tb
dv/tb/mnr_tb_sys_if.sv
dv/tb/mnr_tb_axil_if.sv
dv/unit/host_regs/mnr_host_regs_tb.sv
