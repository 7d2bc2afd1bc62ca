# -----------------------------------------------------------------------------
# tests.mk
# Test list with each test's seeds
# -----------------------------------------------------------------------------
# A unit test runs dv/unit/NAME and names in NAME.dut the design modules that
# start from a random state, or none for testbench models alone. A top-level
# test runs dv/tests/NAME, with dn_rnic as its design unless NAME.dut says
# otherwise. NAME.timeout in seconds, NAME.plusargs and NAME.check, a command
# run in the test's folder after a pass, are optional.

# =============================================================================
# Testbench models
# =============================================================================
UNIT_TESTS                  += bfm_axi_mem
bfm_axi_mem.seeds           := 1 2
bfm_axi_mem.dut             := none

UNIT_TESTS                  += bfm_axil
bfm_axil.seeds              := 1 2
bfm_axil.dut                := none

UNIT_TESTS                  += bfm_frames
bfm_frames.seeds            := 1 2
bfm_frames.dut              := none

UNIT_TESTS                  += bfm_link
bfm_link.seeds              := 1 2
bfm_link.dut                := none

# =============================================================================
# Common blocks
# =============================================================================
UNIT_TESTS                  += common_bitmap_find
common_bitmap_find.seeds    := 1 2 3
common_bitmap_find.dut      := dn_bitmap_find

UNIT_TESTS                  += common_cell_alloc
common_cell_alloc.seeds     := 1 2 3
common_cell_alloc.dut       := dn_cell_alloc

UNIT_TESTS                  += common_fifo
common_fifo.seeds           := 1 2 3
common_fifo.dut             := dn_fifo

UNIT_TESTS                  += common_fifo_macro
common_fifo_macro.seeds     := 1 2 3
common_fifo_macro.dut       := dn_fifo

UNIT_TESTS                  += common_icrc
common_icrc.seeds           := 1 2 3
common_icrc.dut             := dn_icrc

UNIT_TESTS                  += common_park
common_park.seeds           := 1 2 3
common_park.dut             := dn_park

UNIT_TESTS                  += common_ram
common_ram.seeds            := 1 2 3
common_ram.dut              := dn_ram_sp dn_ram_1r1w

UNIT_TESTS                  += common_ram_macro
common_ram_macro.seeds      := 1 2 3
common_ram_macro.dut        := dn_ram_sp dn_ram_1r1w

UNIT_TESTS                  += common_rr_arb
common_rr_arb.seeds         := 1 2 3
common_rr_arb.dut           := dn_rr_arb

UNIT_TESTS                  += common_skid
common_skid.seeds           := 1 2 3
common_skid.dut             := dn_skid

# =============================================================================
# Units
# =============================================================================
UNIT_TESTS                  += build
build.seeds                 := 1 2 3
build.dut                   := dn_build
build.plusargs              := +pcap=frames.pcap
build.check                 := python dv/unit/build/check_pcap.py frames.pcap

UNIT_TESTS                  += cqe
cqe.seeds                   := 1 2 3
cqe.dut                     := dn_cqe

# The same testbench, an error CQE of a noticed QP offered while every
# error entry waits for its flush and the work queue is full
UNIT_TESTS                  += cqe_error_room
cqe_error_room.seeds        := 1 2
cqe_error_room.dut          := dn_cqe
cqe_error_room.plusargs     := +error_room_only

UNIT_TESTS                  += csr
csr.seeds                   := 1 2 3
csr.dut                     := dn_csr

UNIT_TESTS                  += csr_no_srq
csr_no_srq.seeds            := 1
csr_no_srq.dut              := dn_csr

UNIT_TESTS                  += db
db.seeds                    := 1 2 3
db.dut                      := dn_db

UNIT_TESTS                  += dma
dma.seeds                   := 1 2 3
dma.dut                     := dn_dma

UNIT_TESTS                  += key
key.seeds                   := 1 2 3
key.dut                     := dn_key

UNIT_TESTS                  += pbuf
pbuf.seeds                  := 1 2 3
pbuf.dut                    := dn_pbuf

UNIT_TESTS                  += qpc
qpc.seeds                   := 1 2 3
qpc.dut                     := dn_qpc

