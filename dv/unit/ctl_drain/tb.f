rtl/sx_pkg.sv
rtl/sx_ctl.sv
dv/formal/ctl_drain_check.sv
dv/unit/ctl/tb_ctl.sv
dv/unit/ctl_drain/tb_ctl_drain.sv
