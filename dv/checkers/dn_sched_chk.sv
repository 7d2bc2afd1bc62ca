// ----------------------------------------------------------------------------
// dn_sched_chk.sv
// Handshake and packet table checks of the scheduler
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_chk #(
    parameter int PT_ENTRIES = 64
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    init_done,
    input logic                    s_wqev_valid,
    input logic                    s_wqev_ready,
    input logic [  `DN_WQEV_W-1:0] s_wqev_data,
    input logic                    m_swrd_valid,
    input logic                    m_swrd_ready,
    input logic [ `DN_WSLOT_W-1:0] m_swrd_data,
    input logic                    m_wfree_valid,
    input logic                    m_wfree_ready,
    input logic [ `DN_WFREE_W-1:0] m_wfree_data,
    input logic                    m_skey_valid,
    input logic                    m_skey_ready,
    input logic [  `DN_KREQ_W-1:0] m_skey_data,
    input logic                    m_prd_valid,
    input logic                    m_prd_ready,
    input logic [`DN_PRDREQ_W-1:0] m_prd_data,
    input logic                    m_pkt_valid,
    input logic                    m_pkt_ready,
    input logic [   `DN_PKT_W-1:0] m_pkt_data,
    input logic                    m_sctx_valid,
    input logic                    m_sctx_ready,
    input logic [`DN_CTXREQ_W-1:0] m_sctx_data,
    input logic                    m_wpsn_valid,
    input logic                    m_wpsn_ready,
    input logic [  `DN_WPSN_W-1:0] m_wpsn_data,
    input logic                    s_rcmd_valid,
    input logic                    s_rcmd_ready,
    input logic [  `DN_RCMD_W-1:0] s_rcmd_data,
    input logic                    m_alloc_valid,
    input logic                    m_alloc_ready,
    input logic [ `DN_ALLOC_W-1:0] m_alloc_data,
    input logic                    m_dfree_valid,
    input logic                    m_dfree_ready,
    input logic [  `DN_CELL_W-1:0] m_dfree_data,
    input logic                    m_rjdone_valid,
    input logic                    m_rrefuse_valid,
    input logic                    m_rrefuse_ready,
    input logic [   `DN_QPN_W-1:0] m_rrefuse_data,
    input logic                    dynfill_valid,
    input logic                    fill_ready,
    input logic [  PT_ENTRIES-1:0] pt_valid,
    input logic [  PT_ENTRIES-1:0] pt_has_prev,
    input logic [  PT_ENTRIES-1:0] pt_next_valid,
    input logic                    dfree_owner,
    input logic                    sent_job_done,
    input logic                    disc_job_done,
    input logic                    disc_done_hold
);

  // ==========================================================================
  // Stream handshakes
  // ==========================================================================
  // Valid holds until ready, and data holds with it.
  `define DN_STREAM_HOLD(name, valid, ready, data) \
    name : assert property (@(posedge clk) disable iff (rst) \
      valid && !ready |=> valid && $stable(data));

  `DN_STREAM_HOLD(a_wqev_hold, s_wqev_valid, s_wqev_ready, s_wqev_data)
  `DN_STREAM_HOLD(a_swrd_hold, m_swrd_valid, m_swrd_ready, m_swrd_data)
  `DN_STREAM_HOLD(a_wfree_hold, m_wfree_valid, m_wfree_ready, m_wfree_data)
  `DN_STREAM_HOLD(a_skey_hold, m_skey_valid, m_skey_ready, m_skey_data)
  `DN_STREAM_HOLD(a_prd_hold, m_prd_valid, m_prd_ready, m_prd_data)
  `DN_STREAM_HOLD(a_pkt_hold, m_pkt_valid, m_pkt_ready, m_pkt_data)
  `DN_STREAM_HOLD(a_sctx_hold, m_sctx_valid, m_sctx_ready, m_sctx_data)
  `DN_STREAM_HOLD(a_wpsn_hold, m_wpsn_valid, m_wpsn_ready, m_wpsn_data)
  `DN_STREAM_HOLD(a_rcmd_hold, s_rcmd_valid, s_rcmd_ready, s_rcmd_data)
  `DN_STREAM_HOLD(a_alloc_hold, m_alloc_valid, m_alloc_ready, m_alloc_data)
  `DN_STREAM_HOLD(a_dfree_hold, m_dfree_valid, m_dfree_ready, m_dfree_data)
  `DN_STREAM_HOLD(a_rrefuse_hold, m_rrefuse_valid, m_rrefuse_ready, m_rrefuse_data)

  `undef DN_STREAM_HOLD

  // ==========================================================================
  // Reset and initialization
  // ==========================================================================
  a_no_take_before_init :
  assert property (@(posedge clk) !init_done |-> !s_wqev_ready && !s_rcmd_ready);

  a_quiet_after_reset :
  assert property (@(posedge clk)
    rst |=> !m_swrd_valid && !m_wfree_valid && !m_skey_valid && !m_prd_valid && !m_pkt_valid &&
            !m_sctx_valid && !m_wpsn_valid && !m_alloc_valid && !m_dfree_valid && !m_rjdone_valid);

  // ==========================================================================
  // Context fills
  // ==========================================================================
  // The context cache cannot hold a fill, so the per-QP state takes one in
  // every cycle and its queue must always have room.
  a_fill_room :
  assert property (@(posedge clk) disable iff (rst) dynfill_valid |-> fill_ready);

  // ==========================================================================
  // Payload reads
  // ==========================================================================
  // Whole rows, one to four beats, never across a 512-byte boundary.
  a_read_shape :
  assert property (@(posedge clk) disable iff (rst)
    m_prd_valid |-> (m_prd_data[6:0] == 7'd0) && (m_prd_data[`DN_PRDREQ_BEATS] >= 3'd1) &&
                    ({1'b0, m_prd_data[8:7]} + m_prd_data[`DN_PRDREQ_BEATS] <= 3'd4));

  // Every payload read names the QP it belongs to.
  wire [23:0] prd_user = m_prd_data[`DN_PRDREQ_USER];

  a_read_owner :
  assert property (@(posedge clk) disable iff (rst)
    m_prd_valid |-> prd_user[`DN_RDUSER_QPV]);

  // ==========================================================================
  // Packet descriptors
  // ==========================================================================
  a_cells_fit :
  assert property (@(posedge clk) disable iff (rst)
    m_pkt_valid |-> m_pkt_data[`DN_PKT_NUM_CELLS] <= `DN_PKT_MAX_CELLS);

  a_packet_class :
  assert property (@(posedge clk) disable iff (rst)
    m_pkt_valid |-> m_pkt_data[`DN_PKT_CLASS] <= `DN_CLASS_RESP);

  // ==========================================================================
  // Packet table
  // ==========================================================================
  // Links only join valid entries, and an entry waiting behind another has
  // exactly one predecessor.
  a_links_valid :
  assert property (@(posedge clk) disable iff (rst)
    ((pt_has_prev | pt_next_valid) & ~pt_valid) == '0);

  a_one_head_link :
  assert property (@(posedge clk) disable iff (rst) $countones(
      pt_has_prev
  ) <= $countones(
      pt_next_valid & pt_valid
  ));

  // ==========================================================================
  // Cell requests
  // ==========================================================================
  a_request_cells :
  assert property (@(posedge clk) disable iff (rst)
    m_alloc_valid && !m_alloc_data[`DN_ALLOC_WITHDRAW] |->
      m_alloc_data[`DN_ALLOC_CELLS] >= 5'd1 && m_alloc_data[`DN_ALLOC_CELLS] <= `DN_PKT_MAX_CELLS);

  // The owner of the discard port never changes under a waiting cell. A cell
  // taken after a wait may be its packet's last, so no cell need follow it.
  a_dfree_owner :
  assert property (@(posedge clk) disable iff (rst)
    m_dfree_valid && !m_dfree_ready |=> m_dfree_valid && dfree_owner == $past(dfree_owner));

  // ==========================================================================
  // Response job ends
  // ==========================================================================
  // A discarded last packet waits at most a cycle, so the next one never
  // finds it still waiting.
  a_job_end_kept :
  assert property (@(posedge clk) disable iff (rst)
    disc_job_done |-> !(disc_done_hold && sent_job_done));

  a_job_end_sent :
  assert property (@(posedge clk) disable iff (rst)
    disc_done_hold || sent_job_done |-> m_rjdone_valid);

endmodule

bind dn_sched dn_sched_chk #(
    .PT_ENTRIES(PT_ENTRIES)
) u_sched_chk (
    .clk           (clk),
    .rst           (rst),
    .init_done     (init_done),
    .s_wqev_valid  (s_wqev_valid),
    .s_wqev_ready  (s_wqev_ready),
    .s_wqev_data   (s_wqev_data),
    .m_swrd_valid  (m_swrd_valid),
    .m_swrd_ready  (m_swrd_ready),
    .m_swrd_data   (m_swrd_data),
    .m_wfree_valid (m_wfree_valid),
    .m_wfree_ready (m_wfree_ready),
    .m_wfree_data  (m_wfree_data),
    .m_skey_valid  (m_skey_valid),
    .m_skey_ready  (m_skey_ready),
    .m_skey_data   (m_skey_data),
    .m_prd_valid   (m_prd_valid),
    .m_prd_ready   (m_prd_ready),
    .m_prd_data    (m_prd_data),
    .m_pkt_valid   (m_pkt_valid),
    .m_pkt_ready   (m_pkt_ready),
    .m_pkt_data    (m_pkt_data),
    .m_sctx_valid  (m_sctx_valid),
    .m_sctx_ready  (m_sctx_ready),
    .m_sctx_data   (m_sctx_data),
    .m_wpsn_valid  (m_wpsn_valid),
    .m_wpsn_ready  (m_wpsn_ready),
    .m_wpsn_data   (m_wpsn_data),
    .s_rcmd_valid  (s_rcmd_valid),
    .s_rcmd_ready  (s_rcmd_ready),
    .s_rcmd_data   (s_rcmd_data),
    .m_alloc_valid (m_alloc_valid),
    .m_alloc_ready (m_alloc_ready),
    .m_alloc_data  (m_alloc_data),
    .m_dfree_valid (m_dfree_valid),
    .m_dfree_ready (m_dfree_ready),
    .m_dfree_data  (m_dfree_data),
    .m_rjdone_valid(m_rjdone_valid),
    .m_rrefuse_valid(m_rrefuse_valid),
    .m_rrefuse_ready(m_rrefuse_ready),
    .m_rrefuse_data (m_rrefuse_data),
    .dynfill_valid (s_dynfill_valid),
    .fill_ready    (u_qp.fill_ready),
    .pt_valid      (u_send.valid_reg),
    .pt_has_prev   (u_send.has_prev_reg),
    .pt_next_valid (u_send.next_valid_reg),
    .dfree_owner   (owner_send),
    .sent_job_done (u_send.sent_job_done),
    .disc_job_done (u_send.disc_job_done),
    .disc_done_hold(u_send.disc_done_reg)
);

// ============================================================================
// Per-slot send state lanes
// ============================================================================
module dn_sched_qp_chk (
    input logic                   clk,
    input logic                   rst,
    input logic                   r_grant,
    input logic                   r_fill,
    input logic                   e_grant,
    input logic                   w_grant,
    input logic [            1:0] r_bank,
    input logic [            1:0] e_bank,
    input logic [            1:0] w_bank,
    input logic                   gather_valid,
    input logic [            1:0] gather_bank,
    input logic                   r1_valid,
    input logic                   e1_valid,
    input logic                   w1_valid,
    input logic [`DN_CSLOT_W-1:0] r1_cslot,
    input logic [`DN_CSLOT_W-1:0] e1_cslot,
    input logic [`DN_CSLOT_W-1:0] w1_cslot,
    input logic [            3:0] push_count,
    input logic                   rsp_valid,
    input logic                   qperr_valid,
    input logic                   qperr_room,
    input logic                   init_busy,
    input logic                   r1_write,
    input logic                   e1_write,
    input logic                   w1_write,
    input logic [   `DN_SQ_W-1:0] r_qp_next,
    input logic [   `DN_SQ_W-1:0] e_qp_next,
    input logic [   `DN_SQ_W-1:0] w_qp_next,
    input logic                   free_valid,
    input logic [`DN_WSLOT_W-1:0] free_slot,
    input logic [`DN_WSLOT_W-1:0] w1_wslot
);

  // one operation a bank
  a_lanes_re_bank :
  assert property (@(posedge clk) disable iff (rst) r_grant && e_grant |-> r_bank != e_bank);
  a_lanes_rw_bank :
  assert property (@(posedge clk) disable iff (rst) r_grant && w_grant |-> r_bank != w_bank);
  a_lanes_ew_bank :
  assert property (@(posedge clk) disable iff (rst) e_grant && w_grant |-> e_bank != w_bank);

  // A gather holds its bank's read port, which only a fill does not need.
  a_gather_r_bank :
  assert property (@(posedge clk) disable iff (rst)
    gather_valid && r_grant && !r_fill |-> r_bank != gather_bank);
  a_gather_e_bank :
  assert property (@(posedge clk) disable iff (rst) gather_valid && e_grant |-> e_bank != gather_bank);
  a_gather_w_bank :
  assert property (@(posedge clk) disable iff (rst) gather_valid && w_grant |-> w_bank != gather_bank);

  // Forwarding picks one lane, so lanes in flight hold different slots.
  a_slots_re :
  assert property (@(posedge clk) disable iff (rst) r1_valid && e1_valid |-> r1_cslot != e1_cslot);
  a_slots_rw :
  assert property (@(posedge clk) disable iff (rst) r1_valid && w1_valid |-> r1_cslot != w1_cslot);
  a_slots_ew :
  assert property (@(posedge clk) disable iff (rst) e1_valid && w1_valid |-> e1_cslot != w1_cslot);

  // A QP error notice has no ready, and the completion engine sends one only
  // while the error queue has room.
  a_qperr_room :
  assert property (@(posedge clk) disable iff (rst) qperr_valid |-> qperr_room)
  else $error("dn_sched_qp: QP error notice lost on a full queue");

  // The ring push queue never overflows.
  a_push_queue :
  assert property (@(posedge clk) disable iff (rst) push_count <= 4'd8);

  // The engine's answers come two cycles after its operation is taken.
  a_engine_answer :
  assert property (@(posedge clk) disable iff (rst) e_grant |=> ##1 rsp_valid);
  a_engine_answer_only :
  assert property (@(posedge clk) disable iff (rst) rsp_valid |-> $past(e_grant, 2));

  // ==========================================================================
  // Current WQEs of freed slots
  // ==========================================================================
  // The current WQE of every slot is mirrored from the record writes, with a
  // count of the slots naming each WQE slot, so a WQE slot is never some
  // QP's current WQE as it is freed or while it waits for a new WQE.
  int cur_of  [`DN_CSLOTS];
  int holders [`DN_WSLOTS];

  function automatic void track(logic [`DN_CSLOT_W-1:0] cslot, logic [`DN_SQ_W-1:0] qp);
    int now;
    if (cslot >= `DN_CSLOTS) return;
    now = qp[`DN_SQ_CUR_VALID] ? int'(qp[`DN_SQ_CUR]) : -1;
    if (cur_of[cslot] >= 0) holders[cur_of[cslot]]--;
    if (now >= 0) holders[now]++;
    cur_of[cslot] = now;
  endfunction

  // Cleared only in reset, to keep the loops out of every other cycle. The
  // record writes of the initialization walk are not tracked.
  always @(posedge clk) begin
    if (rst) begin
      foreach (cur_of[c]) cur_of[c] = -1;
      foreach (holders[w]) holders[w] = 0;
    end else if (!init_busy) begin
      if (r1_write) track(r1_cslot, r_qp_next);
      if (e1_write) track(e1_cslot, e_qp_next);
      if (w1_write) track(w1_cslot, w_qp_next);
    end
  end

  a_free_not_current :
  assert property (@(posedge clk) disable iff (rst) free_valid |-> holders[free_slot] == 0);

  a_arrival_not_current :
  assert property (@(posedge clk) disable iff (rst) w1_valid |-> holders[w1_wslot] == 0);

endmodule

bind dn_sched_qp dn_sched_qp_chk u_qp_chk (
    .clk         (clk),
    .rst         (rst),
    .r_grant     (r_grant),
    .r_fill      (r_fill),
    .e_grant     (e_grant),
    .w_grant     (w_grant),
    .r_bank      (r_bank),
    .e_bank      (e_bank),
    .w_bank      (w_bank),
    .gather_valid(s_dyngather_valid),
    .gather_bank (gather_bank),
    .r1_valid    (r1_valid_reg),
    .e1_valid    (e1_valid_reg),
    .w1_valid    (w1_valid_reg),
    .r1_cslot    (r1_cslot_reg),
    .e1_cslot    (e1_cslot_reg),
    .w1_cslot    (w1_cslot_reg),
    .push_count  (u_push.count_reg),
    .rsp_valid   (rsp_valid),
    .qperr_valid (s_qperr_valid),
    .qperr_room  (qperr_room),
    .init_busy   (init_busy_reg),
    .r1_write    (r1_write),
    .e1_write    (e1_write),
    .w1_write    (w1_write),
    .r_qp_next   (r_qp_next),
    .e_qp_next   (e_qp_next),
    .w_qp_next   (w_qp_next),
    .free_valid  (u_slots.free_valid_reg),
    .free_slot   (u_slots.free_slot_reg),
    .w1_wslot    (w1_wslot_reg)
);
