rtl/common/sx_ram_1r1w.sv
rtl/common/sx_fifo.sv
rtl/common/sx_fifo_ram.sv
dv/unit/fifo/tb_fifo_lane.sv
dv/unit/fifo/tb_fifo.sv
