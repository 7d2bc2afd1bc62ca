+incdir+rtl/common
rtl/common/dn_icrc.v
dv/checkers/dn_icrc_chk.sv
dv/unit/common_icrc/tb.sv
