rtl/sx_pkg.sv
rtl/common/sx_ram_1r1w.sv
rtl/sx_arb_sq.sv
rtl/sx_arb_credit.sv
rtl/sx_arb_pick.sv
rtl/sx_arb.sv
dv/unit/arb/tb_arb.sv
