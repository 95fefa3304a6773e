rtl/sx_pkg.sv
rtl/common/sx_fifo.sv
rtl/common/sx_fifo_ram.sv
rtl/common/sx_rr_arb.sv
rtl/common/sx_ram_1r1w.sv
rtl/sx_prp_load.sv
rtl/sx_prp_list.sv
rtl/sx_prp_sgl.sv
rtl/sx_prp_lines.sv
rtl/sx_prp.sv
dv/unit/prp/tb_prp.sv
