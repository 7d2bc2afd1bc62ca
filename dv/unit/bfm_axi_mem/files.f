dv/tb/dn_tb_pkg.sv
dv/tb/dn_axi_mem.sv
dv/unit/bfm_axi_mem/tb.sv