# The same testbench, context writes that fail after their lines were
# refilled, and one that fails with its QP idle
UNIT_TESTS                  += qpc_wb_error
qpc_wb_error.seeds          := 1 2
qpc_wb_error.dut            := dn_qpc
qpc_wb_error.plusargs       := +wb_error_only

UNIT_TESTS                  += rel
rel.seeds                   := 1 2 3
rel.dut                     := dn_rel

# The same testbench, 64-byte READ responses offered back to back
UNIT_TESTS                  += rel_read_rate
rel_read_rate.seeds         := 1
rel_read_rate.dut           := dn_rel
rel_read_rate.plusargs      := +read_rate_only

UNIT_TESTS                  += resp
resp.seeds                  := 1 2 3
resp.dut                    := dn_resp

UNIT_TESTS                  += resp_park
resp_park.seeds             := 1
resp_park.dut               := dn_resp
resp_park.plusargs          := +park

# The same testbench, lanes filled behind an atomic parked behind its QP
UNIT_TESTS                  += resp_atomic_lanes
resp_atomic_lanes.seeds     := 1 2
resp_atomic_lanes.dut       := dn_resp
resp_atomic_lanes.plusargs  := +atomic_lanes

# The same testbench at line rate over 64 QPs and a 400-cycle host: 4 KB
# WRITEs with a tenth of key checks answered after a host miss, and 4 KB
# SENDs whose first packets read their receive WQEs from the host
UNIT_TESTS                  += resp_line_rate
resp_line_rate.seeds        := 1 2
resp_line_rate.dut          := dn_resp
resp_line_rate.plusargs     := +line_rate +key_miss_percent=10

UNIT_TESTS                  += resp_line_rate_send
resp_line_rate_send.seeds   := 1 2
resp_line_rate_send.dut     := dn_resp
resp_line_rate_send.plusargs := +line_rate +sends

# The same loads sent to one QP alone
UNIT_TESTS                  += resp_line_rate_one_qp
resp_line_rate_one_qp.seeds := 1 2
resp_line_rate_one_qp.dut   := dn_resp
resp_line_rate_one_qp.plusargs := +line_rate +qps=1 +packets=1024

UNIT_TESTS                  += resp_line_rate_one_qp_send
resp_line_rate_one_qp_send.seeds := 1 2
resp_line_rate_one_qp_send.dut := dn_resp
resp_line_rate_one_qp_send.plusargs := +line_rate +sends +qps=1 +packets=1024

UNIT_TESTS                  += resp_no_atomic
resp_no_atomic.seeds        := 1
resp_no_atomic.dut          := dn_resp

UNIT_TESTS                  += rxp
rxp.seeds                   := 1 2 3
rxp.dut                     := dn_rxp

UNIT_TESTS                  += sched
sched.seeds                 := 1 2 3
sched.dut                   := dn_sched
sched.timeout               := 900
sched.plusargs              := +key_miss_percent=0

# The same testbench with a tenth of key checks answered after a host miss
UNIT_TESTS                  += sched_key_miss
sched_key_miss.seeds        := 1
sched_key_miss.dut          := dn_sched
sched_key_miss.timeout      := 900
sched_key_miss.plusargs     := +key_miss_percent=10 +line_rate_only

# The same testbench with one key check answered with a host memory error
UNIT_TESTS                  += sched_key_error
sched_key_error.seeds       := 1
sched_key_error.dut         := dn_sched
sched_key_error.timeout     := 600
sched_key_error.plusargs    := +key_error_only

UNIT_TESTS                  += sched_plan
sched_plan.seeds            := 1 2 3
sched_plan.dut              := dn_sched_plan

# The staging class choice against a model of the rings and class arbiter
UNIT_TESTS                  += sched_class
sched_class.seeds           := 1 2 3
sched_class.dut             := dn_sched_class
UNIT_TESTS                  += sched_rates
sched_rates.seeds           := 1
sched_rates.dut             := dn_sched
sched_rates.timeout         := 900
sched_rates.plusargs        := +key_miss_percent=0 +rates_only

# The rate limiters between models of the rings and the staging
UNIT_TESTS                  += sched_rate
sched_rate.seeds            := 1 2
sched_rate.dut              := dn_sched_rate

