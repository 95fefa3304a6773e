rtl/sx_pkg.sv
rtl/common/sx_fifo.sv
rtl/common/sx_ram_1r1w.sv
rtl/sx_hmb.sv
dv/unit/hmb/tb_hmb.sv
