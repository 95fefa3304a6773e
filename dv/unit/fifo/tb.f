rtl/common/sx_fifo.sv
dv/unit/fifo/tb_fifo_lane.sv
dv/unit/fifo/tb_fifo.sv