UNIT_TESTS                  += wqe
wqe.seeds                   := 1 2 3
wqe.dut                     := dn_wqe

# =============================================================================
# Top-level tests
# =============================================================================
TOP_TESTS                   += model_loopback
model_loopback.seeds        := 1 2 3
model_loopback.dut          := none

TOP_TESTS                   += top_smoke
top_smoke.seeds             := 1 2 3
top_smoke.timeout           := 600
top_smoke.check             := python dv/scripts/decode_frames.py --quiet top_smoke_a.pcap && python dv/scripts/decode_frames.py --quiet top_smoke_b.pcap

TOP_TESTS                   += top_send_write_read
top_send_write_read.seeds   := 1 2
top_send_write_read.timeout := 900
top_send_write_read.check   := python dv/scripts/decode_frames.py --quiet top_send_write_read_a.pcap && python dv/scripts/decode_frames.py --quiet top_send_write_read_b.pcap

TOP_TESTS                   += top_write_then_read
top_write_then_read.seeds   := 1 2

TOP_TESTS                   += top_read_depth
top_read_depth.seeds        := 1 2
top_read_depth.timeout      := 1200

TOP_TESTS                   += top_modify_active
top_modify_active.seeds     := 1 2

# PSN bits of QP_MODIFY refused or taken while the QPs carry traffic
TOP_TESTS                   += top_modify_psn_rule
top_modify_psn_rule.seeds   := 1 2

TOP_TESTS                   += top_send_rts_only
top_send_rts_only.seeds     := 1 2

TOP_TESTS                   += top_set_collide
top_set_collide.seeds       := 1 2
top_set_collide.check       := python dv/scripts/decode_frames.py --quiet top_set_collide_a.pcap && python dv/scripts/decode_frames.py --quiet top_set_collide_b.pcap

TOP_TESTS                   += top_ctx_thrash
top_ctx_thrash.seeds        := 1 2

# Context thrash over a link that drops, reorders and corrupts frames
TOP_TESTS                   += top_ctx_thrash_lossy
top_ctx_thrash_lossy.seeds  := 1 2 3 4
top_ctx_thrash_lossy.timeout := 1200

TOP_TESTS                   += top_ctx_wb_error
top_ctx_wb_error.seeds      := 1 2

TOP_TESTS                   += top_ctx_wb_error_idle
top_ctx_wb_error_idle.seeds := 1 2

TOP_TESTS                   += top_fence_read
top_fence_read.seeds        := 1 2

TOP_TESTS                   += top_credit_park
top_credit_park.seeds       := 1
top_credit_park.timeout     := 1200

TOP_TESTS                   += top_budget_wakeup
top_budget_wakeup.seeds     := 1 2

TOP_TESTS                   += top_late_ack
top_late_ack.seeds          := 1 2

TOP_TESTS                   += top_read_loss
top_read_loss.seeds         := 1 2

TOP_TESTS                   += top_read_bad_response
top_read_bad_response.seeds := 1 2
top_read_bad_response.timeout := 1200

TOP_TESTS                   += top_read_cached_wait
top_read_cached_wait.seeds  := 1 2
top_read_cached_wait.timeout := 1200

# The seed picks the shape, so the plusarg is expanded for each run
TOP_TESTS                   += top_read_cached_sweep
top_read_cached_sweep.seeds := 1 2 3 4
top_read_cached_sweep.timeout := 1200
top_read_cached_sweep.plusargs = +sweep_seed=$(TEST_SEED)

# Cached READs beside 24 SENDs into a fresh region, the seed picking the shape
TOP_TESTS                   += top_read_cached_flood
top_read_cached_flood.seeds := 1 10 13 401
top_read_cached_flood.timeout := 1800

# READ response frames at the receive port while the responder drains SENDs
TOP_TESTS                   += top_read_flood_port
top_read_flood_port.seeds   := 1 2
top_read_flood_port.timeout := 1800

# A first request that is a READ, its last response lost and asked again
TOP_TESTS                   += top_read_timer_rerequest
top_read_timer_rerequest.seeds := 1 2

