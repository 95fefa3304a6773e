+define+SX_BOOT
rtl/common/sx_fifo.sv
rtl/common/sx_fifo_ram.sv
rtl/common/sx_rr_arb.sv
rtl/common/sx_ram_1p.sv
rtl/common/sx_ram_1r1w.sv
rtl/sx_pkg.sv
rtl/sx_regs_admin.sv
rtl/sx_regs_bar.sv
rtl/sx_regs_event.sv
rtl/sx_regs_fn.sv
rtl/sx_regs_fw.sv
rtl/sx_regs_msix.sv
rtl/sx_regs.sv
rtl/sx_ctl.sv
rtl/sx_arb_sq.sv
rtl/sx_arb_credit.sv
rtl/sx_arb_pick.sv
rtl/sx_arb.sv
rtl/sx_sqf_slots.sv
rtl/sx_sqf.sv
rtl/sx_cmd_field.sv
rtl/sx_cmd_table.sv
rtl/sx_cmd.sv
rtl/sx_adm_queue.sv
rtl/sx_adm.sv
rtl/sx_prp_load.sv
rtl/sx_prp_list.sv
rtl/sx_prp_sgl.sv
rtl/sx_prp_lines.sv
rtl/sx_prp.sv
rtl/sx_dma_mux.sv
rtl/sx_dma_piece.sv
rtl/sx_dma_flags.sv
rtl/sx_dma_intake.sv
rtl/sx_dma_answer.sv
rtl/sx_dma_owner.sv
rtl/sx_dma_hold.sv
rtl/sx_dma.sv
rtl/sx_hmb.sv
rtl/sx_buf_align.sv
rtl/sx_buf_bank.sv
rtl/sx_buf_rob.sv
rtl/sx_buf_stage.sv
rtl/sx_buf.sv
rtl/sx_cpl_cq.sv
rtl/sx_cpl_list.sv
rtl/sx_cpl_out.sv
rtl/sx_cpl.sv
rtl/sx_irq.sv
rtl/sx_nvme.sv
