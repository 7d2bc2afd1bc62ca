rtl/common/dn_rr_arb.v
dv/checkers/dn_rr_arb_chk.sv
dv/unit/common_rr_arb/tb.sv
