rtl/sx_pkg.sv
rtl/common/sx_fifo.sv
rtl/common/sx_rr_arb.sv
rtl/common/sx_ram_1r1w.sv
rtl/sx_cpl_list.sv
rtl/sx_cpl_cq.sv
rtl/sx_cpl_out.sv
rtl/sx_cpl.sv
dv/formal/cpl_once_check.sv
dv/unit/cpl/tb_cpl.sv
dv/unit/cpl_once/tb_cpl_once.sv
