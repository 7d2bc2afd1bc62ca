+incdir+rtl/include
+incdir+rtl/sched
rtl/common/dn_ram_sp_tile.v
rtl/common/dn_ram_sp.v
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_fifo.v
rtl/common/dn_cell_alloc.v
rtl/pbuf/dn_pbuf_admit.v
rtl/pbuf/dn_pbuf.v
rtl/sched/dn_sched_qp.v
rtl/sched/dn_sched_qp_banks.v
rtl/sched/dn_sched_qp_gather.v
rtl/sched/dn_sched_qp_lanes.v
rtl/sched/dn_sched_qp_next.v
rtl/sched/dn_sched_qp_tables.v
rtl/sched/dn_sched_qp_push.v
rtl/sched/dn_sched_slots.v
rtl/sched/dn_sched_ring.v
rtl/sched/dn_sched_plan.v
rtl/sched/dn_sched_wqe_keys.v
rtl/sched/dn_sched_read.v
rtl/sched/dn_sched_class.v
rtl/sched/dn_sched_stage_ctx.v
rtl/sched/dn_sched_stage_cells.v
rtl/sched/dn_sched_stage_issue.v
rtl/sched/dn_sched_stage_finish.v
rtl/sched/dn_sched_stage.v
rtl/sched/dn_sched_rate.v
rtl/rel/dn_rel_wheel.v
rtl/sched/dn_sched_send.v
rtl/sched/dn_sched_resp.v
rtl/sched/dn_sched_mux.v
rtl/sched/dn_sched.v
dv/tb/dn_tb_pkg.sv
dv/checkers/dn_pbuf_chk.sv
dv/checkers/dn_sched_chk.sv
dv/checkers/dn_sched_class_chk.sv
dv/checkers/dn_sched_rate_chk.sv
dv/unit/sched/tb.sv