# A lost READ response with READs or atomics behind it that wait for the one
# READ/atomic credit, asked again by a rewind
TOP_TESTS                   += top_read_resend_credit
top_read_resend_credit.seeds := 1 2
top_read_resend_credit.timeout := 900

TOP_TESTS                   += top_rnr_retry
top_rnr_retry.seeds         := 1 2

TOP_TESTS                   += top_error_flush
top_error_flush.seeds       := 1 2

# QP moved to ERROR at a sweep of delays after a SEND took its receive WQE
TOP_TESTS                   += top_error_flush_taken
top_error_flush_taken.seeds := 1
top_error_flush_taken.timeout := 1200

TOP_TESTS                   += top_dma_error
top_dma_error.seeds         := 1 2

# Remote access NAKs to WRITEs of 40 QPs, with oversized SENDs to three more
# among them, then a healthy QP's WQEs of every kind and SENDs to it
TOP_TESTS                   += top_error_burst_responder
top_error_burst_responder.seeds := 1 3 5
top_error_burst_responder.timeout := 900

# QP_MODIFY to ERROR, QP_CREATE and moves to RTR and RTS issued back to back
# during a burst of remote access NAKs to 40 QPs
TOP_TESTS                   += top_error_burst_modify
top_error_burst_modify.seeds := 1 2
top_error_burst_modify.timeout := 900

# Remote access NAKs to READs of 32 QPs that keep class 0 short of WQE slots,
# beside ACKs to 24 QPs that gave their slots back and healthy traffic
TOP_TESTS                   += top_error_burst_rel
top_error_burst_rel.seeds   := 1 2 3 4
top_error_burst_rel.timeout := 900

# Host memory errors on the responder's placement writes of a SEND and a WRITE
TOP_TESTS                   += top_placement_write_error
top_placement_write_error.seeds := 1 2

# Placement write errors of eight QPs within about 120 cycles, and with
# +burst two more waves of 16 while the earlier QPs stay in ERROR
TOP_TESTS                   += top_placement_write_error_many
top_placement_write_error_many.seeds := 1 2

TOP_TESTS                   += top_placement_write_error_many_burst
top_placement_write_error_many_burst.seeds := 1 2
top_placement_write_error_many_burst.timeout := 1200
top_placement_write_error_many_burst.plusargs := +burst

# Placement write errors on the first packets of SENDs of 12 QPs, failing
# together before the rest of any SEND, with RQs and with one SRQ
TOP_TESTS                   += top_placement_write_error_send
top_placement_write_error_send.seeds := 1 2

TOP_TESTS                   += top_placement_write_error_send_srq
top_placement_write_error_send_srq.seeds := 1 2
top_placement_write_error_send_srq.plusargs := +srq

TOP_TESTS                   += top_cmd_refuse
top_cmd_refuse.seeds        := 1

TOP_TESTS                   += top_payload_read_error
top_payload_read_error.seeds := 1 2

TOP_TESTS                   += top_wqe_fetch_error
top_wqe_fetch_error.seeds   := 1 2

TOP_TESTS                   += top_read_data_rready
top_read_data_rready.seeds  := 1
top_read_data_rready.timeout := 900

TOP_TESTS                   += top_read_resp_error
top_read_resp_error.seeds   := 1

TOP_TESTS                   += top_key_fill_error
top_key_fill_error.seeds    := 1

TOP_TESTS                   += top_destroy_sq_send
top_destroy_sq_send.seeds   := 1

TOP_TESTS                   += top_wqe_checks
top_wqe_checks.seeds        := 1 2
top_wqe_checks.timeout      := 900

# Send WQEs whose unknown OP is above 15
TOP_TESTS                   += top_wqe_op_high
top_wqe_op_high.seeds       := 1 2

# A SEND and a WRITE whose one SGE reaches a page with an invalid
# translation entry after its first packet's bytes
TOP_TESTS                   += top_key_page_invalid
top_key_page_invalid.seeds  := 1 2
top_key_page_invalid.timeout := 600

# A SEND and a WRITE of 200,000 bytes whose source key is invalidated while
# A's MAC holds their staged packets
TOP_TESTS                   += top_key_invalidate_mid_wqe
top_key_invalidate_mid_wqe.seeds := 1 2
top_key_invalidate_mid_wqe.timeout := 900

