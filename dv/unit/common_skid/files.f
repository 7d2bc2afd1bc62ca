rtl/common/dn_skid.v
dv/checkers/dn_skid_chk.sv
dv/unit/common_skid/tb.sv
