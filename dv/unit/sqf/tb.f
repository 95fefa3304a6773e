rtl/sx_pkg.sv
rtl/common/sx_ram_1r1w.sv
rtl/common/sx_fifo.sv
rtl/common/sx_rr_arb.sv
rtl/sx_sqf_slots.sv
rtl/sx_sqf.sv
dv/unit/sqf/tb_sqf.sv
