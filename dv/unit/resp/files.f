+incdir+rtl/include
+incdir+rtl/common
rtl/common/dn_fifo.v
rtl/common/dn_skid.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_ram_sp.v
rtl/common/dn_ram_sp_tile.v
rtl/common/dn_rr_arb.v
rtl/common/dn_cell_alloc.v
rtl/common/dn_park.v
rtl/common/dn_bitmap_find.v
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_32x46.v
rtl/common/macros/fakeregfile_64x64.v
rtl/common/macros/fakeram7_256x256.v
rtl/resp/dn_resp_pick.v
rtl/resp/dn_resp_conn.v
rtl/resp/dn_resp_cut.v
rtl/resp/dn_resp_ahead.v
rtl/resp/dn_resp_atomic.v
rtl/resp/dn_resp_beats.v
rtl/resp/dn_resp_hostwr.v
rtl/resp/dn_resp_fail.v
rtl/resp/dn_resp_scan.v
rtl/resp/dn_resp_rwqe.v
rtl/resp/dn_resp_entry.v
rtl/resp/dn_resp_locate.v
rtl/resp/dn_resp_place.v
rtl/resp/dn_resp_intake.v
rtl/resp/dn_resp_release.v
rtl/resp/dn_resp_state.v
rtl/resp/dn_resp_ring.v
rtl/resp/dn_resp.v
dv/tb/dn_tb_pkg.sv
dv/checkers/dn_resp_chk.sv
dv/unit/resp/tb.sv
