dv/tb/dn_tb_pkg.sv
dv/tb/dn_axil_master.sv
dv/unit/bfm_axil/tb.sv
