+define+SX_BOOT
rtl/common/sx_fifo.sv
rtl/common/sx_rr_arb.sv
rtl/common/sx_ram_1p.sv
rtl/common/sx_ram_1r1w.sv
rtl/sx_pkg.sv
rtl/sx_regs.sv
rtl/sx_ctl.sv
rtl/sx_arb.sv
rtl/sx_sqf.sv
rtl/sx_cmd.sv
rtl/sx_adm.sv
rtl/sx_prp.sv
rtl/sx_dma.sv
rtl/sx_buf.sv
rtl/sx_cpl.sv
rtl/sx_irq.sv
rtl/sx_nvme.sv
