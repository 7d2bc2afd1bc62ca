// ----------------------------------------------------------------------------
// dn_resp_chk.sv
// Bound assertions of the responder
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_chk (
    input logic                     clk,
    input logic                     rst,
    input logic                     m_rxrd_resp_valid,
    input logic                     m_rxrd_resp_ready,
    input logic [   `DN_RXRD_W-1:0] m_rxrd_resp_data,
    input logic                     m_pkey_valid,
    input logic                     m_pkey_ready,
    input logic [   `DN_KREQ_W-1:0] m_pkey_data,
    input logic                     m_rspwr_valid,
    input logic                     m_rspwr_ready,
    input logic [ `DN_WRBEAT_W-1:0] m_rspwr_data,
    input logic                     m_rjob_valid,
    input logic                     m_rjob_ready,
    input logic [   `DN_RJOB_W-1:0] m_rjob_data,
    input logic                     m_rcpl_valid,
    input logic                     m_rcpl_ready,
    input logic [    `DN_CPL_W-1:0] m_rcpl_data,
    input logic                     m_rsprd_valid,
    input logic                     m_rsprd_ready,
    input logic [  `DN_RDREQ_W-1:0] m_rsprd_data,
    input logic                     m_rsperr_valid,
    input logic                     m_rsperr_ready,
    input logic [    `DN_CPL_W-1:0] m_rsperr_data,
    input logic                     m_rconn_valid,
    input logic                     m_rconn_ready,
    input logic [`DN_SLOTREQ_W-1:0] m_rconn_data,
    input logic                     s_rconn_rsp_valid,
    input logic [  `DN_WRNUM_W-1:0] wr_done
);

  localparam int LANES = 16;

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  property stream_holds(valid, ready, data);
    @(posedge clk) disable iff (rst) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  assert property (stream_holds(m_rxrd_resp_valid, m_rxrd_resp_ready, m_rxrd_resp_data))
  else $error("row read changed before it was taken");
  assert property (stream_holds(m_pkey_valid, m_pkey_ready, m_pkey_data))
  else $error("key request changed before it was taken");
  assert property (stream_holds(m_rspwr_valid, m_rspwr_ready, m_rspwr_data))
  else $error("write beat changed before it was taken");
  assert property (stream_holds(m_rjob_valid, m_rjob_ready, m_rjob_data))
  else $error("response job changed before it was taken");
  assert property (stream_holds(m_rcpl_valid, m_rcpl_ready, m_rcpl_data))
  else $error("receive completion changed before it was taken");
  assert property (stream_holds(m_rsprd_valid, m_rsprd_ready, m_rsprd_data))
  else $error("host read changed before it was taken");
  assert property (stream_holds(m_rsperr_valid, m_rsperr_ready, m_rsperr_data))
  else $error("error completion changed before it was taken");
  assert property (stream_holds(m_rconn_valid, m_rconn_ready, m_rconn_data))
  else $error("connection read changed before it was taken");
  assert property (stream_holds(dn_resp.u_cut.m_cpl_valid, dn_resp.u_cut.m_cpl_ready,
                                dn_resp.u_cut.m_cpl_data))
  else $error("cut WQE's flush completion changed before it was taken");

  // A placement burst holds the host write channel from its first beat, so
  // its later beats must follow in every cycle
  logic burst_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      burst_open <= 1'b0;
    end else if (m_rspwr_valid && m_rspwr_ready) begin
      burst_open <= !m_rspwr_data[`DN_WRBEAT_LAST];
    end
  end

  assert property (@(posedge clk) disable iff (rst) burst_open |-> m_rspwr_valid)
  else $error("placement burst left a cycle without a beat");

  // nothing is offered while in reset
  assert property (@(posedge clk) rst |-> !m_rspwr_valid && !m_rjob_valid && !m_rcpl_valid &&
                                          !m_rsperr_valid && !m_rsprd_valid && !m_pkey_valid)
  else $error("a valid output is high in reset");

  assert property (@(posedge clk) disable iff (rst)
                   m_rconn_valid && m_rconn_ready |-> ##2 s_rconn_rsp_valid)
  else $error("connection read not answered two cycles later");

  // ==========================================================================
  // Queues inside the unit never overflow
  // ==========================================================================
  assert property (@(posedge clk) disable iff (rst)
                   dn_resp.u_intake.wake || dn_resp.u_intake.rewake_push |->
                   dn_resp.u_intake.u_wake_fifo.s_ready)
  else $error("slot wake queue overflow");

  assert property (@(posedge clk) disable iff (rst)
                   dn_resp.u_release.completes || dn_resp.u_release.srq_flush ||
                   dn_resp.u_release.cut_push |->
                   dn_resp.u_release.u_cpl_fifo.s_ready)
  else $error("completion queue overflow");

  assert property (@(posedge clk) disable iff (rst)
                   dn_resp.u_release.local_error |-> dn_resp.u_release.u_error_fifo.s_ready &&
                                                     dn_resp.u_release.err_free_found)
  else $error("error queue or drop table overflow");

  assert property (@(posedge clk) disable iff (rst)
                   dn_resp.u_release.update_push |-> dn_resp.u_release.u_update_fifo.s_ready)
  else $error("state update queue overflow");

  assert property (@(posedge clk) disable iff (rst)
                   dn_resp.s_rjdone_valid |-> dn_resp.u_state.u_done_fifo.s_ready)
  else $error("done notice queue overflow");

  assert property (@(posedge clk) disable iff (rst)
                   dn_resp.u_host.u_write.s_rxrd_resp_rsp_valid |-> dn_resp.u_host.u_write.u_row_fifo.s_ready)
  else $error("placement row queue overflow");

  assert property (@(posedge clk) disable iff (rst) dn_resp.dup_valid |-> dn_resp.dup_room)
  else $error("duplicate table overflow");

  // host read answers and releases reach one lane a cycle
  assert property (@(posedge clk) disable iff (rst)
                   $onehot0(dn_resp.cache_fill) && $onehot0(dn_resp.cache_drop))
  else $error("two lanes fill or drop receive WQEs in one cycle");

  assert property (@(posedge clk) disable iff (rst)
                   dn_resp.ahead_fill |-> !(|dn_resp.cache_fill))
  else $error("a read-ahead fill and a lane fill in one cycle");

  // ==========================================================================
  // Ordering
  // ==========================================================================
  // a receive completion leaves only after the writes before it are done
  logic [`DN_WRNUM_W-1:0] cpl_margin;
  assign cpl_margin = wr_done - dn_resp.u_release.cpl_number;

  assert property (@(posedge clk) disable iff (rst)
                   m_rcpl_valid && m_rcpl_ready |-> !cpl_margin[`DN_WRNUM_W-1])
  else $error("receive completion ahead of its data writes");

  // a READ or atomic job leaves only after the writes recorded for it are done
  logic [`DN_WRNUM_W-1:0] job_margin;
  assign job_margin = wr_done - dn_resp.u_ring.mark_reg;

  assert property (@(posedge clk) disable iff (rst)
                   dn_resp.u_ring.m_job_valid |-> !job_margin[`DN_WRNUM_W-1])
  else $error("READ or atomic job ahead of its write number");

  // ==========================================================================
  // Lanes
  // ==========================================================================
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // a head packet reaches only an idle lane
    assert property (@(posedge clk) disable iff (rst)
                     dn_resp.packet_valid[lane] |-> dn_resp.g_lane[lane].u_place.step_reg == 0)
    else $error("head packet delivered to a busy lane");

    // a packet is released only after its last piece's beats were taken
    assert property (@(posedge clk) disable iff (rst)
                     dn_resp.release_valid[lane] |->
                     !dn_resp.g_lane[lane].u_place.piece_busy_reg)
    else $error("packet released before its placement writes were issued");

    // a lane that follows another releases nothing before it, and the lane
    // it follows holds a packet of the same slot
    assert property (@(posedge clk) disable iff (rst)
                     dn_resp.release_valid[lane] |-> !dn_resp.behind[lane])
    else $error("packet released ahead of the packet before it in its QP");

    assert property (@(posedge clk) disable iff (rst)
                     dn_resp.u_intake.ahead_valid_reg[lane] &&
                     dn_resp.u_intake.lane_state_reg[3*lane+:3] != 0 |->
                     dn_resp.u_intake.lane_state_reg[3*dn_resp.u_intake.ahead_lane_reg[lane]+:3] == 3 &&
                     dn_resp.u_intake.lane_key_reg[dn_resp.u_intake.ahead_lane_reg[lane]] ==
                     dn_resp.u_intake.lane_key_reg[lane])
    else $error("lane follows a lane that holds no packet of its slot");

    for (genvar other = 0; other < LANES; other++) begin : g_other
      if (other != lane) begin : g_pair
        // one lane at a time looks up a slot's head
        assert property (@(posedge clk) disable iff (rst)
                         dn_resp.u_intake.lane_state_reg[3*lane+:3] inside {1, 2} &&
                         dn_resp.u_intake.lane_state_reg[3*other+:3] inside {1, 2} |->
                         dn_resp.u_intake.lane_key_reg[lane] !=
                         dn_resp.u_intake.lane_key_reg[other])
        else $error("two lanes look up one slot");

        // two lanes holding packets of one slot follow one another
        assert property (@(posedge clk) disable iff (rst)
                         dn_resp.u_intake.lane_state_reg[3*lane+:3] == 3 &&
                         dn_resp.u_intake.lane_state_reg[3*other+:3] == 3 &&
                         dn_resp.u_intake.lane_key_reg[lane] ==
                         dn_resp.u_intake.lane_key_reg[other] |->
                         (dn_resp.u_intake.ahead_valid_reg[lane] &&
                          dn_resp.u_intake.ahead_lane_reg[lane] == other) ||
                         (dn_resp.u_intake.ahead_valid_reg[other] &&
                          dn_resp.u_intake.ahead_lane_reg[other] == lane))
        else $error("two lanes hold one slot's packets out of order");

        // two atomics to the same 8 bytes never run at once
        assert property (@(posedge clk) disable iff (rst)
                         dn_resp.u_atomic.turn[lane] && dn_resp.u_atomic.turn[other] |->
                         dn_resp.u_atomic.address_reg[lane] !=
                         dn_resp.u_atomic.address_reg[other])
        else $error("two atomics to one address in flight together");
      end
    end
  end

  // one lane is always free or holds a request no later than the oldest
  // parked atomic
  assert property (@(posedge clk) disable iff (rst)
                   !(&dn_resp.u_intake.later_reg))
  else $error("every lane holds a request later than the oldest parked atomic");

  // placement write errors and QP error notices are never lost
  assert property (@(posedge clk) disable iff (rst)
                   !dn_resp.u_release.u_fail.lost)
  else $error("a placement write error found its queue full");

  assert property (@(posedge clk) disable iff (rst)
                   $countones(dn_resp.u_release.u_fail.live_reg) ==
                   dn_resp.u_release.u_cpl_fifo.count)
  else $error("completion queue marks out of step with the queue");

  assert property (@(posedge clk) disable iff (rst)
                   dn_resp.u_release.u_fail.write_first |-> dn_resp.u_release.u_fail.write_room)
  else $error("a host write found its packet queue full");

  assert property (@(posedge clk) disable iff (rst)
                   dn_resp.u_release.s_qperr_valid |-> dn_resp.u_release.qperr_room)
  else $error("a QP error notice found the notice queue full");

  assert property (@(posedge clk) disable iff (rst)
                   dn_resp.u_release.s_qperr_valid |-> |dn_resp.u_release.notice_open)
  else $error("a QP error notice found no drop entry");

  // atomic tickets stay within the table and the sign of their age
  assert property (@(posedge clk) disable iff (rst)
                   dn_resp.u_atomic.tickets_out < 128)
  else $error("more than 127 atomic tickets past the head");

  assert property (@(posedge clk) disable iff (rst)
                   dn_resp.u_atomic.head_live |-> dn_resp.u_atomic.window < 1024)
  else $error("1,024 requests committed past the head atomic");

endmodule