TOP_TESTS                   += top_range_cut
top_range_cut.seeds         := 1 2
top_range_cut.timeout       := 600

TOP_TESTS                   += top_line_rate
top_line_rate.seeds         := 1
top_line_rate.timeout       := 900

TOP_TESTS                   += top_send_rate
top_send_rate.seeds         := 1
top_send_rate.timeout       := 900

TOP_TESTS                   += top_shares
top_shares.seeds            := 1
top_shares.timeout          := 900

TOP_TESTS                   += top_shares_one_qp
top_shares_one_qp.seeds     := 1
top_shares_one_qp.timeout   := 900

TOP_TESTS                   += top_isolation_across
top_isolation_across.seeds  := 1
top_isolation_across.timeout := 1800

TOP_TESTS                   += top_isolation_within
top_isolation_within.seeds  := 1
top_isolation_within.timeout := 1800

TOP_TESTS                   += top_atomic_same_addr
top_atomic_same_addr.seeds  := 1 2
top_atomic_same_addr.check  := python dv/scripts/decode_frames.py --quiet top_atomic_same_addr_a.pcap && python dv/scripts/decode_frames.py --quiet top_atomic_same_addr_b.pcap

TOP_TESTS                   += top_atomic_dup
top_atomic_dup.seeds        := 1 2
top_atomic_dup.check        := python dv/scripts/decode_frames.py --quiet top_atomic_dup_a.pcap && python dv/scripts/decode_frames.py --quiet top_atomic_dup_b.pcap

TOP_TESTS                   += top_srq_order
top_srq_order.seeds         := 1 2
top_srq_order.check         := python dv/scripts/decode_frames.py --quiet top_srq_order_a.pcap && python dv/scripts/decode_frames.py --quiet top_srq_order_b.pcap

# SRQ WQEs taken by SENDs at a sweep of delays before their QPs move to ERROR
TOP_TESTS                   += top_srq_error_taken
top_srq_error_taken.seeds   := 1 2
top_srq_error_taken.timeout := 1200

# SRQ WQEs taken by SENDs of several packets cut by their QPs' errors
TOP_TESTS                   += top_srq_error_cut
top_srq_error_cut.seeds     := 1 2
top_srq_error_cut.timeout   := 1200

# SRQ SENDs cut by QP errors in one context set whose lines are evicted
# throughout, the errors queued beside those of two further QPs
TOP_TESTS                   += top_srq_error_evict
top_srq_error_evict.seeds   := 1 2
top_srq_error_evict.timeout := 1200

# SRQ SENDs whose receive CQEs wait on slow host writes as their QPs move to
# ERROR, each completed with success exactly when its ACK left
TOP_TESTS                   += top_srq_error_event
top_srq_error_event.seeds   := 1 2
top_srq_error_event.timeout := 1200

# Messages placed and acknowledged before their QPs move to ERROR, by
# QP_MODIFY or by a remote access error on the next request
TOP_TESTS                   += top_error_after_ack
top_error_after_ack.seeds   := 1 2
top_error_after_ack.timeout := 1200

# A SEND behind READs whose answers its QP's error drops, completed with
# success exactly when its ACK left, beside one READ whose answer is under way
TOP_TESTS                   += top_error_read_answer_dropped
top_error_read_answer_dropped.seeds := 1 2
top_error_read_answer_dropped.timeout := 600

# An SRQ SEND cut by its QP's error behind the QP's earlier SEND, whose SRQ
# WQE read is slow
TOP_TESTS                   += top_srq_cut_order
top_srq_cut_order.seeds     := 1 2
top_srq_cut_order.timeout   := 1200

# SRQ SENDs dropped after their QPs' errors by lanes that last placed WRITEs
# of QPs on another CQ, each flush on its QP's receive CQ with the SRQN
TOP_TESTS                   += top_srq_error_lanes
top_srq_error_lanes.seeds   := 1 2
top_srq_error_lanes.timeout := 1200

TOP_TESTS                   += top_rx_cold_qp
top_rx_cold_qp.seeds        := 1 2

TOP_TESTS                   += top_dead_peer
top_dead_peer.seeds         := 1
top_dead_peer.check         := python dv/scripts/decode_frames.py --quiet top_dead_peer_a.pcap && python dv/scripts/decode_frames.py --quiet top_dead_peer_b.pcap

