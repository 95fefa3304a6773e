rtl/sx_pkg.sv
rtl/common/sx_fifo.sv
rtl/sx_adm_queue.sv
rtl/sx_adm.sv
dv/unit/adm/tb_adm.sv
