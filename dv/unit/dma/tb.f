rtl/sx_pkg.sv
rtl/common/sx_fifo.sv
rtl/common/sx_fifo_ram.sv
rtl/common/sx_rr_arb.sv
rtl/common/sx_ram_1r1w.sv
rtl/sx_dma_mux.sv
rtl/sx_dma_piece.sv
rtl/sx_dma_flags.sv
rtl/sx_dma_intake.sv
rtl/sx_dma_answer.sv
rtl/sx_dma_owner.sv
rtl/sx_dma_hold.sv
rtl/sx_dma.sv
dv/unit/dma/tb_dma.sv
