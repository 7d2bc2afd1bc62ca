+incdir+rtl/include
+incdir+rtl/common
+incdir+rtl/sched
rtl/common/dn_ram_sp_tile.v
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_ram_sp.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_fifo.v
rtl/common/dn_skid.v
rtl/common/dn_rr_arb.v
rtl/common/dn_bitmap_find.v
rtl/common/dn_cell_alloc.v
rtl/common/dn_park.v
rtl/common/dn_icrc.v
rtl/csr/dn_csr_cmd.v
rtl/csr/dn_csr_vectors.v
rtl/csr/dn_csr.v
rtl/db/dn_db.v
rtl/db/dn_db_rq.v
rtl/db/dn_db_sq.v
rtl/qpc/dn_qpc_answer.v
rtl/qpc/dn_qpc_lookup.v
rtl/qpc/dn_qpc.v
rtl/qpc/dn_qpc_cmd.v
rtl/qpc/dn_qpc_conn.v
rtl/qpc/dn_qpc_gather.v
rtl/qpc/dn_qpc_miss.v
rtl/qpc/dn_qpc_pins.v
rtl/qpc/dn_qpc_probe.v
rtl/qpc/dn_qpc_decide.v
rtl/qpc/dn_qpc_rsp.v
rtl/qpc/dn_qpc_select.v
rtl/qpc/dn_qpc_valid.v
rtl/qpc/dn_qpc_wait.v
rtl/qpc/dn_qpc_ways.v
rtl/qpc/dn_qpc_wb.v
rtl/wqe/dn_wqe.v
rtl/wqe/dn_wqe_fetch.v
rtl/wqe/dn_wqe_index.v
rtl/wqe/dn_wqe_queue.v
rtl/key/dn_key_region.v
rtl/key/dn_key.v
rtl/key/dn_key_miss.v
rtl/key/dn_key_lines.v
rtl/key/dn_key_cmd.v
rtl/key/dn_key_touch.v
rtl/sched/dn_sched.v
rtl/sched/dn_sched_mux.v
rtl/sched/dn_sched_qp.v
rtl/sched/dn_sched_qp_banks.v
rtl/sched/dn_sched_qp_gather.v
rtl/sched/dn_sched_qp_lanes.v
rtl/sched/dn_sched_qp_next.v
rtl/sched/dn_sched_qp_tables.v
rtl/sched/dn_sched_qp_push.v
rtl/sched/dn_sched_slots.v
rtl/sched/dn_sched_ring.v
rtl/sched/dn_sched_resp.v
rtl/sched/dn_sched_send.v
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
rtl/pbuf/dn_pbuf.v
rtl/pbuf/dn_pbuf_admit.v
rtl/dma/dn_dma.v
rtl/dma/dn_dma_rd.v
rtl/dma/dn_dma_wr.v
rtl/build/dn_build.v
rtl/build/dn_build_hdr.v
rtl/build/dn_build_out.v
rtl/build/dn_build_pack.v
rtl/build/dn_build_seq.v
rtl/rxp/dn_rxp.v
rtl/rxp/dn_rxp_buffer.v
rtl/rxp/dn_rxp_commit.v
rtl/rxp/dn_rxp_decide.v
rtl/rxp/dn_rxp_free.v
rtl/rxp/dn_rxp_ingress.v
rtl/rxp/dn_rxp_arb.v
rtl/rxp/dn_rxp_window.v
rtl/resp/dn_resp.v
rtl/resp/dn_resp_ahead.v
rtl/resp/dn_resp_atomic.v
rtl/resp/dn_resp_conn.v
rtl/resp/dn_resp_cut.v
rtl/resp/dn_resp_intake.v
rtl/resp/dn_resp_pick.v
rtl/resp/dn_resp_entry.v
rtl/resp/dn_resp_locate.v
rtl/resp/dn_resp_place.v
rtl/resp/dn_resp_release.v
rtl/resp/dn_resp_ring.v
rtl/resp/dn_resp_rwqe.v
rtl/resp/dn_resp_scan.v
rtl/resp/dn_resp_state.v
rtl/resp/dn_resp_beats.v
rtl/resp/dn_resp_hostwr.v
rtl/resp/dn_resp_fail.v
rtl/rel/dn_rel.v
rtl/rel/dn_rel_event.v
rtl/rel/dn_rel_rule.v
rtl/rel/dn_rel_retire.v
rtl/rel/dn_rel_hold.v
rtl/rel/dn_rel_piece.v
rtl/rel/dn_rel_pool.v
rtl/rel/dn_rel_jobs.v
rtl/rel/dn_rel_place.v
rtl/rel/dn_rel_touch.v
rtl/rel/dn_rel_ram.v
rtl/rel/dn_rel_wheel.v
rtl/cqe/dn_cqe.v
rtl/cqe/dn_cqe_event.v
rtl/cqe/dn_cqe_error.v
rtl/cqe/dn_cqe_table.v
rtl/cqe/dn_cqe_write.v
rtl/dn_rnic.v