# Healthy QPs of class 0 beside 512 dead-peer QPs of the same class. One
# seed, because the dead QPs' timeouts make it long.
TOP_TESTS                   += top_dead_peer_class
top_dead_peer_class.seeds   := 1
top_dead_peer_class.timeout := 1800

TOP_TESTS                   += top_rate_wake
top_rate_wake.seeds         := 1

TOP_TESTS                   += top_ctx_evict_staged
top_ctx_evict_staged.seeds  := 1 2

# The isolation loads again, with the small QP's lkey dropped before each
# SEND, and with every QP of both engines in one context cache set. Long
# measurements, one seed each.
TOP_TESTS                   += top_isolation_across_cold_key
top_isolation_across_cold_key.seeds := 1
top_isolation_across_cold_key.timeout := 1800

TOP_TESTS                   += top_isolation_across_one_set
top_isolation_across_one_set.seeds := 1
top_isolation_across_one_set.timeout := 1800

TOP_TESTS                   += top_isolation_within_one_set
top_isolation_within_one_set.seeds := 1
top_isolation_within_one_set.timeout := 1800

# The isolation loads measured from 8,000 cycles after the first WRITEs, with
# a cold translation cache, a MAC taking a beat in 61% of cycles and WQEs that
# start up to 16 bytes into each MiB.
TOP_TESTS                   += top_isolation_across_start
top_isolation_across_start.seeds := 1
top_isolation_across_start.timeout := 1800

TOP_TESTS                   += top_isolation_within_start
top_isolation_within_start.seeds := 1
top_isolation_within_start.timeout := 1800

# Remote access enables of the responder QP
TOP_TESTS                   += top_access_flags
top_access_flags.seeds      := 1 2
top_access_flags.timeout    := 600

# Receive-side invalid requests and READ key failures
TOP_TESTS                   += top_rx_invalid_request
top_rx_invalid_request.seeds := 1
top_rx_invalid_request.timeout := 600

# READs refused at their second page by an invalid translation entry
TOP_TESTS                   += top_read_key_later_page
top_read_key_later_page.seeds := 1 2
top_read_key_later_page.timeout := 600

# Solicited arming of a receive CQ
TOP_TESTS                   += top_solicited_arm
top_solicited_arm.seeds     := 1
top_solicited_arm.timeout   := 600

# The line-rate load with every tenth message through keys never used
# before, and with one QP whose every lkey check fails. One seed each.
TOP_TESTS                   += top_line_rate_key_miss
top_line_rate_key_miss.seeds := 1
top_line_rate_key_miss.timeout := 900

TOP_TESTS                   += top_line_rate_key_fail
top_line_rate_key_fail.seeds := 1
top_line_rate_key_fail.timeout := 900

# Atomics of four QPs to one counter, two of them through cold rkeys
TOP_TESTS                   += top_atomic_commit_order
top_atomic_commit_order.seeds := 1 2
top_atomic_commit_order.timeout := 600

# Atomics to one counter, some parked behind their QP's cold-key WRITE
TOP_TESTS                   += top_atomic_parked_commit
top_atomic_parked_commit.seeds := 1 2
top_atomic_parked_commit.timeout := 600

# A second round of WQEs on slots the first round freed
TOP_TESTS                   += top_slot_reuse
top_slot_reuse.seeds        := 1 2
top_slot_reuse.timeout      := 600
top_slot_reuse.check        := python dv/scripts/decode_frames.py --quiet top_slot_reuse_a.pcap && python dv/scripts/decode_frames.py --quiet top_slot_reuse_b.pcap

# Responses and new WQEs inside the windows of a WQE slot release
TOP_TESTS                   += top_release_window
top_release_window.seeds    := 1 2
top_release_window.timeout  := 900
top_release_window.check    := python dv/scripts/decode_frames.py --quiet top_release_window_a.pcap && python dv/scripts/decode_frames.py --quiet top_release_window_b.pcap

