+incdir+rtl/include
+incdir+rtl/common
rtl/common/dn_fifo.v
rtl/common/dn_icrc.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_ram_sp.v
rtl/common/dn_ram_sp_tile.v
rtl/common/dn_cell_alloc.v
rtl/common/dn_rr_arb.v
rtl/common/macros/fakeram7_256x256.v
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_32x46.v
rtl/common/macros/fakeregfile_64x64.v
rtl/rxp/dn_rxp_ingress.v
rtl/rxp/dn_rxp_buffer.v
rtl/rxp/dn_rxp_arb.v
rtl/rxp/dn_rxp_window.v
rtl/rxp/dn_rxp_commit.v
rtl/rxp/dn_rxp_decide.v
rtl/rxp/dn_rxp_free.v
rtl/rxp/dn_rxp.v
dv/tb/dn_tb_pkg.sv
dv/checkers/dn_rxp_chk.sv
dv/unit/rxp/tb.sv
