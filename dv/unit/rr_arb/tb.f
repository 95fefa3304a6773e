rtl/common/sx_rr_arb.sv
dv/unit/rr_arb/tb_rr_arb_lane.sv
dv/unit/rr_arb/tb_rr_arb.sv