# Resends after a WQE slot release, mid message and with packets staged
TOP_TESTS                   += top_release_una
top_release_una.seeds       := 1 2
top_release_una.timeout     := 900
top_release_una.check       := python dv/scripts/decode_frames.py --quiet top_release_una_a.pcap && python dv/scripts/decode_frames.py --quiet top_release_una_b.pcap

# Three rate-limited QPs beside bulk WRITEs, a long window, one seed
TOP_TESTS                   += top_rate_limit
top_rate_limit.seeds        := 1
top_rate_limit.timeout      := 900

# =============================================================================
# Builds without atomics, shared receive queues or rate limiters
# =============================================================================
# Each build runs the smoke test and a test of its missing feature. The
# files.f of each folder names the build.
TOP_TESTS                   += top_smoke_no_atomic
top_smoke_no_atomic.seeds   := 1
top_smoke_no_atomic.timeout := 600
top_smoke_no_atomic.check   := python dv/scripts/decode_frames.py --quiet top_smoke_a.pcap && python dv/scripts/decode_frames.py --quiet top_smoke_b.pcap

TOP_TESTS                   += top_no_atomic
top_no_atomic.seeds         := 1 2
top_no_atomic.timeout       := 600

TOP_TESTS                   += top_smoke_no_srq
top_smoke_no_srq.seeds      := 1
top_smoke_no_srq.timeout    := 600
top_smoke_no_srq.check      := python dv/scripts/decode_frames.py --quiet top_smoke_a.pcap && python dv/scripts/decode_frames.py --quiet top_smoke_b.pcap

TOP_TESTS                   += top_no_srq
top_no_srq.seeds            := 1 2
top_no_srq.timeout          := 600

TOP_TESTS                   += top_smoke_no_rate_limit
top_smoke_no_rate_limit.seeds := 1
top_smoke_no_rate_limit.timeout := 600
top_smoke_no_rate_limit.check := python dv/scripts/decode_frames.py --quiet top_smoke_a.pcap && python dv/scripts/decode_frames.py --quiet top_smoke_b.pcap

TOP_TESTS                   += top_no_rate_limit
top_no_rate_limit.seeds     := 1 2
top_no_rate_limit.timeout   := 600
# -----------------------------------------------------------------------------
# Reliability over a lossy link, errors and reset
# -----------------------------------------------------------------------------
TOP_TESTS                   += top_psn_wrap_resend
top_psn_wrap_resend.seeds   := 1 2

TOP_TESTS                   += top_nak_mid_resend
top_nak_mid_resend.seeds    := 1 2

TOP_TESTS                   += top_lossy_random
top_lossy_random.seeds      := 1 2 3
top_lossy_random.timeout    := 900

TOP_TESTS                   += top_read64_rx
top_read64_rx.seeds         := 1 2
top_read64_rx.timeout       := 900

TOP_TESTS                   += top_fence_rate
top_fence_rate.seeds        := 1 2
top_fence_rate.timeout      := 900

TOP_TESTS                   += top_rnr_exhaust_rate
top_rnr_exhaust_rate.seeds  := 1 2
top_rnr_exhaust_rate.timeout := 900

TOP_TESTS                   += top_set_pins
top_set_pins.seeds          := 1 2
top_set_pins.timeout        := 900

TOP_TESTS                   += top_reset_one
top_reset_one.seeds         := 1 2
top_reset_one.timeout       := 900

TOP_TESTS                   += top_timer_restart
top_timer_restart.seeds     := 1 2

TOP_TESTS                   += top_read64_burst
top_read64_burst.seeds      := 1 2
top_read64_burst.timeout    := 900

# PSN bits of QP_MODIFY refused outside their state changes
TOP_TESTS                   += top_modify_psn
top_modify_psn.seeds        := 1 2
top_modify_psn.timeout      := 900

# Atomics of several QPs to one counter, some behind cold-key WRITEs
TOP_TESTS                   += top_atomic_parked_order
top_atomic_parked_order.seeds := 1 2
top_atomic_parked_order.timeout := 600

# A context set still serving after fills that are never looked up
TOP_TESTS                   += top_ctx_kept_ways
top_ctx_kept_ways.seeds     := 1 2
top_ctx_kept_ways.timeout   := 900

# Responses racing the release of WQE slots, swept over 160 QPs
TOP_TESTS                   += top_release_race
top_release_race.seeds      := 1 2
top_release_race.timeout    := 1200

