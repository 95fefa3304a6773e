rtl/sx_pkg.sv
rtl/common/sx_fifo.sv
rtl/sx_hmb.sv
dv/unit/hmb/tb_hmb.sv
