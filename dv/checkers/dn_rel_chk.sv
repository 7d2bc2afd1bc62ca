// ----------------------------------------------------------------------------
// dn_rel_chk.sv
// Reliability handshakes, retirement order, write bursts
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_chk (
    input wire                     clk,
    input wire                     rst,
    input wire                     s_rxrsp_valid,
    input wire                     s_rxrsp_ready,
    input wire [  `DN_RXPKT_W-1:0] s_rxrsp_data,
    input wire                     s_wpsn_valid,
    input wire                     s_wpsn_ready,
    input wire [   `DN_WPSN_W-1:0] s_wpsn_data,
    input wire                     m_rcmd_valid,
    input wire                     m_rcmd_ready,
    input wire [   `DN_RCMD_W-1:0] m_rcmd_data,
    input wire                     m_scpl_valid,
    input wire                     m_scpl_ready,
    input wire [    `DN_CPL_W-1:0] m_scpl_data,
    input wire                     m_relerr_valid,
    input wire                     m_relerr_ready,
    input wire [    `DN_CPL_W-1:0] m_relerr_data,
    input wire                     m_lwrd_valid,
    input wire                     m_lwrd_ready,
    input wire [ `DN_WRDREQ_W-1:0] m_lwrd_data,
    input wire                     m_lkey_valid,
    input wire                     m_lkey_ready,
    input wire [   `DN_KREQ_W-1:0] m_lkey_data,
    input wire                     m_rxrd_rel_valid,
    input wire                     m_rxrd_rel_ready,
    input wire [   `DN_RXRD_W-1:0] m_rxrd_rel_data,
    input wire                     m_relwr_valid,
    input wire                     m_relwr_ready,
    input wire [ `DN_WRBEAT_W-1:0] m_relwr_data,
    input wire                     m_rxdone_rel_valid,
    input wire                     s_dynfill_valid,
    input wire [`DN_DYNFILL_W-1:0] s_dynfill_data,
    input wire                     s_dyngather_valid,
    input wire [`DN_QPC_DYN_W-1:0] m_gather_data,
    input wire                     s_qperr_valid,
    input wire                     qperr_room,
    input wire                     number_push,
    input wire                     number_room,
    input wire                     hold_push,
    input wire                     hold_room,
    input wire [   `DN_RCMD_W-1:0] hold_rcmd,
    input wire                     notice_pop,
    input wire [   `DN_RCMD_W-1:0] notice_rcmd,
    input wire [              7:0] notices,
    input wire [              7:0] notice_limit
);

  // ==========================================================================
  // Handshakes hold until taken
  // ==========================================================================
  property hold(valid, ready, data);
    @(posedge clk) disable iff (rst) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_rxrsp_hold :
  assert property (hold(s_rxrsp_valid, s_rxrsp_ready, s_rxrsp_data));
  a_wpsn_hold :
  assert property (hold(s_wpsn_valid, s_wpsn_ready, s_wpsn_data));
  a_rcmd_hold :
  assert property (hold(m_rcmd_valid, m_rcmd_ready, m_rcmd_data));
  a_scpl_hold :
  assert property (hold(m_scpl_valid, m_scpl_ready, m_scpl_data));
  a_relerr_hold :
  assert property (hold(m_relerr_valid, m_relerr_ready, m_relerr_data));
  a_lwrd_hold :
  assert property (hold(m_lwrd_valid, m_lwrd_ready, m_lwrd_data));
  a_lkey_hold :
  assert property (hold(m_lkey_valid, m_lkey_ready, m_lkey_data));
  a_rxrd_hold :
  assert property (hold(m_rxrd_rel_valid, m_rxrd_rel_ready, m_rxrd_rel_data));
  a_relwr_hold :
  assert property (hold(m_relwr_valid, m_relwr_ready, m_relwr_data));

  // a write burst is one to four beats inside 512 bytes, LAST on its last
  int burst_left_reg = 0;
  wire relwr_take = m_relwr_valid && m_relwr_ready;
  wire [2:0] burst_beats = m_relwr_data[`DN_WRBEAT_BEATS];
  wire [63:0] burst_address = m_relwr_data[`DN_WRBEAT_ADDR];

  always @(posedge clk) begin
    if (rst) begin
      burst_left_reg <= 0;
    end else if (relwr_take) begin
      burst_left_reg <= (burst_left_reg == 0 ? int'(burst_beats) : burst_left_reg) - 1;
    end
  end

  a_burst_shape :
  assert property (@(posedge clk) disable iff (rst) relwr_take && burst_left_reg == 0 |->
      burst_beats >= 3'd1 && burst_beats <= 3'd4 && burst_address[6:0] == 7'd0 &&
      {1'b0, burst_address[8:7]} + burst_beats <= 4'd4);

  a_burst_last :
  assert property (@(posedge clk) disable iff (rst) relwr_take |->
      m_relwr_data[`DN_WRBEAT_LAST] == ((burst_left_reg == 0 ? int'(burst_beats) : burst_left_reg)
      == 1));

  bit reset_edge_reg = 1'b0;

  always @(posedge clk) reset_edge_reg <= rst;

  a_reset_quiet :
  assert property (@(posedge clk)
    rst && reset_edge_reg |-> !s_rxrsp_ready && !s_wpsn_ready && !m_rcmd_valid &&
      !m_scpl_valid && !m_relerr_valid && !m_lwrd_valid && !m_lkey_valid && !m_rxrd_rel_valid &&
      !m_relwr_valid && !m_rxdone_rel_valid);

  // the gather answer is zero outside its cycle
  a_gather_quiet :
  assert property (@(posedge clk) disable iff (rst) !$past(
      s_dyngather_valid, 3
  ) |-> m_gather_data == '0);

  // ==========================================================================
  // Notice queues without back-pressure never overflow
  // ==========================================================================
  a_qperr_room :
  assert property (@(posedge clk) disable iff (rst) s_qperr_valid |-> qperr_room);

  // each placement-done number belongs to a hold entry still queued
  a_number_room :
  assert property (@(posedge clk) disable iff (rst) number_push |-> number_room);

  // a held retirement keeps its WQE slot, so the hold queue has one entry
  // for each slot and the retire stage never waits for it
  a_hold_room :
  assert property (@(posedge clk) disable iff (rst) hold_push |-> hold_room);

  // ==========================================================================
  // Refetch notices in the hold queue
  // ==========================================================================
  // A release sends one refetch notice, and the next release of the QP
  // needs a range that the scheduler staged after taking it, so a QP has at
  // most one notice in the queue. The count stays within the entries kept
  // for notices.
  bit notice_waiting_reg[int];

  wire notice_push = hold_push && hold_room && hold_rcmd[`DN_RCMD_KIND] == `DN_RCMDK_REFETCH;
  wire [10:0] notice_push_cslot = hold_rcmd[`DN_RCMD_CSLOT];
  wire [10:0] notice_pop_cslot = notice_rcmd[`DN_RCMD_CSLOT];
  bit notice_second;

  always @* begin
    notice_second = notice_waiting_reg.exists(int'(notice_push_cslot));
  end

  always @(posedge clk) begin
    if (rst) begin
      notice_waiting_reg.delete();
    end else begin
      if (notice_pop) notice_waiting_reg.delete(int'(notice_pop_cslot));
      if (notice_push) notice_waiting_reg[int'(notice_push_cslot)] = 1'b1;
    end
  end

  a_notice_once :
  assert property (@(posedge clk) disable iff (rst) notice_push |-> !notice_second);

  a_notice_bound :
  assert property (@(posedge clk) disable iff (rst) notices <= notice_limit);

  // Peaks for the report. A reliability error that waits for the
  // completion engine holds every notice queued behind it.
  int unsigned notices_peak      = 0;
  int unsigned notices_held_peak = 0;
  int unsigned relerr_wait       = 0;
  int unsigned relerr_wait_peak  = 0;

  always @(posedge clk) begin
    if (rst) begin
      relerr_wait = 0;
    end else begin
      if (int'(notices) > notices_peak) notices_peak = int'(notices);
      if (m_relerr_valid && !m_relerr_ready) begin
        relerr_wait++;
        if (relerr_wait > relerr_wait_peak) relerr_wait_peak = relerr_wait;
        if (int'(notices) > notices_held_peak) notices_held_peak = int'(notices);
      end else begin
        relerr_wait = 0;
      end
    end
  end

  final $display("%m: most refetch notices queued %0d, %0d behind a waiting reliability error, longest wait of a reliability error %0d cycles",
                 notices_peak, notices_held_peak, relerr_wait_peak);

  // ==========================================================================
  // Retirement in post order, PSN ranges contiguous
  // ==========================================================================
  // A flushed WQE, or one the scheduler failed with a local error, carries
  // the send PSN as its first and last PSN and uses none, so the next range
  // starts at the same PSN.
  typedef struct {
    int          wslot;
    logic [23:0] first;
  } posted_t;

  posted_t     order_reg   [int][$];
  logic [23:0] next_psn_reg[int];
  // A QP whose WQEs were released sends their ranges again from the first
  // PSN of the oldest, which the first dropped WQE carries. A range still
  // on its way at the release may come first and continue the old ranges.
  logic [23:0] resume_psn_reg[int];

  wire range_take = s_wpsn_valid && s_wpsn_ready;
  wire [10:0] range_cslot = s_wpsn_data[`DN_WPSN_CSLOT];
  wire [23:0] range_first = s_wpsn_data[`DN_WPSN_FIRST_PSN];
  wire [23:0] range_last = s_wpsn_data[`DN_WPSN_LAST_PSN];
  wire range_flushed = s_wpsn_data[`DN_WPSN_FLUSHED] | (s_wpsn_data[`DN_WPSN_ERROR] != 8'd0);
  wire [23:0] range_span = range_last - range_first;
  wire rcmd_take = m_rcmd_valid && m_rcmd_ready;
  wire [2:0] rcmd_kind = m_rcmd_data[`DN_RCMD_KIND];
  wire [10:0] rcmd_cslot = m_rcmd_data[`DN_RCMD_CSLOT];
  wire [8:0] rcmd_wslot = m_rcmd_data[`DN_RCMD_WSLOT];
  wire [23:0] rcmd_psn = m_rcmd_data[`DN_RCMD_PSN];
  wire retire = rcmd_take && rcmd_kind == `DN_RCMDK_RETIRE;
  wire drop = retire && m_rcmd_data[`DN_RCMD_DROP];
  wire restart = rcmd_take && (rcmd_kind == `DN_RCMDK_REWIND ||
                               rcmd_kind == `DN_RCMDK_ACK_ADVANCE);

  function automatic bit psn_older(logic [23:0] a, logic [23:0] b);
    logic [23:0] difference = a - b;
    return difference[23];
  endfunction

  bit retire_in_order;
  bit range_contiguous;
  bit restart_inside;
  bit range_merges;
  bit range_in_tail;

  always @* begin
    retire_in_order = order_reg.exists(int'(rcmd_cslot)) &&
        order_reg[int'(rcmd_cslot)].size() != 0 &&
        order_reg[int'(rcmd_cslot)][0].wslot == int'(rcmd_wslot);
    // A flushed or failed range consumes no PSN and carries the send PSN,
    // which lies inside a WQE cut short by an error or flush. It may
    // therefore go back as far as the oldest unretired WQE's first PSN.
    range_contiguous = !next_psn_reg.exists(int'(range_cslot)) ||
        next_psn_reg[int'(range_cslot)] == range_first ||
        (resume_psn_reg.exists(int'(range_cslot)) &&
         resume_psn_reg[int'(range_cslot)] == range_first) ||
        (range_flushed && !psn_older(next_psn_reg[int'(range_cslot)], range_first) &&
         (!order_reg.exists(int'(range_cslot)) || order_reg[int'(range_cslot)].size() == 0 ||
          !psn_older(range_first, order_reg[int'(range_cslot)][0].first)));
    // A range in the slot of the QP's last WQE names that WQE again. Only a
    // failed one may, and its error joins the WQE already held.
    range_in_tail = order_reg.exists(int'(range_cslot)) &&
        order_reg[int'(range_cslot)].size() != 0 &&
        order_reg[int'(range_cslot)][$].wslot == int'(s_wpsn_data[`DN_WPSN_WSLOT]);
    range_merges = range_in_tail && (s_wpsn_data[`DN_WPSN_ERROR] != 8'd0);
    // A restart goes to a PSN between the oldest unretired WQE and the
    // next PSN to be used, both included.
    restart_inside = 1'b1;
    if (order_reg.exists(int'(rcmd_cslot)) && order_reg[int'(rcmd_cslot)].size() != 0) begin
      restart_inside = !psn_older(rcmd_psn, order_reg[int'(rcmd_cslot)][0].first);
    end
    if (next_psn_reg.exists(int'(rcmd_cslot))) begin
      restart_inside = restart_inside && !psn_older(next_psn_reg[int'(rcmd_cslot)], rcmd_psn);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      order_reg.delete();
      next_psn_reg.delete();
      resume_psn_reg.delete();
    end else begin
      if (s_dynfill_valid) begin
        next_psn_reg.delete(int'(s_dynfill_data[`DN_DYNFILL_CSLOT]));
        resume_psn_reg.delete(int'(s_dynfill_data[`DN_DYNFILL_CSLOT]));
      end
      if (drop && !resume_psn_reg.exists(int'(rcmd_cslot))) begin
        resume_psn_reg[int'(rcmd_cslot)] = rcmd_psn;
      end
      if (retire && retire_in_order) begin
        void'(order_reg[int'(rcmd_cslot)].pop_front());
      end
      if (range_take && !range_merges) begin
        order_reg[int'(range_cslot)].push_back('{int'(s_wpsn_data[`DN_WPSN_WSLOT]), range_first});
      end
      if (range_take) begin
        next_psn_reg[int'(range_cslot)] = range_flushed ? range_first : range_last + 24'd1;
        if (resume_psn_reg.exists(int'(range_cslot)) &&
            resume_psn_reg[int'(range_cslot)] == range_first) begin
          resume_psn_reg.delete(int'(range_cslot));
        end
      end
    end
  end

  a_retire_order :
  assert property (@(posedge clk) disable iff (rst) retire |-> retire_in_order);

  a_range_slot_held :
  assert property (@(posedge clk) disable iff (rst) range_take && range_in_tail |-> range_merges);

  a_range_contiguous :
  assert property (@(posedge clk) disable iff (rst) range_take |-> range_contiguous);

  // a range spans less than half the PSN space, and a flushed one no PSN
  a_range_span :
  assert property (@(posedge clk) disable iff (rst) range_take |-> !range_span[23] &&
      (!range_flushed || range_span == 24'd0));

  a_restart_inside :
  assert property (@(posedge clk) disable iff (rst) restart |-> restart_inside);

  // ==========================================================================
  // One PSN range per WQE
  // ==========================================================================
  // A WQE's range may reach reliability more than once, as a stale copy or
  // refetched into another WQE slot after a release, but always with the
  // PSNs it was first given. The WQE index names it until it retires.
  // Flushed and failed ranges carry the send PSN and are left out.
  typedef struct {
    logic [23:0] first;
    logic [23:0] last;
  } given_t;

  given_t given_reg[int][int];
  int     index_of_reg[int][int];

  wire [8:0] range_wslot = s_wpsn_data[`DN_WPSN_WSLOT];
  wire [15:0] range_index = s_wpsn_data[`DN_WPSN_INDEX];
  wire retired = retire && !m_rcmd_data[`DN_RCMD_DROP];
  bit range_same;

  always @* begin
    range_same = 1'b1;
    if (given_reg.exists(int'(range_cslot)) &&
        given_reg[int'(range_cslot)].exists(int'(range_index))) begin
      range_same = given_reg[int'(range_cslot)][int'(range_index)].first == range_first &&
          given_reg[int'(range_cslot)][int'(range_index)].last == range_last;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      given_reg.delete();
      index_of_reg.delete();
    end else begin
      if (s_dynfill_valid) begin
        given_reg.delete(int'(s_dynfill_data[`DN_DYNFILL_CSLOT]));
        index_of_reg.delete(int'(s_dynfill_data[`DN_DYNFILL_CSLOT]));
      end
      if (retired && index_of_reg.exists(int'(rcmd_cslot)) &&
          index_of_reg[int'(rcmd_cslot)].exists(int'(rcmd_wslot))) begin
        if (given_reg.exists(int'(rcmd_cslot))) begin
          given_reg[int'(rcmd_cslot)].delete(index_of_reg[int'(rcmd_cslot)][int'(rcmd_wslot)]);
        end
        index_of_reg[int'(rcmd_cslot)].delete(int'(rcmd_wslot));
      end
      if (range_take) begin
        index_of_reg[int'(range_cslot)][int'(range_wslot)] = int'(range_index);
        if (!range_flushed) begin
          given_reg[int'(range_cslot)][int'(range_index)] = '{range_first, range_last};
        end
      end
    end
  end

  a_range_once :
  assert property (@(posedge clk) disable iff (rst) range_take && !range_flushed |-> range_same);

  // ==========================================================================
  // READ credits
  // ==========================================================================
  // Each READ or atomic range returns its credit once, whether it retires
  // or is dropped, so no credit comes without a range that owes it.
  int credit_owed_reg[int];

  wire [`DN_WOP_W-1:0] range_op = s_wpsn_data[`DN_WPSN_OP];
  wire range_read = (range_op == `DN_WOP_READ) || (range_op == `DN_WOP_CMP_SWAP) ||
                    (range_op == `DN_WOP_FETCH_ADD);
  wire credit = rcmd_take && rcmd_kind == `DN_RCMDK_CREDIT;
  bit credit_owed;

  always @* begin
    credit_owed = credit_owed_reg.exists(int'(rcmd_cslot)) &&
        credit_owed_reg[int'(rcmd_cslot)] > 0;
  end

  always @(posedge clk) begin
    if (rst) begin
      credit_owed_reg.delete();
    end else begin
      if (s_dynfill_valid) credit_owed_reg.delete(int'(s_dynfill_data[`DN_DYNFILL_CSLOT]));
      if (credit && credit_owed) credit_owed_reg[int'(rcmd_cslot)]--;
      if (range_take && range_read) begin
        if (!credit_owed_reg.exists(int'(range_cslot))) credit_owed_reg[int'(range_cslot)] = 0;
        credit_owed_reg[int'(range_cslot)]++;
      end
    end
  end

  a_credit_owed :
  assert property (@(posedge clk) disable iff (rst) credit |-> credit_owed);

  // ==========================================================================
  // Release generations in order
  // ==========================================================================
  // Once a range of the generation that the last release's drops carry has
  // arrived, no range of an earlier generation may follow it.
  logic drop_rgen_reg[int];
  bit   current_seen_reg[int];

  wire  range_rgen = s_wpsn_data[`DN_WPSN_RGEN];
  wire  drop_rgen = m_rcmd_data[`DN_RCMD_RGEN];
  bit   range_in_generation;

  always @* begin
    range_in_generation = !current_seen_reg.exists(int'(range_cslot)) ||
        !current_seen_reg[int'(range_cslot)] ||
        (range_rgen == drop_rgen_reg[int'(range_cslot)]);
  end

  always @(posedge clk) begin
    if (rst) begin
      drop_rgen_reg.delete();
      current_seen_reg.delete();
    end else begin
      if (s_dynfill_valid) begin
        drop_rgen_reg.delete(int'(s_dynfill_data[`DN_DYNFILL_CSLOT]));
        current_seen_reg.delete(int'(s_dynfill_data[`DN_DYNFILL_CSLOT]));
      end
      if (drop && (!drop_rgen_reg.exists(int'(rcmd_cslot)) ||
                   drop_rgen_reg[int'(rcmd_cslot)] != drop_rgen)) begin
        drop_rgen_reg[int'(rcmd_cslot)]    = drop_rgen;
        current_seen_reg[int'(rcmd_cslot)] = 1'b0;
      end
      if (range_take && drop_rgen_reg.exists(int'(range_cslot)) &&
          range_rgen == drop_rgen_reg[int'(range_cslot)]) begin
        current_seen_reg[int'(range_cslot)] = 1'b1;
      end
    end
  end

  a_range_generation :
  assert property (@(posedge clk) disable iff (rst) range_take |-> range_in_generation);

  // ==========================================================================
  // Every WQE completes once, in post order
  // ==========================================================================
  // Completions are kept per QP number, since the two completion queues
  // drain separately from the RETIRE commands. Unsignaled WQEs that
  // succeed leave no entry, so a completion may skip ahead in the list but
  // never back.
  int  posted_index_reg[int][$];

  wire scpl_take = m_scpl_valid && m_scpl_ready;
  wire relerr_take = m_relerr_valid && m_relerr_ready;
  wire [`DN_CPL_W-1:0] cpl_data = scpl_take ? m_scpl_data : m_relerr_data;
  int  cpl_qpn;
  int  cpl_index;
  int  cpl_position;

  always @* begin
    cpl_qpn      = int'(cpl_data[`DN_CPL_QPN]);
    cpl_index    = int'(cpl_data[`DN_CPL_INDEX]);
    cpl_position = -1;
    if (posted_index_reg.exists(cpl_qpn)) begin
      for (int position = 0; position < posted_index_reg[cpl_qpn].size(); position++) begin
        if (cpl_position < 0 && posted_index_reg[cpl_qpn][position] == cpl_index) begin
          cpl_position = position;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      posted_index_reg.delete();
    end else begin
      if ((scpl_take || relerr_take) && cpl_position >= 0) begin
        repeat (cpl_position + 1) void'(posted_index_reg[cpl_qpn].pop_front());
      end
      if (range_take) begin
        posted_index_reg[int'(s_wpsn_data[`DN_WPSN_QPN])].push_back(
            int'(s_wpsn_data[`DN_WPSN_INDEX]));
      end
    end
  end

  // the completion engine takes one of the two queues at a time
  a_cpl_one_queue :
  assert property (@(posedge clk) disable iff (rst) !(scpl_take && relerr_take));

  a_cpl_once_in_order :
  assert property (@(posedge clk) disable iff (rst) scpl_take || relerr_take |->
      cpl_position >= 0);

endmodule

bind dn_rel dn_rel_chk chk (
    .clk               (clk),
    .rst               (rst),
    .s_rxrsp_valid     (s_rxrsp_valid),
    .s_rxrsp_ready     (s_rxrsp_ready),
    .s_rxrsp_data      (s_rxrsp_data),
    .s_wpsn_valid      (s_wpsn_valid),
    .s_wpsn_ready      (s_wpsn_ready),
    .s_wpsn_data       (s_wpsn_data),
    .m_rcmd_valid      (m_rcmd_valid),
    .m_rcmd_ready      (m_rcmd_ready),
    .m_rcmd_data       (m_rcmd_data),
    .m_scpl_valid      (m_scpl_valid),
    .m_scpl_ready      (m_scpl_ready),
    .m_scpl_data       (m_scpl_data),
    .m_relerr_valid    (m_relerr_valid),
    .m_relerr_ready    (m_relerr_ready),
    .m_relerr_data     (m_relerr_data),
    .m_lwrd_valid      (m_lwrd_valid),
    .m_lwrd_ready      (m_lwrd_ready),
    .m_lwrd_data       (m_lwrd_data),
    .m_lkey_valid      (m_lkey_valid),
    .m_lkey_ready      (m_lkey_ready),
    .m_lkey_data       (m_lkey_data),
    .m_rxrd_rel_valid  (m_rxrd_rel_valid),
    .m_rxrd_rel_ready  (m_rxrd_rel_ready),
    .m_rxrd_rel_data   (m_rxrd_rel_data),
    .m_relwr_valid     (m_relwr_valid),
    .m_relwr_ready     (m_relwr_ready),
    .m_relwr_data      (m_relwr_data),
    .m_rxdone_rel_valid(m_rxdone_rel_valid),
    .s_dynfill_valid   (s_dynfill_valid),
    .s_dynfill_data    (s_dynfill_data),
    .s_dyngather_valid (s_dyngather_valid),
    .m_gather_data     (m_gather_data),
    .s_qperr_valid     (s_qperr_valid),
    .qperr_room        (u_qperr_queue.s_ready),
    .number_push       (u_hold.done_valid),
    .number_room       (u_hold.u_number_queue.s_ready),
    .hold_push         (u_hold.s_hold_valid),
    .hold_room         (u_hold.s_hold_ready),
    .hold_rcmd         (u_hold.s_hold_rcmd),
    .notice_pop        (u_hold.notice_out),
    .notice_rcmd       (u_hold.head_rcmd),
    .notices           (u_hold.notices_reg),
    .notice_limit      (8'(HOLD_NOTICES))
);
