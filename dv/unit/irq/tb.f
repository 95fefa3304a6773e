+incdir+dv/unit/irq
rtl/sx_pkg.sv
rtl/common/sx_fifo.sv
rtl/common/sx_rr_arb.sv
rtl/common/sx_ram_1r1w.sv
rtl/sx_regs_msix.sv
rtl/sx_irq.sv
dv/unit/irq/tb_irq.sv
