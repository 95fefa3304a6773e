rtl/sx_pkg.sv
rtl/common/sx_fifo.sv
rtl/common/sx_ram_1r1w.sv
rtl/sx_adm_queue.sv
rtl/sx_adm.sv
dv/unit/adm/tb_adm.sv
