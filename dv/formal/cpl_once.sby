[tasks]
cqe
cover
prove
cqe_prove

[options]
cqe: mode bmc
cqe: depth 12
cover: mode cover
cover: depth 16
prove: mode prove
prove: depth 8
cqe_prove: mode prove
cqe_prove: depth 8
timeout 1200

[engines]
cqe: abc bmc3
cover: smtbmc yices
prove: smtbmc yices
cqe_prove: smtbmc yices

[script]
prove: read_slang -DFORMAL -DSX_FORMAL sx_pkg.sv sx_fifo.sv sx_rr_arb.sv sx_ram_1r1w.sv sx_cpl_list.sv sx_cpl_cq.sv sx_cpl_out.sv sx_cpl.sv cpl_once_check.sv --top sx_cpl
cover: read_slang -DFORMAL -DSX_FORMAL sx_pkg.sv sx_fifo.sv sx_rr_arb.sv sx_ram_1r1w.sv sx_cpl_list.sv sx_cpl_cq.sv sx_cpl_out.sv sx_cpl.sv cpl_once_check.sv --top sx_cpl
cqe_prove: read_slang -DFORMAL -DSX_FORMAL -DCPL_CQE sx_pkg.sv sx_fifo.sv sx_rr_arb.sv sx_ram_1r1w.sv sx_cpl_list.sv sx_cpl_cq.sv sx_cpl_out.sv sx_cpl.sv cpl_once_check.sv --top sx_cpl
cqe: read_slang -DFORMAL -DSX_FORMAL -DCPL_CQE sx_pkg.sv sx_fifo.sv sx_rr_arb.sv sx_ram_1r1w.sv sx_cpl_list.sv sx_cpl_cq.sv sx_cpl_out.sv sx_cpl.sv cpl_once_check.sv --top sx_cpl
prep -top sx_cpl
memory_map

[files]
../../rtl/sx_pkg.sv
../../rtl/common/sx_fifo.sv
../../rtl/common/sx_rr_arb.sv
../../rtl/common/sx_ram_1r1w.sv
../../rtl/sx_cpl_list.sv
../../rtl/sx_cpl_cq.sv
../../rtl/sx_cpl_out.sv
../../rtl/sx_cpl.sv
cpl_once_check.sv
