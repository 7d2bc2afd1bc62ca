// ----------------------------------------------------------------------------
// dn_cqe_chk.sv
// Bound assertions of the completion engine
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_cqe_chk (
    input logic                    clk,
    input logic                    rst,
    input logic                    init_done,
    input logic                    s_scpl_valid,
    input logic                    s_scpl_ready,
    input logic [   `DN_CPL_W-1:0] s_scpl_data,
    input logic                    s_rcpl_valid,
    input logic                    s_rcpl_ready,
    input logic [   `DN_CPL_W-1:0] s_rcpl_data,
    input logic                    s_relerr_valid,
    input logic                    s_relerr_ready,
    input logic [   `DN_CPL_W-1:0] s_relerr_data,
    input logic                    s_cmd_valid,
    input logic [   `DN_CMD_W-1:0] s_cmd_data,
    input logic                    cmd_done,
    input logic                    table_done,
    input logic                    reject_done,
    input logic                    qp_cmd_done,
    input logic                    qp_cmd_waits,
    input logic                    m_cqewr_valid,
    input logic                    m_cqewr_ready,
    input logic [`DN_WRBEAT_W-1:0] m_cqewr_data,
    input logic                    m_qpst_valid,
    input logic                    m_qpst_ready,
    input logic [  `DN_QPST_W-1:0] m_qpst_data,
    input logic                    m_cctx_valid,
    input logic                    m_cctx_ready,
    input logic [`DN_CTXREQ_W-1:0] m_cctx_data,
    input logic                    m_vec_valid,
    input logic                    m_vec_ready,
    input logic [   `DN_VEC_W-1:0] m_vec_data,
    input logic                    s_rqflush_valid,
    input logic                    rqflush_room,
    input logic [  `DN_RQFL_W-1:0] s_rqflush_data,
    input logic                    s_dmaerr_valid,
    input logic                    s_dmaerr_ready,
    input logic [`DN_DMAERR_W-1:0] s_dmaerr_data,
    input logic                    fatal,
    input logic                    m_qperr_valid,
    input logic [ `DN_QPERR_W-1:0] m_qperr_data,
    input logic                    work_push,
    input logic                    work_room,
    input logic                    rsp_work_push,
    input logic                    rsp_work_room,
    input logic                    s_rsperr_valid,
    input logic [   `DN_CPL_W-1:0] s_rsperr_data,
    input logic                    rsperr_work_open,
    input logic                    rsperr_known_open,
    input logic                    relerr_open,
    input logic                    error_command_go,
    input logic [             1:0] park_count,
    input logic                    park_push,
    input logic                    park_room,
    input logic                    cq_event_push,
    input logic                    cq_event_room,
    input logic                    message_push,
    input logic                    message_room,
    input logic                    pending_push,
    input logic                    pending_room,
    input logic                    range_finish,
    input logic [   `DN_QPN_W-1:0] range_finish_qpn,
    input logic                    empty_finish,
    input logic [   `DN_QPN_W-1:0] empty_finish_qpn,
    input logic                    qpev_take,
    input logic [   `DN_QPN_W-1:0] qpev_qpn,
    input logic                    out_push,
    input logic                    out_room,
    input logic                    table_write,
    input logic [           151:0] table_entry
);

  // The antecedents name rst as well, because disable iff reads its current
  // value and misses a reset that ends at the sampling edge.

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  scpl_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_scpl_valid && !s_scpl_ready |=> s_scpl_valid && $stable(
      s_scpl_data
  ))
  else $error("dn_cqe: send completion source broke the handshake");

  rcpl_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_rcpl_valid && !s_rcpl_ready |=> s_rcpl_valid && $stable(
      s_rcpl_data
  ))
  else $error("dn_cqe: receive completion source broke the handshake");

  cqewr_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_cqewr_valid && !m_cqewr_ready |=> m_cqewr_valid && $stable(
      m_cqewr_data
  ))
  else $error("dn_cqe: write beat dropped or changed before it was taken");

  qpst_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_qpst_valid && !m_qpst_ready |=> m_qpst_valid && $stable(
      m_qpst_data
  ))
  else $error("dn_cqe: state change dropped or changed before it was taken");

  cctx_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_cctx_valid && !m_cctx_ready |=> m_cctx_valid && $stable(
      m_cctx_data
  ))
  else $error("dn_cqe: context lookup dropped or changed before it was taken");

  vec_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_vec_valid && !m_vec_ready |=> m_vec_valid && $stable(
      m_vec_data
  ))
  else $error("dn_cqe: vector lookup dropped or changed before it was taken");

  // a send completion names a WQE operation unless it reports an unknown one,
  // and a reliability error is never a success or a flush
  scpl_send_op :
  assert property (@(posedge clk) disable iff (rst)
      s_scpl_valid |-> s_scpl_data[`DN_CPL_OPCODE] <= 8'd6 ||
      s_scpl_data[`DN_CPL_STATUS] == `DN_CQS_LOC_QP_OP_ERR)
  else $error("dn_cqe: send completion with opcode %0h", s_scpl_data[`DN_CPL_OPCODE]);

  relerr_status :
  assert property (@(posedge clk) disable iff (rst)
      s_relerr_valid |-> s_relerr_data[`DN_CPL_STATUS] != `DN_CQS_SUCCESS &&
      s_relerr_data[`DN_CPL_STATUS] != `DN_CQS_WR_FLUSH_ERR)
  else $error("dn_cqe: reliability error with status %0d", s_relerr_data[`DN_CPL_STATUS]);

  // Send completions of a QP, errors included, move forward in post order
  // and never name one WQE twice. QP_CREATE starts the indices again.
  logic [15:0] send_last[int];
  logic        send_order_ok;
  logic [15:0] send_index;
  int          send_qpn;
  wire         send_take = (s_scpl_valid && s_scpl_ready) || (s_relerr_valid && s_relerr_ready);

  always @* begin
    send_qpn      = (s_scpl_valid && s_scpl_ready) ? int'(s_scpl_data[`DN_CPL_QPN]) :
        int'(s_relerr_data[`DN_CPL_QPN]);
    send_index    = (s_scpl_valid && s_scpl_ready) ? s_scpl_data[`DN_CPL_INDEX] :
        s_relerr_data[`DN_CPL_INDEX];
    send_order_ok = !send_last.exists(send_qpn) ||
        (16'(send_index - send_last[send_qpn]) != 16'd0 &&
         16'(send_index - send_last[send_qpn]) < 16'h8000);
  end

  always @(posedge clk) begin
    if (rst) begin
      send_last.delete();
    end else begin
      if (s_cmd_valid && s_cmd_data[`DN_CMD_OP] == `DN_CMD_QP_CREATE) begin
        send_last.delete(int'(s_cmd_data[`DN_CMD_ARG0]));
      end
      // a responder error with no receive WQE and a reliability error share
      // the stream, so only send opcodes are followed
      if (send_take && (s_scpl_valid && s_scpl_ready || s_relerr_data[`DN_CPL_OPCODE] <= 8'd6)) begin
        send_last[send_qpn] = send_index;
      end
    end
  end

  send_completion_order :
  assert property (@(posedge clk) disable iff (rst)
      s_scpl_valid && s_scpl_ready |-> send_order_ok)
  else $error("dn_cqe: send completion of QP %0d index %0d repeats or goes back from %0d",
              send_qpn, send_index, send_last[send_qpn]);

  beat_aligned :
  assert property (@(posedge clk) disable iff (rst)
      m_cqewr_valid |-> m_cqewr_data[`DN_WRBEAT_ADDR] % 128 == 0 &&
      m_cqewr_data[`DN_WRBEAT_BEATS] == 3'd1 && m_cqewr_data[`DN_WRBEAT_LAST])
  else $error("dn_cqe: write beat not one aligned beat");

  // ==========================================================================
  // Command answers
  // ==========================================================================
  // Every command for this unit is answered exactly once, after its
  // broadcast and before the next one. A QP command that waits for the error
  // pipeline therefore holds the command register busy.
  wire cmd_for_unit = s_cmd_valid && (s_cmd_data[`DN_CMD_OP] == `DN_CMD_QP_CREATE ||
      s_cmd_data[`DN_CMD_OP] == `DN_CMD_QP_MODIFY || s_cmd_data[`DN_CMD_OP] == `DN_CMD_CQ_CREATE ||
      s_cmd_data[`DN_CMD_OP] == `DN_CMD_CQ_DESTROY);
  logic cmd_open;

  always @(posedge clk) begin
    if (rst) cmd_open <= 1'b0;
    else if (cmd_for_unit) cmd_open <= 1'b1;
    else if (cmd_done) cmd_open <= 1'b0;
  end

  cmd_answer_asked :
  assert property (@(posedge clk) disable iff (rst) cmd_done |-> cmd_open)
  else $error("dn_cqe: command answered twice or unasked");

  cmd_answer_before_next :
  assert property (@(posedge clk) disable iff (rst) cmd_for_unit |-> !cmd_open)
  else $error("dn_cqe: command %0d arrived before the last one was answered",
              s_cmd_data[`DN_CMD_OP]);

  cmd_answer_single :
  assert property (@(posedge clk) disable iff (rst) $onehot0({table_done, reject_done, qp_cmd_done}))
  else $error("dn_cqe: two command answers in one cycle");

  qp_cmd_kept :
  assert property (@(posedge clk) disable iff (rst) s_cmd_valid |-> !qp_cmd_waits)
  else $error("dn_cqe: command arrived while a QP command still waits for the error pipeline");

  // ==========================================================================
  // Error and flush queues
  // ==========================================================================
  rqflush_held_until_taken :
  assert property (@(posedge clk) disable iff (rst)
      s_rqflush_valid && !rqflush_room |=> s_rqflush_valid && $stable(s_rqflush_data))
  else $error("dn_cqe: receive flush range dropped before its queue took it");

  dmaerr_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_dmaerr_valid && !s_dmaerr_ready |=> s_dmaerr_valid && $stable(
      s_dmaerr_data
  ))
  else $error("dn_cqe: error notice source broke the handshake");

  // a notice is never held once the engine is initialized, so taking one
  // cannot wait on host memory
  dmaerr_taken :
  assert property (@(posedge clk) disable iff (rst) s_dmaerr_valid && init_done |-> s_dmaerr_ready)
  else $error("dn_cqe: error notice held");

  fatal_on_notice :
  assert property (@(posedge clk) disable iff (rst)
      s_dmaerr_valid && s_dmaerr_data[`DN_DMAERR_OWNER] == `DN_DMAO_FATAL |=> fatal)
  else $error("dn_cqe: fatal error notice did not set FATAL");

  fatal_kept :
  assert property (@(posedge clk) disable iff (rst) !rst && fatal |=> fatal)
  else $error("dn_cqe: FATAL cleared without reset");

  // qperr receivers queue on the promise of one notice in any 16 cycles
  int unsigned qperr_quiet;

  always @(posedge clk) begin
    if (rst) qperr_quiet <= 16;
    else if (m_qperr_valid) qperr_quiet <= 1;
    else if (qperr_quiet < 16) qperr_quiet <= qperr_quiet + 1;
  end

  qperr_spaced :
  assert property (@(posedge clk) disable iff (rst) m_qperr_valid |-> qperr_quiet >= 16)
  else $error("dn_cqe: two QP error notices less than 16 cycles apart");

  out_room_held :
  assert property (@(posedge clk) disable iff (rst) out_push |-> out_room)
  else $error("dn_cqe: CQE lost, write queue full");

  // queues without back-pressure, sized or guarded by their callers
  work_room_held :
  assert property (@(posedge clk) disable iff (rst) work_push |-> work_room)
  else $error("dn_cqe: QP error lost, error work queue full");

  rsp_work_room_held :
  assert property (@(posedge clk) disable iff (rst) rsp_work_push |-> rsp_work_room)
  else $error("dn_cqe: QP error lost, responder work queue full");

  // The responder holds a drop or failure entry for each QP whose error it
  // has sent and whose notice has not come back, which bounds its work
  // queue, and answers are merged by QP. A responder error that waits for
  // room could hold the notices that free the error entries.
  rsperr_never_held :
  assert property (@(posedge clk) disable iff (rst)
      s_rsperr_valid && init_done |-> rsperr_work_open &&
      (s_rsperr_data[`DN_CPL_OPCODE] != 8'd0 || rsperr_known_open))
  else $error("dn_cqe: responder error of QP %0d held for room in the error queues",
              s_rsperr_data[`DN_CPL_QPN]);

  // A parked reliability error keeps its status in a RAM of four bits a QP
  // and its QP in the pending bitmap, so parking never runs out of room. The
  // park queue in front of the bitmap waits only for host memory error
  // notices, and the intake keeps room in it for each error in flight. A
  // reliability error that waited for the error entries would hold the
  // hold queue, and in time the notices, that free them.
  park_room_held :
  assert property (@(posedge clk) disable iff (rst) park_push |-> park_room)
  else $error("dn_cqe: reliability error lost, park queue full");

  relerr_never_held :
  assert property (@(posedge clk) disable iff (rst)
      s_relerr_valid && init_done && park_count == 2'd0 && !error_command_go |-> relerr_open)
  else $error("dn_cqe: reliability error of QP %0d held for room in the error queues",
              s_relerr_data[`DN_CPL_QPN]);

  relerr_status_parks :
  assert property (@(posedge clk) disable iff (rst)
      s_relerr_valid |-> s_relerr_data[`DN_CPL_STATUS] < 8'd16)
  else $error("dn_cqe: reliability error status %0d does not fit the owed RAM",
              s_relerr_data[`DN_CPL_STATUS]);

  cq_event_room_held :
  assert property (@(posedge clk) disable iff (rst) cq_event_push |-> cq_event_room)
  else $error("dn_cqe: CQ error event lost, event queue full");

  message_room_held :
  assert property (@(posedge clk) disable iff (rst) message_push |-> message_room)
  else $error("dn_cqe: interrupt message lost, message queue full");

  pending_room_held :
  assert property (@(posedge clk) disable iff (rst) pending_push |-> pending_room)
  else $error("dn_cqe: interrupt lost, pending queue full");

  // A QP error event enters the intake only after the receive flush range
  // that answers the QP's notice has left as flush CQEs
  bit flush_awaited[int];

  always @(posedge clk) begin
    if (rst) begin
      flush_awaited.delete();
    end else begin
      if (range_finish) flush_awaited.delete(int'(range_finish_qpn));
      if (empty_finish) flush_awaited.delete(int'(empty_finish_qpn));
      if (m_qperr_valid) flush_awaited[int'(m_qperr_data[`DN_QPERR_QPN])] = 1'b1;
    end
  end

  event_after_flush :
  assert property (@(posedge clk) disable iff (rst)
      qpev_take |-> !flush_awaited.exists(int'(qpev_qpn)))
  else $error("dn_cqe: QP error event of QP %0d ahead of its receive flush", qpev_qpn);

  // ==========================================================================
  // CQ index invariant: a valid CQ never holds more CQEs than its ring
  // ==========================================================================
  wire [15:0] entry_pi = table_entry[111:96];
  wire [15:0] entry_ci = table_entry[127:112];
  wire [ 3:0] entry_log = table_entry[7:4];

  cq_within_ring :
  assert property (@(posedge clk) disable iff (rst)
      table_write && table_entry[0] |-> 17'(16'(entry_pi - entry_ci)) <= (17'd1 << entry_log))
  else $error("dn_cqe: CQ producer index more than a ring ahead of its consumer index");

  quiet_after_reset :
  assert property (@(posedge clk)
      rst |=> !m_cqewr_valid && !m_qpst_valid && !m_cctx_valid && !m_vec_valid)
  else $error("dn_cqe: output valid after reset");

endmodule

bind dn_cqe dn_cqe_chk dn_cqe_chk_inst (
    .clk            (clk),
    .rst            (rst),
    .init_done      (init_done),
    .s_scpl_valid   (s_scpl_valid),
    .s_scpl_ready   (s_scpl_ready),
    .s_scpl_data    (s_scpl_data),
    .s_rcpl_valid   (s_rcpl_valid),
    .s_rcpl_ready   (s_rcpl_ready),
    .s_rcpl_data    (s_rcpl_data),
    .s_relerr_valid (s_relerr_valid),
    .s_relerr_ready (s_relerr_ready),
    .s_relerr_data  (s_relerr_data),
    .s_cmd_valid    (s_cmd_valid),
    .s_cmd_data     (s_cmd_data),
    .cmd_done       (cmd_done),
    .table_done     (table_done),
    .reject_done    (reject_reg),
    .qp_cmd_done    (qp_cmd_done),
    .qp_cmd_waits   (u_error.cmd_pending_reg),
    .m_cqewr_valid  (m_cqewr_valid),
    .m_cqewr_ready  (m_cqewr_ready),
    .m_cqewr_data   (m_cqewr_data),
    .m_qpst_valid   (m_qpst_valid),
    .m_qpst_ready   (m_qpst_ready),
    .m_qpst_data    (m_qpst_data),
    .m_cctx_valid   (m_cctx_valid),
    .m_cctx_ready   (m_cctx_ready),
    .m_cctx_data    (m_cctx_data),
    .m_vec_valid    (m_vec_valid),
    .m_vec_ready    (m_vec_ready),
    .m_vec_data     (m_vec_data),
    .s_rqflush_valid(s_rqflush_valid),
    .rqflush_room   (u_error.u_rqflush_queue.s_ready),
    .s_rqflush_data (s_rqflush_data),
    .s_dmaerr_valid (s_dmaerr_valid),
    .s_dmaerr_ready (s_dmaerr_ready),
    .s_dmaerr_data  (s_dmaerr_data),
    .fatal          (fatal),
    .m_qperr_valid  (m_qperr_valid),
    .m_qperr_data   (m_qperr_data),
    .work_push      (u_error.u_work.s_valid),
    .work_room      (u_error.u_work.s_ready),
    .rsp_work_push  (u_error.u_rsp_work.s_valid),
    .rsp_work_room  (u_error.u_rsp_work.s_ready),
    .s_rsperr_valid (s_rsperr_valid),
    .s_rsperr_data  (s_rsperr_data),
    .rsperr_work_open(u_error.rsp_room),
    .rsperr_known_open(u_error.known_room),
    .relerr_open    (u_error.relerr_open),
    .error_command_go(u_error.e_cmd_go),
    .park_count     (u_error.park_count),
    .park_push      (u_error.u_park.s_valid),
    .park_room      (u_error.u_park.s_ready),
    .cq_event_push  (u_error.u_event.u_cq_events.s_valid),
    .cq_event_room  (u_error.u_event.u_cq_events.s_ready),
    .message_push   (u_write.u_messages.s_valid),
    .message_room   (u_write.u_messages.s_ready),
    .pending_push   (u_write.u_pending.s_valid),
    .pending_room   (u_write.u_pending.s_ready),
    .range_finish   (u_error.range_finish),
    .range_finish_qpn(u_error.range_finish_qpn),
    .empty_finish   (u_error.empty_finish),
    .empty_finish_qpn(u_error.empty_finish_qpn),
    .qpev_take      (u_error.m_qpev_valid && u_error.m_qpev_ready),
    .qpev_qpn       (u_error.m_qpev_data[`DN_CPL_QPN]),
    .out_push       (u_table.m_out_valid),
    .out_room       (u_out.s_ready),
    .table_write    (u_table.q2_write_reg),
    .table_entry    (u_table.q2_entry_reg)
);