# Resend points of QPs whose WQE slots were released
TOP_TESTS                   += top_release_resend
top_release_resend.seeds    := 1 2
top_release_resend.timeout  := 900

# Cold keys and cold receive WQEs both ways, with READs both ways
TOP_TESTS                   += top_rx_cold_bidir
top_rx_cold_bidir.seeds     := 1 2
top_rx_cold_bidir.timeout   := 1800

# One QP's READ responses on a cold lkey beside 15 others
TOP_TESTS                   += top_read_cold_lkey
top_read_cold_lkey.seeds    := 1 2
top_read_cold_lkey.timeout  := 1200

# Allowed and refused QP state changes, idle and with traffic
TOP_TESTS                   += top_modify_state_rule
top_modify_state_rule.seeds := 1 2
top_modify_state_rule.timeout := 900

# Doorbells rung in INIT, then flushed in ERROR or sent in RTS
TOP_TESTS                   += top_flush_from_init
top_flush_from_init.seeds   := 1 2
top_flush_from_init.timeout := 900

# Other QPs' READ placement beside bursts on a cold lkey
TOP_TESTS                   += top_placement_pool_cap
top_placement_pool_cap.seeds := 1 2
top_placement_pool_cap.timeout := 1200

# READs and atomics linked around a WQE slot release, swept over 160 QPs
TOP_TESTS                   += top_release_read_restart
top_release_read_restart.seeds := 1 2
top_release_read_restart.timeout := 1200

# The same sweep with a retransmit timeout that B's held answers outlast
TOP_TESTS                   += top_release_read_restart_fast_timer
top_release_read_restart_fast_timer.seeds := 1 2
top_release_read_restart_fast_timer.timeout := 1200
top_release_read_restart_fast_timer.plusargs := +fast_timer

# Requests refused for RX room and their resends refused again
TOP_TESTS                   += top_resend_refused
top_resend_refused.seeds    := 1 2
top_resend_refused.timeout  := 1200

# Resends refused again on a link that loses nothing, followed by the model
TOP_TESTS                   += top_resend_refused_lossless
top_resend_refused_lossless.seeds := 1 2
top_resend_refused_lossless.timeout := 1200

# Requests dropped at once at a full receive buffer on a link that loses nothing
TOP_TESTS                   += top_drop_at_once_lossless
top_drop_at_once_lossless.seeds := 1
top_drop_at_once_lossless.timeout := 1200

# Sixteen QP pairs that fail in waves beside model-checked traffic, by host
# memory errors and QP_MODIFY to ERROR, by key failures and unknown OPs, and
# with invalid pages inside send SGEs
TOP_TESTS                   += top_error_soak
top_error_soak.seeds        := 1 2
top_error_soak.timeout      := 600

TOP_TESTS                   += top_key_error_soak
top_key_error_soak.seeds    := 1 2
top_key_error_soak.timeout  := 600

TOP_TESTS                   += top_key_page_soak
top_key_page_soak.seeds     := 1 2
top_key_page_soak.timeout   := 600

# Twenty-four to forty QPs whose first WRITE draws a NAK remote access error
# within 1,500 cycles, often between the packets of a WRITE behind it
TOP_TESTS                   += top_error_burst_slots
top_error_burst_slots.seeds := 1 2 6 10
top_error_burst_slots.timeout := 900

# The same burst on forty QPs at once, with a cap of 20 cells on what each
# QP may have staged when its error comes
TOP_TESTS                   += top_error_burst_notices
top_error_burst_notices.seeds := 2 3 4
top_error_burst_notices.timeout := 900

# Twenty-six to forty QPs whose first WRITE carries an rkey with a wrong tag,
# each writing a region of its own, with WRITEs of four packets behind
TOP_TESTS                   += top_error_burst_rkey
top_error_burst_rkey.seeds  := 1 3 4
top_error_burst_rkey.timeout := 600

# The same burst with the WRITEs of every QP in one region of 2 MB pages
TOP_TESTS                   += top_error_burst_rkey_one_region
top_error_burst_rkey_one_region.seeds := 1 6 8
top_error_burst_rkey_one_region.timeout := 600
