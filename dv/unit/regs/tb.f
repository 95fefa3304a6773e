+incdir+dv/unit/regs
rtl/sx_pkg.sv
rtl/common/sx_fifo.sv
rtl/common/sx_fifo_ram.sv
rtl/common/sx_rr_arb.sv
rtl/common/sx_ram_1r1w.sv
rtl/sx_regs_admin.sv
rtl/sx_regs_bar.sv
rtl/sx_regs_event.sv
rtl/sx_regs_fn.sv
rtl/sx_regs_msix.sv
rtl/sx_regs_fw.sv
rtl/sx_regs.sv
dv/unit/regs/tb_regs.sv
