rtl/sx_pkg.sv
rtl/common/sx_fifo.sv
rtl/common/sx_fifo_ram.sv
rtl/common/sx_rr_arb.sv
rtl/common/sx_ram_1p.sv
rtl/common/sx_ram_1r1w.sv
rtl/sx_cmd_field.sv
rtl/sx_cmd_table.sv
rtl/sx_cmd.sv
dv/unit/cmd/tb_cmd.sv
