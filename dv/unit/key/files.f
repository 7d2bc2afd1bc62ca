+incdir+rtl/include
+incdir+rtl/common
dv/tb/dn_tb_pkg.sv
rtl/common/dn_fifo.v
rtl/common/dn_rr_arb.v
rtl/common/dn_ram_sp.v
rtl/common/dn_ram_sp_tile.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_ram_rf_tile.v
rtl/key/dn_key_miss.v
rtl/key/dn_key_lines.v
rtl/key/dn_key_cmd.v
rtl/key/dn_key_touch.v
rtl/key/dn_key_region.v
rtl/key/dn_key.v
dv/checkers/dn_fifo_chk.sv
dv/checkers/dn_rr_arb_chk.sv
dv/checkers/dn_ram_sp_chk.sv
dv/checkers/dn_key_chk.sv
dv/unit/key/tb.sv
