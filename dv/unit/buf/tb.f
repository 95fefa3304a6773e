rtl/sx_pkg.sv
rtl/common/sx_fifo.sv
rtl/common/sx_ram_1p.sv
rtl/common/sx_ram_1r1w.sv
rtl/sx_buf_align.sv
rtl/sx_buf_bank.sv
rtl/sx_buf_rob.sv
rtl/sx_buf_stage.sv
rtl/sx_buf.sv
dv/unit/buf/tb_buf.sv
