// ----------------------------------------------------------------------------
// dn_resp_release.v
// Release of placed packets, completions and errors
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_release #(
    parameter LANES  = 4,
    parameter LANE_W = 2,
    parameter DROPS  = 8
) (
    input wire                   clk,
    input wire                   rst,
    input wire [`DN_WRNUM_W-1:0] wr_issued,
    input wire [`DN_WRNUM_W-1:0] wr_done,

    // host writes by first beat, and their responses
    input  wire                    write_first,
    output wire                    write_room,
    input  wire [   `DN_PSN_W-1:0] write_psn,
    input  wire [ `DN_CSLOT_W-1:0] write_cslot,
    input  wire                    write_rwqe_valid,
    input  wire [   `DN_IDX_W-1:0] write_rwqe_index,
    input  wire                    s_wrrsp_valid,
    input  wire [`DN_WRDONE_W-1:0] s_wrrsp_data,

    // finished packets of the lanes
    input  wire [            LANES-1:0] s_release_valid,
    output wire [            LANES-1:0] s_release_ready,
    // fields of the packet record are used as each outcome needs them
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [LANES*`DN_RXPKT_W-1:0] s_release_packet,
    input  wire [            LANES-1:0] s_release_event_only,
    input  wire [            LANES-1:0] s_release_event_valid,
    input  wire [LANES*`DN_RSPEV_W-1:0] s_release_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            LANES-1:0] s_release_dropped,
    input  wire [          3*LANES-1:0] s_release_error,
    input  wire [  LANES*`DN_CQN_W-1:0] s_release_cqn,
    input  wire [ LANES*`DN_SRQN_W-1:0] s_release_srqn,
    input  wire [          3*LANES-1:0] s_release_pmtu,
    input  wire [            LANES-1:0] s_release_job_valid,
    input  wire [ LANES*`DN_RJOB_W-1:0] s_release_job,

    // packet taken from its lane
    output wire              pop_valid,
    output wire [LANE_W-1:0] pop_lane,

    // flush CQE of an SRQ WQE cut by its QP's error, and a cut on its way
    input  wire                 s_cut_valid,
    output wire                 s_cut_ready,
    input  wire [`DN_CPL_W-1:0] s_cut_data,
    input  wire [`DN_PSN_W-1:0] s_cut_first,
    input  wire [`DN_PSN_W-1:0] s_cut_span,
    input  wire                 cut_arrive_valid,
    input  wire [`DN_QPN_W-1:0] cut_arrive_qpn,

    // QPs whose work is dropped, and whether their slots still hold work
    output wire [            DROPS-1:0] drop_valid,
    output wire [  DROPS*`DN_QPN_W-1:0] drop_qpn,
    output wire [DROPS*`DN_CSLOT_W-1:0] drop_cslot,
    input  wire [            DROPS-1:0] drop_active,
    input  wire                         s_qperr_valid,
    // the connection fields are for the commit stage's cuts
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `DN_QPERR_W-1:0] s_qperr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                         qperr_room,
    input  wire                         qp_clear_valid,
    input  wire [        `DN_QPN_W-1:0] qp_clear_qpn,
    input  wire                         s_known_valid,
    input  wire [        `DN_QPN_W-1:0] s_known_qpn,

    // QP error drops to the response state, and the receive completions
    // that each drop leaves without an acknowledgement
    input  wire                         drop_run,
    output wire                         m_drop_valid,
    output wire [        `DN_QPN_W-1:0] m_drop_qpn,
    output wire                         m_drop_queued_valid,
    output wire [        `DN_PSN_W-1:0] m_drop_queued_psn,
    input  wire                         s_unacked_valid,
    input  wire [        `DN_QPN_W-1:0] s_unacked_qpn,
    input  wire                         s_unacked_flush,
    input  wire [        `DN_PSN_W-1:0] s_unacked_psn,

    // READs refused by their key at response staging
    input  wire                         s_refuse_valid,
    output wire                         s_refuse_ready,
    input  wire [        `DN_QPN_W-1:0] s_refuse_qpn,

    // packet cells and pin
    output reg                    rxdone_valid,
    output reg [`DN_RXDONE_W-1:0] rxdone_data,
    output reg                    punpin_valid,
    output reg [ `DN_UNPIN_W-1:0] punpin_data,

    // completions and errors
    output wire                 m_rcpl_valid,
    input  wire                 m_rcpl_ready,
    output wire [`DN_CPL_W-1:0] m_rcpl_data,
    output wire                 m_rsperr_valid,
    input  wire                 m_rsperr_ready,
    output wire [`DN_CPL_W-1:0] m_rsperr_data,

    // receive WQEs with a CQE and QP errors, in order, to the doorbell manager
    output wire                    m_rqnote_valid,
    input  wire                    m_rqnote_ready,
    output wire [`DN_RQNOTE_W-1:0] m_rqnote_data,

    // response state updates
    output wire                     m_update_valid,
    input  wire                     m_update_ready,
    output wire [    `DN_QPN_W-1:0] m_update_qpn,
    output wire [  `DN_CSLOT_W-1:0] m_update_cslot,
    output wire                     m_update_ack_valid,
    output wire [              7:0] m_update_ack_syndrome,
    output wire [    `DN_PSN_W-1:0] m_update_ack_psn,
    output wire [    `DN_MSN_W-1:0] m_update_ack_msn,
    output wire                     m_update_ack_msn_valid,
    output wire                     m_update_ring_valid,
    output wire [`DN_RRE_IDX_W-1:0] m_update_ring_index,
    output wire                     m_update_job_valid,
    output wire [   `DN_RJOB_W-1:0] m_update_job,
    output wire                     m_update_dup,
    output wire [  `DN_WRNUM_W-1:0] m_update_mark,
    output wire                     m_update_receive
);

  // ==========================================================================
  // Sizes and error kinds
  // ==========================================================================
  localparam SEQ_W = `DN_WRNUM_W;
  localparam CPL_DEPTH = 16;
  localparam CPL_SLOT_W = 4;
  localparam ERROR_DEPTH = 4;
  localparam UPDATE_DEPTH = 4;
  localparam DRAIN_W = 6;
  localparam COUNT_W = 6;
  localparam NOTE_DEPTH = 4;
  localparam NOTE_W = 3;

  localparam ERROR_NONE = 3'd0;
  localparam ERROR_LENGTH = 3'd1;
  localparam ERROR_ACCESS = 3'd2;
  localparam ERROR_HOST = 3'd3;
  localparam ERROR_INVALID = 3'd4;

  localparam UPDATE_W = `DN_QPN_W + `DN_CSLOT_W + 1 + 8 + `DN_PSN_W + `DN_MSN_W + 1 + 1 +
                        `DN_RRE_IDX_W + 1 + `DN_RJOB_W + 1 + SEQ_W + 1;
  localparam TAG_W = 5;

  // ==========================================================================
  // Stage 0: one lane's release a cycle
  // ==========================================================================
  wire [ LANES-1:0] grant;
  wire [LANE_W-1:0] lane;
  wire              any;
  wire              room;
  wire              error_blocked;

  dn_rr_arb #(
      .N(LANES)
  ) u_release_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (s_release_valid),
      .advance    (room | error_blocked),
      .grant      (grant),
      .grant_index(lane),
      .grant_valid(any)
  );

  wire [`DN_RXPKT_W-1:0] packet = s_release_packet[lane*`DN_RXPKT_W+:`DN_RXPKT_W];
  wire [`DN_RSPEV_W-1:0] event_data = s_release_event[lane*`DN_RSPEV_W+:`DN_RSPEV_W];
  wire event_only = s_release_event_only[lane];
  // a request the commit stage found invalid is refused here
  wire invalid = packet[`DN_RXPKT_CLASS] == `DN_RXC_INVALID;
  wire [2:0] error = invalid ? ERROR_INVALID : s_release_error[3*lane+:3];
  wire take = any & room;

  assign s_release_ready = take ? grant : {LANES{1'b0}};
  assign pop_valid = take;
  assign pop_lane = lane;

  reg                   r1_valid_reg;
  // the outcome reads the fields it needs of the packet and its event
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_RXPKT_W-1:0] r1_packet_reg;
  reg [`DN_RSPEV_W-1:0] r1_event_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                   r1_event_only_reg;
  reg                   r1_event_valid_reg;
  reg                   r1_dropped_reg;
  reg [            2:0] r1_error_reg;
  reg [  `DN_CQN_W-1:0] r1_cqn_reg;
  reg [ `DN_SRQN_W-1:0] r1_srqn_reg;
  reg [            2:0] r1_pmtu_reg;
  reg                   r1_job_valid_reg;
  reg [ `DN_RJOB_W-1:0] r1_job_reg;

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
      rxdone_valid <= 1'b0;
      punpin_valid <= 1'b0;
    end else begin
      r1_valid_reg <= take;
      rxdone_valid <= take & ~event_only;
      punpin_valid <= take & ~event_only;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      r1_packet_reg      <= packet;
      r1_event_only_reg  <= event_only;
      r1_event_valid_reg <= s_release_event_valid[lane];
      r1_event_reg       <= event_data;
      r1_dropped_reg     <= s_release_dropped[lane];
      r1_error_reg       <= error;
      r1_cqn_reg         <= s_release_cqn[lane*`DN_CQN_W+:`DN_CQN_W];
      r1_srqn_reg        <= s_release_srqn[lane*`DN_SRQN_W+:`DN_SRQN_W];
      r1_pmtu_reg        <= s_release_pmtu[3*lane+:3];
      r1_job_valid_reg   <= s_release_job_valid[lane];
      r1_job_reg         <= s_release_job[lane*`DN_RJOB_W+:`DN_RJOB_W];
    end
    rxdone_data <= packet[`DN_RXPKT_PID];
    punpin_data <= {`DN_PIN_SHORT, packet[`DN_RXPKT_CSLOT]};
  end

  // ==========================================================================
  // Stage 1: outcome of the packet
  // ==========================================================================
  wire [7:0] op = r1_packet_reg[`DN_RXPKT_OPCODE];
  wire op_send = (op <= `DN_OP_SEND_ONLY_IMM);
  wire op_send_imm = (op == `DN_OP_SEND_LAST_IMM) | (op == `DN_OP_SEND_ONLY_IMM);
  wire op_write_imm = (op == `DN_OP_WRITE_LAST_IMM) | (op == `DN_OP_WRITE_ONLY_IMM);
  wire op_job = (op == `DN_OP_READ_REQ) | (op == `DN_OP_CMP_SWAP) | (op == `DN_OP_FETCH_ADD);
  wire is_new = (r1_packet_reg[`DN_RXPKT_CLASS] == `DN_RXC_NEW);
  wire takes_rwqe = (op_send | op_write_imm) & is_new;
  wire [12:0] payload = r1_packet_reg[`DN_RXPKT_PAYLOAD_LEN];
  wire [`DN_QPN_W-1:0] qpn = r1_event_only_reg ? r1_event_reg[`DN_RSPEV_QPN]
                                               : r1_packet_reg[`DN_RXPKT_QPN];
  wire [`DN_CSLOT_W-1:0] cslot = r1_event_only_reg ? r1_event_reg[`DN_RSPEV_CSLOT]
                                                   : r1_packet_reg[`DN_RXPKT_CSLOT];

  // QPs whose work is dropped
  reg [DROPS-1:0] err_valid_reg;
  reg [DROPS-1:0] err_local_reg;
  reg [`DN_QPN_W-1:0] err_qpn_reg[0:DROPS-1];
  reg [`DN_CSLOT_W-1:0] err_cslot_reg[0:DROPS-1];
  reg [DRAIN_W-1:0] err_drain_reg[0:DROPS-1];
  reg [COUNT_W-1:0] err_tail_reg[0:DROPS-1];
  reg [DROPS-1:0] err_srq_reg;
  reg [`DN_IDX_W-1:0] err_srq_index_reg[0:DROPS-1];
  reg [DROPS-1:0] err_tail_left;
  reg [DROPS-1:0] err_passed_reg;
  reg [DROPS-1:0] err_fail_valid_reg;
  reg [`DN_PSN_W-1:0] err_fail_psn_reg[0:DROPS-1];
  reg [DROPS-1:0] err_wait_reg;
  reg [DROPS-1:0] err_unacked_reg;
  reg [`DN_PSN_W-1:0] err_unacked_psn_reg[0:DROPS-1];
  reg [DROPS-1:0] err_verdict_hit;
  wire [COUNT_W-1:0] cpl_pushed;
  wire [COUNT_W-1:0] cpl_popped;
  reg [DROPS-1:0] err_hit;
  reg [DROPS-1:0] err_notice_hit;
  reg [DROPS-1:0] err_new_hit;
  reg [DROPS-1:0] err_head_hit;
  reg [DROPS-1:0] err_record_hit;
  reg [DROPS-1:0] err_cut_hit;
  reg [DROPS-1:0] err_arrive_hit;
  wire [`DN_QPN_W-1:0] fail_alloc_qpn;
  wire [`DN_QPN_W-1:0] cpl_qpn;
  wire record_valid;
  wire [`DN_QPN_W-1:0] record_qpn;
  wire [`DN_PSN_W-1:0] record_psn;
  wire release_psn_valid;
  wire [`DN_PSN_W-1:0] release_psn;
  wire notice_psn_valid;
  wire [`DN_PSN_W-1:0] notice_psn;
  wire notice_rwqe_valid;
  wire [`DN_IDX_W-1:0] notice_rwqe_index;
  wire [`DN_QPN_W-1:0] cut_qpn = s_cut_data[`DN_CPL_QPN];
  reg [DROPS-1:0] err_free_first;
  reg err_free_found;
  reg [DROPS-1:0] err_free_second;
  reg err_second_found;
  integer slot;

  wire [`DN_QPN_W-1:0] notice_qpn = s_qperr_data[`DN_QPERR_QPN];

  always @* begin
    err_free_first   = {DROPS{1'b0}};
    err_free_found   = 1'b0;
    err_free_second  = {DROPS{1'b0}};
    err_second_found = 1'b0;
    for (slot = 0; slot < DROPS; slot = slot + 1) begin
      err_hit[slot] = err_valid_reg[slot] & (err_qpn_reg[slot] == qpn);
      err_notice_hit[slot] = err_valid_reg[slot] & (err_qpn_reg[slot] == notice_qpn);
      err_new_hit[slot] = err_valid_reg[slot] & (err_qpn_reg[slot] == fail_alloc_qpn);
      err_head_hit[slot] = err_valid_reg[slot] & (err_qpn_reg[slot] == cpl_qpn);
      err_record_hit[slot] = err_valid_reg[slot] & (err_qpn_reg[slot] == record_qpn);
      err_cut_hit[slot] = err_valid_reg[slot] & (err_qpn_reg[slot] == cut_qpn);
      err_arrive_hit[slot] = err_valid_reg[slot] & (err_qpn_reg[slot] == cut_arrive_qpn);
      err_verdict_hit[slot] = err_valid_reg[slot] & (err_qpn_reg[slot] == s_unacked_qpn);
      err_tail_left[slot] = ~err_passed_reg[slot] & (err_tail_reg[slot] != cpl_popped);
      if (!err_valid_reg[slot] && err_free_found && !err_second_found) begin
        err_free_second[slot] = 1'b1;
        err_second_found      = 1'b1;
      end
      if (!err_valid_reg[slot] && !err_free_found) begin
        err_free_first[slot] = 1'b1;
        err_free_found       = 1'b1;
      end
    end
  end

  wire release_failed;
  wire dropped = r1_dropped_reg | (|err_hit) | release_failed;
  wire request_srq = r1_packet_reg[`DN_RXPKT_SRQ];
  wire [`DN_IDX_W-1:0] rwqe_index = r1_packet_reg[`DN_RXPKT_RQ_INDEX];
  wire message_last = r1_packet_reg[`DN_RXPKT_MSG_LAST];
  wire local_error = r1_valid_reg & ~r1_event_only_reg & ~dropped & (r1_error_reg != ERROR_NONE);
  wire completes = r1_valid_reg & ~r1_event_only_reg & ~dropped & (r1_error_reg == ERROR_NONE) &
                   is_new & message_last & takes_rwqe;

  // An SRQ WQE has left its queue for good once a request took it, so a
  // dropped last packet completes its WQE as flushed on the QP. The doorbell
  // manager's flush covers RQ WQEs only. A WQE that the QP's own error
  // already completed is left alone.
  reg [DROPS-1:0] srq_done_hit;

  always @* begin
    for (slot = 0; slot < DROPS; slot = slot + 1) begin
      srq_done_hit[slot] = err_hit[slot] & err_srq_reg[slot] &
                           (err_srq_index_reg[slot] == rwqe_index);
    end
  end

  wire srq_flush = r1_valid_reg & ~r1_event_only_reg & dropped & is_new & message_last &
                   takes_rwqe & request_srq & ~(|srq_done_hit);

  // The same holds for the WQE of a message that its QP's error cut before
  // the last packet. Its flush CQE waits until every packet of the QP
  // committed before the cut has been released, so that the CQEs of the
  // QP's earlier messages go first, and then enters while stage 1 is empty.
  wire [`DN_IDX_W-1:0] cut_index = s_cut_data[`DN_CPL_INDEX];
  reg [DROPS-1:0] cut_done_hit;

  always @* begin
    for (slot = 0; slot < DROPS; slot = slot + 1) begin
      cut_done_hit[slot] = err_cut_hit[slot] & err_srq_reg[slot] &
                           (err_srq_index_reg[slot] == cut_index);
    end
  end

  wire fail_push;
  wire [4:0] cpl_count;

  reg cut_waits;

  always @* begin
    cut_waits = 1'b0;
    for (slot = 0; slot < DROPS; slot = slot + 1) begin
      if (err_cut_hit[slot] &&
          (drop_active[slot] || err_drain_reg[slot] != {DRAIN_W{1'b0}})) begin
        cut_waits = 1'b1;
      end
    end
  end

  wire cut_clear = s_cut_valid & ~cut_waits;

  // an entry is kept while a cut of its QP is on its way
  wire [DROPS-1:0] cut_keep = (s_cut_valid ? err_cut_hit : {DROPS{1'b0}}) |
                              (cut_arrive_valid ? err_arrive_hit : {DROPS{1'b0}});

  assign s_cut_ready = ~cut_waits & ~r1_valid_reg & ~fail_push & (cpl_count < CPL_DEPTH);
  wire cut_push = s_cut_valid & s_cut_ready & ~(|cut_done_hit);

  // a failed placement write of the message itself gives status 6
  wire flush_failed;
  wire cut_failed;
  reg [`DN_CPL_W-1:0] cut_cpl;

  always @* begin
    cut_cpl                 = s_cut_data;
    cut_cpl[`DN_CPL_STATUS] = cut_failed ? `DN_CQS_LOC_ACCESS_ERR : `DN_CQS_WR_FLUSH_ERR;
  end

  // A notice that meets a new error opens the second free entry, or joins
  // the error's entry when both name one QP, so no notice is lost.
  wire [DROPS-1:0] local_open = local_error ? err_free_first : {DROPS{1'b0}};
  wire notice_same = s_qperr_valid & local_error & (qpn == notice_qpn);
  wire notice_enter = s_qperr_valid & ~(|err_notice_hit) & ~notice_same &
                      (local_error ? err_second_found : err_free_found);
  wire [DROPS-1:0] notice_new = ~notice_enter ? {DROPS{1'b0}} :
                                local_error ? err_free_second : err_free_first;
  wire [DROPS-1:0] notice_open = ~s_qperr_valid ? {DROPS{1'b0}} :
                                 err_notice_hit | notice_new | (notice_same ? local_open :
                                                                {DROPS{1'b0}});

  // An entry stays while its QP's slot still holds parked work, and after
  // the QP error notice for as long as the commit stage may still be sending
  // packets of the QP that were committed before the error, until every
  // completion queued before the notice has left the completion queue, while
  // a cut WQE is on its way here, and until the response state's verdict on
  // the notice. Completions queued after the notice can move the pop count
  // past the entry's tail while it drains, so the tail is marked passed once
  // the count reaches it.
  always @(posedge clk) begin
    if (rst) begin
      err_valid_reg  <= {DROPS{1'b0}};
      err_local_reg  <= {DROPS{1'b0}};
      err_passed_reg <= {DROPS{1'b0}};
      err_wait_reg   <= {DROPS{1'b0}};
    end else begin
      for (slot = 0; slot < DROPS; slot = slot + 1) begin
        if (err_tail_reg[slot] == cpl_popped) begin
          err_passed_reg[slot] <= 1'b1;
        end
        if (notice_open[slot] | local_open[slot]) begin
          err_passed_reg[slot] <= 1'b0;
        end
        if (err_valid_reg[slot] && !err_local_reg[slot] && !drop_active[slot] &&
            err_drain_reg[slot] == {DRAIN_W{1'b0}} && !err_tail_left[slot] && !cut_keep[slot] &&
            !err_wait_reg[slot]) begin
          err_valid_reg[slot] <= 1'b0;
        end
        if (s_unacked_valid && err_verdict_hit[slot]) begin
          err_wait_reg[slot] <= 1'b0;
        end
        if (notice_open[slot]) begin
          err_wait_reg[slot] <= 1'b1;
        end
        if (local_open[slot] | notice_new[slot]) begin
          err_valid_reg[slot] <= 1'b1;
        end
        err_local_reg[slot] <= (err_local_reg[slot] | local_open[slot]) & ~notice_open[slot];
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < DROPS; slot = slot + 1) begin
      if (notice_open[slot]) begin
        err_drain_reg[slot] <= {DRAIN_W{1'b1}};
        err_tail_reg[slot]  <= cpl_pushed;
      end else if (err_drain_reg[slot] != {DRAIN_W{1'b0}}) begin
        err_drain_reg[slot] <= err_drain_reg[slot] - 1'b1;
      end
      if (local_open[slot]) begin
        err_qpn_reg[slot]       <= qpn;
        err_cslot_reg[slot]     <= cslot;
        err_tail_reg[slot]      <= cpl_pushed;
        err_srq_reg[slot]       <= takes_rwqe & request_srq & ~message_last;
        err_srq_index_reg[slot] <= rwqe_index;
      end else if (notice_new[slot]) begin
        err_qpn_reg[slot]   <= notice_qpn;
        err_cslot_reg[slot] <= s_qperr_data[`DN_QPERR_CSLOT];
        err_srq_reg[slot]   <= 1'b0;
      end
    end
  end

  // Each entry keeps the PSN of its QP's latest failed placement write, taken
  // from the failure entry at the notice or from a later failure.
  always @(posedge clk) begin
    for (slot = 0; slot < DROPS; slot = slot + 1) begin
      if (local_open[slot] | notice_new[slot]) begin
        err_fail_valid_reg[slot] <= notice_open[slot] & notice_psn_valid;
        err_fail_psn_reg[slot]   <= notice_psn;
      end else if (notice_open[slot] & notice_psn_valid) begin
        err_fail_valid_reg[slot] <= 1'b1;
        err_fail_psn_reg[slot]   <= notice_psn;
      end
      if (record_valid & err_record_hit[slot]) begin
        err_fail_valid_reg[slot] <= 1'b1;
        err_fail_psn_reg[slot]   <= record_psn;
      end
    end
  end

  // receive completions of the QP from this PSN on are flushed
  always @(posedge clk) begin
    for (slot = 0; slot < DROPS; slot = slot + 1) begin
      if (local_open[slot] | notice_new[slot]) begin
        err_unacked_reg[slot] <= 1'b0;
      end
      if (s_unacked_valid & s_unacked_flush & err_verdict_hit[slot]) begin
        err_unacked_reg[slot]     <= 1'b1;
        err_unacked_psn_reg[slot] <= s_unacked_psn;
      end
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < DROPS; entry = entry + 1) begin : g_drop
      assign drop_qpn[entry*`DN_QPN_W+:`DN_QPN_W]       = err_qpn_reg[entry];
      assign drop_cslot[entry*`DN_CSLOT_W+:`DN_CSLOT_W] = err_cslot_reg[entry];
    end
  endgenerate

  assign drop_valid = err_valid_reg;

  // ==========================================================================
  // Receive completions after their data writes are done
  // ==========================================================================
  wire [7:0] receive_opcode = op_write_imm ? `DN_CQE_OP_RECV_WRITE_IMM :
                              op_send_imm ? `DN_CQE_OP_RECV_IMM : `DN_CQE_OP_RECV;
  wire request_solicited = r1_packet_reg[`DN_RXPKT_SOLICITED];
  wire [7:0] receive_flags = ({7'd0, op_send_imm | op_write_imm} << `DN_CQEF_IMM) |
                             ({7'd0, request_srq} << `DN_CQEF_SRQ) |
                             ({7'd0, request_solicited} << `DN_CPLF_SOLICITED);
  reg [`DN_CPL_W-1:0] cpl_in;

  always @* begin
    cpl_in                = {`DN_CPL_W{1'b0}};
    cpl_in[`DN_CPL_QPN]   = qpn;
    cpl_in[`DN_CPL_CQN]   = r1_cqn_reg;
    cpl_in[`DN_CPL_INDEX] = rwqe_index;
    cpl_in[`DN_CPL_SRQN]  = request_srq ? r1_srqn_reg : {`DN_SRQN_W{1'b0}};
    if (srq_flush) begin
      cpl_in[`DN_CPL_OPCODE] = `DN_CQE_OP_RECV;
      cpl_in[`DN_CPL_STATUS] = flush_failed ? `DN_CQS_LOC_ACCESS_ERR : `DN_CQS_WR_FLUSH_ERR;
      cpl_in[`DN_CPL_FLAGS]  = 8'd1 << `DN_CQEF_SRQ;
    end else begin
      cpl_in[`DN_CPL_OPCODE]   = receive_opcode;
      cpl_in[`DN_CPL_STATUS]   = `DN_CQS_SUCCESS;
      cpl_in[`DN_CPL_FLAGS]    = receive_flags;
      cpl_in[`DN_CPL_BYTE_LEN] = r1_packet_reg[`DN_RXPKT_MSG_OFFSET] + {19'd0, payload};
      cpl_in[`DN_CPL_IMM]      = r1_packet_reg[`DN_RXPKT_IMM];
    end
  end

  wire                       cpl_valid;
  wire [`DN_CPL_W+SEQ_W+1:0] cpl_out;
  wire                       cpl_ripe;
  wire                       cpl_marker;
  wire                       rcpl_out;
  wire                       rsperr_pop;

  // ==========================================================================
  // Placement write errors and refused READs
  // ==========================================================================
  wire                       fail_nak;
  wire                       fail_hold;
  wire [      `DN_QPN_W-1:0] fail_qpn;
  wire [    `DN_CSLOT_W-1:0] fail_cslot;
  wire [      `DN_PSN_W-1:0] fail_psn;
  wire [      `DN_CQS_W-1:0] fail_status;
  wire                       head_failed;
  wire                       head_first;
  wire                       head_receive;
  wire [      `DN_PSN_W-1:0] head_psn;
  wire                       offer_hold;
  wire [                2:0] update_count;
  wire                       cpl_pop;
  wire                       cpl_push;
  wire [      `DN_CPL_W-1:0] error_head;
  wire                       cpl_fail_marker;
  wire [          SEQ_W-1:0] cpl_number;
  wire [`DN_CPL_W+SEQ_W+1:0] cpl_entry;
  // the checker reads the lost flag
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       fail_lost;
  /* verilator lint_on UNUSEDSIGNAL */

  // A failure sends its NAK and its marker once stage 1 is empty, and no
  // release is taken while one waits.
  wire fail_room = ~r1_valid_reg & (cpl_count < CPL_DEPTH);
  wire nak_room = update_count < UPDATE_DEPTH;

  dn_resp_fail #(
      .SLOTS (CPL_DEPTH),
      .SLOT_W(CPL_SLOT_W)
  ) u_fail (
      .clk             (clk),
      .rst             (rst),
      .write_first     (write_first),
      .write_room      (write_room),
      .write_psn       (write_psn),
      .write_cslot     (write_cslot),
      .write_rwqe_valid(write_rwqe_valid),
      .write_rwqe_index(write_rwqe_index),
      .s_rsp_valid     (s_wrrsp_valid),
      .s_rsp_data      (s_wrrsp_data),
      .wr_done         (wr_done),
      .s_refuse_valid  (s_refuse_valid),
      .s_refuse_ready  (s_refuse_ready),
      .s_refuse_qpn    (s_refuse_qpn),
      .release_qpn     (qpn),
      .release_failed  (release_failed),
      .release_psn_valid(release_psn_valid),
      .release_psn     (release_psn),
      .hold            (fail_hold),
      .cpl_push        (cpl_push),
      .cpl_push_qpn    (cpl_entry[`DN_CPL_QPN]),
      .cpl_push_mark   (cpl_entry[`DN_CPL_W+:SEQ_W]),
      .cpl_push_receive(completes),
      .cpl_push_failure(fail_push),
      .cpl_push_psn    (r1_packet_reg[`DN_RXPKT_PSN]),
      .cpl_pop         (cpl_pop),
      .head_failed     (head_failed),
      .head_first      (head_first),
      .head_receive    (head_receive),
      .head_psn        (head_psn),
      .find_qpn        (m_drop_qpn),
      .find_skip_head  (offer_hold),
      .find_valid      (m_drop_queued_valid),
      .find_psn        (m_drop_queued_psn),
      .fail_room       (fail_room),
      .nak_room        (nak_room),
      .fail_push       (fail_push),
      .fail_nak        (fail_nak),
      .fail_qpn        (fail_qpn),
      .fail_cslot      (fail_cslot),
      .fail_psn        (fail_psn),
      .fail_status     (fail_status),
      .s_qperr_valid   (s_qperr_valid),
      .s_qperr_qpn     (notice_qpn),
      .notice_psn_valid(notice_psn_valid),
      .notice_psn      (notice_psn),
      .notice_rwqe_valid(notice_rwqe_valid),
      .notice_rwqe_index(notice_rwqe_index),
      .s_known_valid   (s_known_valid),
      .s_known_qpn     (s_known_qpn),
      .alloc_qpn       (fail_alloc_qpn),
      .alloc_known     (|err_new_hit),
      .record_valid    (record_valid),
      .record_qpn      (record_qpn),
      .record_psn      (record_psn),
      .clear_valid     (qp_clear_valid),
      .clear_qpn       (qp_clear_qpn),
      .lost            (fail_lost)
  );

  // ==========================================================================
  // Failed packets of the QPs
  // ==========================================================================
  // An SRQ WQE completed in place of its message names a failure when its
  // QP's latest failed PSN lies in the message, which the packet's PSN and
  // offset or the cut's PSNs give. The PSN is held by the QP's failure entry
  // until its notice and by its drop entry after it.
  wire [3:0] flush_shift = {1'b0, r1_pmtu_reg} + 4'd7;
  // a message of at most 2^31 bytes has fewer than 2^24 packets
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] flush_before = r1_packet_reg[`DN_RXPKT_MSG_OFFSET] >> flush_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`DN_PSN_W-1:0] flush_span = flush_before[`DN_PSN_W-1:0];
  wire [`DN_PSN_W-1:0] flush_first = r1_packet_reg[`DN_RXPKT_PSN] - flush_span;
  wire [`DN_PSN_W-1:0] release_flush_lag = release_psn - flush_first;
  wire [`DN_PSN_W-1:0] record_cut_lag = record_psn - s_cut_first;
  reg [`DN_PSN_W-1:0] entry_flush_lag;
  reg [`DN_PSN_W-1:0] entry_cut_lag;
  reg flush_found;
  reg cut_found;

  always @* begin
    flush_found = release_psn_valid & (release_flush_lag <= flush_span);
    cut_found   = record_valid & (record_qpn == cut_qpn) & (record_cut_lag <= s_cut_span);
    for (slot = 0; slot < DROPS; slot = slot + 1) begin
      entry_flush_lag = err_fail_psn_reg[slot] - flush_first;
      entry_cut_lag   = err_fail_psn_reg[slot] - s_cut_first;
      if (err_hit[slot] && err_fail_valid_reg[slot] && entry_flush_lag <= flush_span) begin
        flush_found = 1'b1;
      end
      if (err_cut_hit[slot] && err_fail_valid_reg[slot] && entry_cut_lag <= s_cut_span) begin
        cut_found = 1'b1;
      end
    end
  end

  assign flush_failed = flush_found;
  assign cut_failed   = cut_found;

  reg [`DN_CPL_W-1:0] fail_in;

  always @* begin
    fail_in                 = {`DN_CPL_W{1'b0}};
    fail_in[`DN_CPL_QPN]    = fail_qpn;
    fail_in[`DN_CPL_STATUS] = fail_status;
  end

  // The write count is read two cycles late, so a failed write has marked
  // the completions that waited for it before any of them is ripe.
  reg [SEQ_W-1:0] cpl_seen_reg;
  reg [SEQ_W-1:0] cpl_done_reg;

  always @(posedge clk) begin
    cpl_seen_reg <= wr_done;
    cpl_done_reg <= cpl_seen_reg;
  end

  // The write number is taken after the packet's last beat has been issued.
  // An error leaves a marker here and its completion in the error queue, so
  // it is sent after every earlier receive completion. A placement write
  // error or a refused READ leaves a marker of its own.
  assign cpl_entry = fail_push ? {1'b1, 1'b0, cpl_done_reg, fail_in} :
                     cut_push ? {1'b0, 1'b0, wr_issued, cut_cpl} :
                                {1'b0, local_error, wr_issued, cpl_in};

  dn_fifo #(
      .WIDTH(`DN_CPL_W + SEQ_W + 2),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cpl_push),
      // room is checked before the release is taken
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (cpl_entry),
      .m_valid(cpl_valid),
      .m_ready(cpl_pop),
      .m_data (cpl_out),
      .count  (cpl_count)
  );

  wire [SEQ_W-1:0] cpl_wait = cpl_done_reg - cpl_number;

  assign cpl_number      = cpl_out[`DN_CPL_W+:SEQ_W];
  assign cpl_qpn         = cpl_out[`DN_CPL_QPN];
  assign cpl_ripe        = cpl_valid & ~cpl_wait[SEQ_W-1];
  assign cpl_marker      = cpl_out[`DN_CPL_W+SEQ_W];
  assign cpl_fail_marker = cpl_out[`DN_CPL_W+SEQ_W+1];

  // queue head against the drop set
  // only the SRQ flag is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] cpl_flags = cpl_out[`DN_CPL_FLAGS];
  wire [7:0] error_head_flags = error_head[`DN_CPL_FLAGS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire head_rq = ~cpl_flags[`DN_CQEF_SRQ];
  wire head_noticed = |(err_head_hit & ~err_local_reg);
  wire error_rq = (error_head[`DN_CPL_OPCODE] == 8'd0) | ~error_head_flags[`DN_CQEF_SRQ];
  wire note_room;
  reg offer_hold_reg;

  // A receive success of a QP whose error notice waits for the response
  // state's verdict is held, unless it was offered already. The verdict
  // names the first PSN whose acknowledgement the error dropped.
  reg [DROPS-1:0] head_unacked_hit;
  // only the sign of the lag is used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_PSN_W-1:0] unacked_lag;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (slot = 0; slot < DROPS; slot = slot + 1) begin
      unacked_lag = head_psn - err_unacked_psn_reg[slot];
      head_unacked_hit[slot] = err_head_hit[slot] & err_unacked_reg[slot] &
                               ~unacked_lag[`DN_PSN_W-1];
    end
  end

  wire head_success = head_receive & ~cpl_marker & ~cpl_fail_marker & ~head_failed;
  wire head_hold = head_success & (|(err_head_hit & err_wait_reg)) & ~offer_hold_reg;
  wire head_unacked = head_success & (|head_unacked_hit);

  // A queued success whose message its QP acknowledged completes as usual.
  // A failed RQ CQE of a noticed QP, or a success left without its
  // acknowledgement, is dropped, and the doorbell manager flushes its WQE.
  wire notice_drop = cpl_ripe & ~cpl_marker & ~cpl_fail_marker & head_noticed & head_rq &
                     (head_failed | head_unacked) & ~offer_hold_reg;
  wire marker_drop = cpl_ripe & cpl_marker & head_noticed & error_rq & ~offer_hold_reg;

  // The first completion that waited for a failed write becomes the QP's
  // error. The others are dropped, except those of SRQ WQEs, which leave as
  // flushed. A failure's marker is always sent as an error too, so the
  // completion engine answers every failure, with a QP error notice or as a
  // repeat for a QP already in ERROR.
  wire fail_report = cpl_ripe & ~cpl_marker & head_first & ~notice_drop & note_room;
  wire fail_flush = head_failed & ~head_first & ~head_rq;

  wire head_flush = fail_flush | (head_unacked & ~head_rq);
  wire fail_drop = cpl_ripe & ~cpl_marker & head_failed & ~head_first & head_rq;
  reg [`DN_CPL_W-1:0] fail_error;
  reg [`DN_CPL_W-1:0] rcpl_data;

  always @* begin
    fail_error                 = cpl_out[`DN_CPL_W-1:0];
    fail_error[`DN_CPL_STATUS] = cpl_fail_marker ? cpl_out[`DN_CPL_STATUS] :
                                                   `DN_CQS_LOC_ACCESS_ERR;
    rcpl_data                  = cpl_out[`DN_CPL_W-1:0];
    if (head_flush) begin
      rcpl_data[`DN_CPL_OPCODE]   = `DN_CQE_OP_RECV;
      rcpl_data[`DN_CPL_STATUS]   = `DN_CQS_WR_FLUSH_ERR;
      rcpl_data[`DN_CPL_FLAGS]    = 8'd1 << `DN_CQEF_SRQ;
      rcpl_data[`DN_CPL_BYTE_LEN] = 32'd0;
      rcpl_data[`DN_CPL_IMM]      = 32'd0;
    end
  end

  assign rcpl_out = cpl_ripe & ~cpl_marker & ~cpl_fail_marker & (~head_failed | fail_flush) &
                    ~notice_drop & ~head_hold & note_room;
  assign m_rcpl_valid = rcpl_out;
  assign m_rcpl_data = rcpl_data;
  assign cpl_pop = (rcpl_out & m_rcpl_ready) | rsperr_pop | fail_drop | notice_drop | marker_drop;

  always @(posedge clk) begin
    if (rst) begin
      offer_hold_reg <= 1'b0;
    end else begin
      offer_hold_reg <= (rcpl_out & ~m_rcpl_ready) | (m_rsperr_valid & ~m_rsperr_ready);
    end
  end

  assign offer_hold = offer_hold_reg;

  // completion queue positions, to hold a drop entry until the completions
  // queued before its notice have left
  reg [COUNT_W-1:0] cpl_pushed_reg;
  reg [COUNT_W-1:0] cpl_popped_reg;
  assign cpl_push = completes | srq_flush | local_error | fail_push | cut_push;

  always @(posedge clk) begin
    if (rst) begin
      cpl_pushed_reg <= {COUNT_W{1'b0}};
      cpl_popped_reg <= {COUNT_W{1'b0}};
    end else begin
      if (cpl_push) begin
        cpl_pushed_reg <= cpl_pushed_reg + 1'b1;
      end
      if (cpl_pop) begin
        cpl_popped_reg <= cpl_popped_reg + 1'b1;
      end
    end
  end

  assign cpl_pushed = cpl_pushed_reg + {{(COUNT_W - 1) {1'b0}}, cpl_push};
  assign cpl_popped = cpl_popped_reg;

  // ==========================================================================
  // Errors after commit: the QP goes to ERROR with a NAK
  // ==========================================================================
  reg [`DN_CQS_W-1:0] error_status;
  reg [4:0] error_nak;

  always @* begin
    case (r1_error_reg)
      ERROR_LENGTH: begin
        error_status = `DN_CQS_LOC_LEN_ERR;
        error_nak    = `DN_NAK_INV_REQ;
      end
      ERROR_ACCESS: begin
        error_status = op_send ? `DN_CQS_LOC_PROT_ERR : `DN_CQS_REM_ACCESS_ERR;
        error_nak    = `DN_NAK_REM_ACCESS;
      end
      ERROR_HOST: begin
        error_status = `DN_CQS_LOC_ACCESS_ERR;
        error_nak    = `DN_NAK_REM_OP;
      end
      ERROR_INVALID: begin
        error_status = `DN_CQS_REM_INV_REQ_ERR;
        error_nak    = `DN_NAK_INV_REQ;
      end
      default: begin
        error_status = `DN_CQS_LOC_ACCESS_ERR;
        error_nak    = `DN_NAK_REM_OP;
      end
    endcase
  end

  // the opcode names the receive WQE when the packet took one
  reg [`DN_CPL_W-1:0] error_in;

  always @* begin
    error_in                 = {`DN_CPL_W{1'b0}};
    error_in[`DN_CPL_QPN]    = qpn;
    error_in[`DN_CPL_CQN]    = r1_cqn_reg;
    error_in[`DN_CPL_OPCODE] = takes_rwqe ? receive_opcode : 8'd0;
    error_in[`DN_CPL_STATUS] = error_status;
    error_in[`DN_CPL_INDEX]  = r1_packet_reg[`DN_RXPKT_RQ_INDEX];
    error_in[`DN_CPL_FLAGS]  = receive_flags;
    error_in[`DN_CPL_SRQN]   = request_srq ? r1_srqn_reg : {`DN_SRQN_W{1'b0}};
  end

  wire [2:0] error_count;
  wire       error_head_valid;

  dn_fifo #(
      .WIDTH(`DN_CPL_W),
      .DEPTH(ERROR_DEPTH)
  ) u_error_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(local_error),
      // room is checked before the release is taken
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (error_in),
      .m_valid(error_head_valid),
      .m_ready((rsperr_pop & ~fail_report) | marker_drop),
      .m_data (error_head),
      .count  (error_count)
  );

  assign m_rsperr_valid = (cpl_ripe & cpl_marker & error_head_valid & ~marker_drop & note_room) |
                          fail_report;
  assign m_rsperr_data = fail_report ? fail_error : error_head;
  assign rsperr_pop = m_rsperr_valid & m_rsperr_ready;

  // ==========================================================================
  // Receive queue notices
  // ==========================================================================
  // Every RQ WQE whose CQE leaves here is named to the doorbell manager, and
  // every QP error notice follows the WQEs named before it, so the flush range
  // of the error starts at the first WQE without a CQE. Receive CQEs of SRQ
  // WQEs pass the same queue unnamed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] rsperr_flags = m_rsperr_data[`DN_CPL_FLAGS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire rsperr_rq = (m_rsperr_data[`DN_CPL_OPCODE] != 8'd0) & ~rsperr_flags[`DN_CQEF_SRQ];
  wire done_push = (rcpl_out & m_rcpl_ready) | (rsperr_pop & rsperr_rq);
  wire done_named = rsperr_pop | head_rq;
  wire [`DN_IDX_W-1:0] done_index = rsperr_pop ? m_rsperr_data[`DN_CPL_INDEX] :
                                                 cpl_out[`DN_CPL_INDEX];
  wire done_valid;
  wire done_pop;
  wire [`DN_IDX_W+`DN_QPN_W:0] done_head;
  wire done_head_named = done_head[`DN_IDX_W+`DN_QPN_W];
  reg [NOTE_W-1:0] done_pushed_reg;
  reg [NOTE_W-1:0] done_sent_reg;

  dn_fifo #(
      .WIDTH(1 + `DN_IDX_W + `DN_QPN_W),
      .DEPTH(NOTE_DEPTH)
  ) u_done_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(done_push),
      .s_ready(note_room),
      .s_data ({done_named, done_index, cpl_qpn}),
      .m_valid(done_valid),
      .m_ready(done_pop),
      .m_data (done_head),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // An error notice leaves once every completion queued before it has left
  // the completion queue, and after the WQEs named up to then, so the flush
  // range starts past every acknowledged message of the QP and the flush
  // CQEs follow its receive CQEs. It also waits while the QP's slot holds
  // parked work, as a cut does. The completion engine frees the QP's error
  // entry only after the flush, so no more notices come while cuts wait
  // than the commit stage can queue.
  wire [NOTE_W-1:0] done_pushed = done_pushed_reg + {{(NOTE_W - 1) {1'b0}}, done_push};
  wire notice_valid;
  wire notice_pop;
  wire notice_room;
  wire [1+`DN_IDX_W+`DN_QPN_W-1:0] notice_head;

  dn_fifo #(
      .WIDTH(1 + `DN_IDX_W + `DN_QPN_W),
      .DEPTH(NOTE_DEPTH)
  ) u_notice_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_qperr_valid),
      .s_ready(notice_room),
      .s_data ({notice_rwqe_valid, notice_rwqe_index, notice_qpn}),
      .m_valid(notice_valid),
      .m_ready(notice_pop),
      .m_data (notice_head),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  always @(posedge clk) begin
    if (rst) begin
      done_pushed_reg <= {NOTE_W{1'b0}};
      done_sent_reg   <= {NOTE_W{1'b0}};
    end else begin
      done_pushed_reg <= done_pushed;
      if (done_pop) begin
        done_sent_reg <= done_sent_reg + 1'b1;
      end
    end
  end

  // queued completions of the head notice's QP
  wire [`DN_QPN_W-1:0] notice_head_qpn = notice_head[`DN_QPN_W-1:0];
  reg notice_waits;

  always @* begin
    notice_waits = 1'b0;
    for (slot = 0; slot < DROPS; slot = slot + 1) begin
      if (err_valid_reg[slot] && !err_local_reg[slot] && err_qpn_reg[slot] == notice_head_qpn &&
          (err_tail_left[slot] || drop_active[slot] ||
           err_drain_reg[slot] != {DRAIN_W{1'b0}})) begin
        notice_waits = 1'b1;
      end
    end
  end

  reg notice_armed_reg;
  reg [NOTE_W-1:0] notice_tag_reg;
  wire notice_arm = notice_valid & ~notice_armed_reg & ~notice_waits;

  always @(posedge clk) begin
    if (rst) begin
      notice_armed_reg <= 1'b0;
    end else if (notice_pop) begin
      notice_armed_reg <= 1'b0;
    end else if (notice_arm) begin
      notice_armed_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (notice_arm) begin
      notice_tag_reg <= done_pushed;
    end
  end

  wire notice_turn = notice_valid & notice_armed_reg & (notice_tag_reg == done_sent_reg);

  assign notice_pop = notice_turn & m_rqnote_ready;
  assign done_pop = ~notice_turn & done_valid & (m_rqnote_ready | ~done_head_named);
  assign m_rqnote_valid = notice_turn | (done_valid & done_head_named);
  // A notice names the RQ WQE whose write failed when that failure is the
  // QP's error, and the WQE then takes status 6 if the flush range starts
  // with it.
  assign m_rqnote_data = notice_turn ?
      {notice_head[`DN_QPN_W+`DN_IDX_W], 1'b1, notice_head[`DN_QPN_W+:`DN_IDX_W],
       notice_head_qpn} :
      {2'b00, done_head[`DN_IDX_W+`DN_QPN_W-1:0]};

  // ==========================================================================
  // Response state update
  // ==========================================================================
  // A merged or lone ACK, NAK or RNR event takes effect once everything
  // parked before it is placed. A READ or atomic adds its ring entry, an
  // error after commit becomes a NAK, and a receive success is counted with
  // its PSN.
  wire [2:0] event_kind = r1_event_reg[`DN_RSPEV_KIND];
  wire event_ack = r1_event_valid_reg & ((event_kind == `DN_RSPK_ACK) |
                                         (event_kind == `DN_RSPK_NAK) |
                                         (event_kind == `DN_RSPK_RNR));
  wire ack_valid = local_error | (~dropped & event_ack);
  wire [7:0] ack_syndrome = local_error ? {`DN_AETH_NAK, error_nak}
                                        : r1_event_reg[`DN_RSPEV_SYNDROME];
  wire [`DN_PSN_W-1:0] ack_psn = (local_error | ~r1_event_valid_reg) ?
                                 r1_packet_reg[`DN_RXPKT_PSN] : r1_event_reg[`DN_RSPEV_PSN];
  wire ring_valid = ~r1_event_only_reg & ~dropped & (r1_error_reg == ERROR_NONE) & is_new & op_job;
  wire job_valid = ~dropped & r1_job_valid_reg;
  // a duplicate READ or atomic always reaches the state, found or dropped, so
  // its record of being in flight is cleared
  wire dup_done = ~r1_event_only_reg & (r1_packet_reg[`DN_RXPKT_CLASS] == `DN_RXC_DUP) & op_job;
  wire update_push = r1_valid_reg & (ack_valid | ring_valid | job_valid | dup_done | completes);

  wire [UPDATE_W-1:0] update_in = {
    qpn,
    cslot,
    ack_valid,
    ack_syndrome,
    ack_psn,
    r1_event_reg[`DN_RSPEV_MSN],
    r1_event_valid_reg,
    ring_valid,
    r1_packet_reg[`DN_RXPKT_RRE_INDEX],
    job_valid,
    r1_job_reg,
    dup_done,
    wr_issued,
    completes
  };
  // a placement write error becomes a NAK remote operational error for the
  // packet that issued the write, which keeps the QP's MSN
  wire [UPDATE_W-1:0] fail_update = {
    fail_qpn,
    fail_cslot,
    1'b1,
    {`DN_AETH_NAK, `DN_NAK_REM_OP},
    fail_psn,
    {`DN_MSN_W{1'b0}},
    1'b0,
    1'b0,
    {`DN_RRE_IDX_W{1'b0}},
    1'b0,
    {`DN_RJOB_W{1'b0}},
    1'b0,
    wr_issued,
    1'b0
  };
  wire [UPDATE_W-1:0] update_out;

  dn_fifo #(
      .WIDTH(UPDATE_W),
      .DEPTH(UPDATE_DEPTH)
  ) u_update_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(update_push | fail_nak),
      // room is checked before the release is taken
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (fail_nak ? fail_update : update_in),
      .m_valid(m_update_valid),
      .m_ready(m_update_ready),
      .m_data (update_out),
      .count  (update_count)
  );

  assign {m_update_qpn, m_update_cslot, m_update_ack_valid, m_update_ack_syndrome,
          m_update_ack_psn, m_update_ack_msn, m_update_ack_msn_valid, m_update_ring_valid,
          m_update_ring_index,
          m_update_job_valid, m_update_job, m_update_dup, m_update_mark,
          m_update_receive} = update_out;

  // ==========================================================================
  // QP error drops to the response state
  // ==========================================================================
  // A drop goes to the response state once the state has taken every update
  // queued up to the notice's cycle, so the drop finds the answers of every
  // packet of the QP released before the notice. It names the QP's oldest
  // receive completion still queued, and an offered one counts as gone.
  reg [TAG_W-1:0] update_pushed_reg;
  reg [TAG_W-1:0] update_taken_reg;
  wire [TAG_W-1:0] update_pushed = update_pushed_reg +
                                   {{(TAG_W - 1) {1'b0}}, update_push | fail_nak};

  always @(posedge clk) begin
    if (rst) begin
      update_pushed_reg <= {TAG_W{1'b0}};
      update_taken_reg  <= {TAG_W{1'b0}};
    end else begin
      update_pushed_reg <= update_pushed;
      if (m_update_valid && m_update_ready) begin
        update_taken_reg <= update_taken_reg + 1'b1;
      end
    end
  end

  wire drop_room;
  wire drop_head_valid;
  wire [TAG_W+`DN_QPN_W-1:0] drop_head;

  dn_fifo #(
      .WIDTH(TAG_W + `DN_QPN_W),
      .DEPTH(NOTE_DEPTH)
  ) u_drop_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_qperr_valid),
      .s_ready(drop_room),
      .s_data ({update_pushed, notice_qpn}),
      .m_valid(drop_head_valid),
      .m_ready(m_drop_valid),
      .m_data (drop_head),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // only the sign of the lag is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TAG_W-1:0] drop_lag = update_taken_reg - drop_head[`DN_QPN_W+:TAG_W];
  /* verilator lint_on UNUSEDSIGNAL */

  assign m_drop_valid = drop_head_valid & drop_run & ~drop_lag[TAG_W-1];
  assign m_drop_qpn   = drop_head[`DN_QPN_W-1:0];
  assign qperr_room   = notice_room & drop_room;

  // Every queue keeps room for the packet in stage 1 and the one taken now.
  // A packet that reports an error needs a free drop entry, and a second one
  // is kept for a notice that may come as the error enters. An error of a
  // QP that holds an entry already is dropped and needs none.
  wire [`DN_QPN_W-1:0] lane_qpn = event_only ? event_data[`DN_RSPEV_QPN] : packet[`DN_RXPKT_QPN];
  reg [DROPS-1:0] err_lane_hit;

  always @* begin
    for (slot = 0; slot < DROPS; slot = slot + 1) begin
      err_lane_hit[slot] = err_valid_reg[slot] & (err_qpn_reg[slot] == lane_qpn);
    end
  end

  wire error_entry = (error != ERROR_NONE) & ~s_release_dropped[lane] & ~(|err_lane_hit);

  assign room = (cpl_count <= CPL_DEPTH - 2) & (error_count <= ERROR_DEPTH - 2) &
                (update_count <= UPDATE_DEPTH - 2) & ~fail_hold & ~cut_clear &
                (~error_entry | (err_second_found & ~r1_valid_reg));

  // Drop entries are freed only once their QPs' packets have left the lanes,
  // so an error that waits for entries passes its turn on to the other lanes.
  assign error_blocked = any & error_entry & ~err_second_found;

endmodule
