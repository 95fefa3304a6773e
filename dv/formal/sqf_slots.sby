[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 24
prove: depth 4
prove: timeout 1200
bmc: timeout 1200
cover: timeout 1200

[engines]
prove: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSX_FORMAL sx_pkg.sv sx_ram_1r1w.sv sx_fifo.sv sx_rr_arb.sv sx_sqf_slots.sv sx_sqf.sv sqf_slot_check.sv --top sx_sqf
prep -top sx_sqf

[files]
../../rtl/sx_pkg.sv
../../rtl/common/sx_ram_1r1w.sv
../../rtl/common/sx_fifo.sv
../../rtl/common/sx_rr_arb.sv
../../rtl/sx_sqf_slots.sv
../../rtl/sx_sqf.sv
sqf_slot_check.sv
