+incdir+rtl/include
+incdir+rtl/common
dv/tb/dn_tb_pkg.sv
rtl/common/dn_fifo.v
rtl/common/dn_cell_alloc.v
rtl/common/dn_park.v
rtl/common/dn_rr_arb.v
rtl/common/dn_skid.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_ram_sp.v
rtl/common/dn_ram_sp_tile.v
rtl/resp/dn_resp_beats.v
rtl/rel/dn_rel_ram.v
rtl/rel/dn_rel_wheel.v
rtl/rel/dn_rel_event.v
rtl/rel/dn_rel_rule.v
rtl/rel/dn_rel_retire.v
rtl/rel/dn_rel_hold.v
rtl/rel/dn_rel_piece.v
rtl/rel/dn_rel_pool.v
rtl/rel/dn_rel_jobs.v
rtl/rel/dn_rel_place.v
rtl/rel/dn_rel_touch.v
rtl/rel/dn_rel.v
dv/checkers/dn_fifo_chk.sv
dv/checkers/dn_park_chk.sv
dv/checkers/dn_rr_arb_chk.sv
dv/checkers/dn_cell_alloc_chk.sv
dv/checkers/dn_ram_1r1w_chk.sv
dv/checkers/dn_rel_chk.sv
dv/checkers/dn_rel_jobs_chk.sv
dv/checkers/dn_rel_place_chk.sv
dv/checkers/dn_rel_touch_chk.sv
dv/unit/rel/tb.sv
