[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 4
# The induction step took from 318 s to over 600 s beside other proofs and
# builds on 8 cores, after the payload registers of sx_sqf lost their reset.
prove: timeout 1200
bmc: mode bmc
bmc: depth 16
bmc: timeout 1200
cover: mode cover
cover: depth 24
cover: timeout 600

[engines]
prove: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSX_FORMAL -DSQF_DRAIN sx_pkg.sv sx_ram_1r1w.sv sx_fifo.sv sx_rr_arb.sv sx_sqf_slots.sv sx_sqf.sv sx_ctl.sv sqf_slot_check.sv ctl_drain_check.sv sqf_drain.sv --top sqf_drain
prep -top sqf_drain

[files]
../../rtl/sx_pkg.sv
../../rtl/common/sx_ram_1r1w.sv
../../rtl/common/sx_fifo.sv
../../rtl/common/sx_rr_arb.sv
../../rtl/sx_sqf_slots.sv
../../rtl/sx_sqf.sv
../../rtl/sx_ctl.sv
sqf_slot_check.sv
ctl_drain_check.sv
sqf_drain.sv
