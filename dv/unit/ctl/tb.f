rtl/sx_pkg.sv
rtl/sx_ctl.sv
dv/unit/ctl/tb_ctl.sv
