+incdir+rtl/include
+incdir+rtl/common
rtl/common/dn_icrc.v
rtl/common/dn_fifo.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_ram_sp.v
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_ram_sp_tile.v
rtl/common/dn_skid.v
rtl/build/dn_build_hdr.v
rtl/build/dn_build_seq.v
rtl/build/dn_build_pack.v
rtl/build/dn_build_out.v
rtl/build/dn_build.v
dv/checkers/dn_build_chk.sv
dv/unit/build/tb.sv
