// ----------------------------------------------------------------------------
// dn_rxp_chk.sv
// Bound assertions of the receive parser
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rxp_chk (
    input logic                    clk,
    input logic                    rst,
    input logic                    init_done,
    input logic                    s_axis_rx_tvalid,
    input logic                    s_axis_rx_tready,
    input logic                    m_rqpi_valid,
    input logic                    s_rqpi_rsp_valid,
    input logic                    pick_valid,
    input logic                    pick_ready,
    input logic [`DN_RX_PID_W-1:0] pick_pid,
    input logic                    m_rctx_valid,
    input logic                    m_rctx_ready,
    input logic [`DN_CTXREQ_W-1:0] m_rctx_data,
    input logic                    s_rctx_rsp_valid,
    input logic                    m_rxreq_valid,
    input logic                    m_rxreq_ready,
    input logic [ `DN_RXPKT_W-1:0] m_rxreq_data,
    input logic                    m_rxrsp_valid,
    input logic                    m_rxrsp_ready,
    input logic [ `DN_RXPKT_W-1:0] m_rxrsp_data,
    input logic                    m_rspev_valid,
    input logic                    m_rspev_ready,
    input logic [ `DN_RSPEV_W-1:0] m_rspev_data,
    input logic                    s_rxrd_resp_valid,
    input logic                    s_rxrd_resp_ready,
    input logic                    m_rxrd_resp_rsp_valid,
    input logic                    s_rxrd_rel_valid,
    input logic                    s_rxrd_rel_ready,
    input logic                    m_rxrd_rel_rsp_valid,
    input logic                    m_xunpin_valid
);

  // ==========================================================================
  // Handshakes: valid holds, data stable until the transfer
  // ==========================================================================
  property stream_holds(valid, ready, data);
    @(posedge clk) disable iff (rst) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  assert property (stream_holds(m_rctx_valid, m_rctx_ready, m_rctx_data))
  else $error("rctx request changed before it was taken");
  assert property (stream_holds(m_rxreq_valid, m_rxreq_ready, m_rxreq_data))
  else $error("rxreq changed before it was taken");
  assert property (stream_holds(m_rxrsp_valid, m_rxrsp_ready, m_rxrsp_data))
  else $error("rxrsp changed before it was taken");
  assert property (stream_holds(m_rspev_valid, m_rspev_ready, m_rspev_data))
  else $error("rspev changed before it was taken");

  // nothing moves during reset or before the tables are cleared
  assert property (@(posedge clk) rst && $past(
      rst
  ) |-> !s_axis_rx_tready && !m_rxreq_valid && !m_rxrsp_valid && !m_rspev_valid && !m_rctx_valid &&
      !m_rqpi_valid && !m_xunpin_valid)
  else $error("output active during reset");
  assert property (@(posedge clk) !init_done |-> !s_axis_rx_tready && !s_rxrd_resp_ready &&
                                                 !s_rxrd_rel_ready)
  else $error("input accepted before init_done");

  // QP error notices and the SRQ WQEs they cut
  assert property (@(posedge clk) disable iff (rst) u_commit.s_qperr_valid |-> u_commit.notice_room)
  else $error("QP error notice found the commit stage's notice queue full");
  assert property (stream_holds(u_commit.m_cut_valid, u_commit.m_cut_ready, u_commit.m_cut_data))
  else $error("cut WQE changed before it was taken");
  assert property (@(posedge clk) disable iff (rst) u_commit.cut_found |-> !u_commit.m_cut_valid)
  else $error("a cut WQE found the output still held");

  // fixed-latency lookup and row reads answer on time
  assert property (@(posedge clk) disable iff (rst) m_rqpi_valid |-> ##2 s_rqpi_rsp_valid)
  else $error("receive WQE take not answered two cycles later");
  assert property (@(posedge clk) disable iff (rst)
                   s_rxrd_resp_valid && s_rxrd_resp_ready |-> ##3 m_rxrd_resp_rsp_valid)
  else $error("responder row read not answered");
  assert property (@(posedge clk) disable iff (rst)
                   s_rxrd_rel_valid && s_rxrd_rel_ready |-> ##3 m_rxrd_rel_rsp_valid)
  else $error("reliability row read not answered");

  // ==========================================================================
  // Receive stream: short stalls only, outside a response's reserve wait
  // ==========================================================================
  int unsigned stall_cycles;

  always_ff @(posedge clk) begin
    if (rst || !init_done || s_axis_rx_tready || !s_axis_rx_tvalid ||
        u_ingress.response_wait) begin
      stall_cycles <= 0;
    end else begin
      stall_cycles <= stall_cycles + 1;
    end
  end

  assert property (@(posedge clk) disable iff (rst) stall_cycles <= `DN_RX_STALL_MAX)
  else $error("receive stream held low for more than %0d cycles", `DN_RX_STALL_MAX);

  // refusal counts and the longest stall, reported at the end
  int unsigned room_refusals = 0;
  int unsigned room_drops = 0;
  int unsigned room_naks = 0;
  int unsigned longest_stall = 0;
  int unsigned peak_cells = 0;

  always_ff @(posedge clk) begin
    if (!rst) begin
      if (u_ingress.beat_advance && u_ingress.first_beat && u_ingress.roce_frame &&
          !u_ingress.opcode_response) begin
        if (u_ingress.admit_refused) room_refusals <= room_refusals + 1;
        if (!u_ingress.store_now) room_drops <= room_drops + 1;
      end
      if (u_commit.refuse_nak) room_naks <= room_naks + 1;
      if (stall_cycles > longest_stall) longest_stall <= stall_cycles;
      if (init_done && `DN_RX_CELLS - u_cell_alloc.free_count > peak_cells)
        peak_cells <= `DN_RX_CELLS - u_cell_alloc.free_count;
    end
  end

  final begin
    $display("%m: %0d requests refused for room, %0d dropped at once, %0d RNR NAKs for room, longest stall %0d cycles, peak %0d cells in use",
             room_refusals, room_drops, room_naks, longest_stall, peak_cells);
  end

  // ==========================================================================
  // Park list entries and the hand-over
  // ==========================================================================
  assert property (@(posedge clk) disable iff (rst)
                   u_window.insert |-> !u_window.valid_reg[u_window.insert_entry])
  else $error("park entry of packet %0d taken twice", u_window.s_start_pid);
  assert property (@(posedge clk) disable iff (rst)
                   u_window.pick |-> u_window.valid_reg[u_window.pick_entry] &&
                                     u_window.head_reg[u_window.pick_entry] &&
                                     u_window.ready_reg[u_window.pick_entry])
  else $error("park list picked an entry that is not a ready head");
  assert property (@(posedge clk) disable iff (rst)
                   u_window.pick |-> u_window.checked_reg[u_window.pick_entry] ||
                                     u_window.response_reg[u_window.pick_entry])
  else $error("park list picked a request before its frame end was checked");
  assert property (@(posedge clk) disable iff (rst)
                   u_window.verdict |-> !u_window.checked_reg[u_window.verdict_entry])
  else $error("frame end for a park entry that is already checked");
  assert property (@(posedge clk) disable iff (rst)
                   m_rxrsp_valid |-> u_window.checked_reg[m_rxrsp_data[`DN_RXPKT_PID]] &&
                                     !u_window.bad_reg[m_rxrsp_data[`DN_RXPKT_PID]])
  else $error("response passed to reliability before its frame end was checked good");
  assert property (@(posedge clk) disable iff (rst)
                   u_window.lookup_load |-> u_window.valid_reg[u_window.lookup_entry] &&
                                            u_window.pending_reg[u_window.lookup_entry])
  else $error("park list looked up an entry without a pending lookup");
  assert property (@(posedge clk) disable iff (rst)
                   s_rctx_rsp_valid |-> u_window.valid_reg[u_window.answer_entry] &&
                                        !u_window.pending_reg[u_window.answer_entry] &&
                                        !u_window.ready_reg[u_window.answer_entry])
  else $error("context answer for a park entry without a lookup");
  assert property (@(posedge clk) disable iff (rst) (u_window.head_reg & ~u_window.valid_reg) == 0 &&
                   (u_window.tail_reg & ~u_window.valid_reg) == 0)
  else $error("park list head or tail flag on a free entry");
  assert property (@(posedge clk) disable iff (rst) pick_valid && !pick_ready |=> pick_valid && $stable(
      pick_pid
  ))
  else $error("pick changed before the commit stage took it");

  // a row write never meets a read of its bank
  assert property (@(posedge clk) disable iff (rst)
                   !(u_buffer.hold_valid_reg && u_buffer.list_valid_reg &&
                     u_buffer.read_bank == u_buffer.hold_bank_reg))
  else $error("row write met a read of its bank");

  // a refused request keeps exactly its header cell
  assert property (@(posedge clk) disable iff (rst)
                   u_ingress.last_stored && u_ingress.refused_now |-> u_ingress.cells_now == 5'd1)
  else $error("refused request stored more than its header cell");

  // ==========================================================================
  // RX cell conservation: a cell is handed out once and returned once
  // ==========================================================================
  logic [ `DN_RX_CELLS-1:0] in_use;
  logic                     take;
  logic                     give;
  logic [`DN_RX_CELL_W-1:0] take_cell;
  logic [`DN_RX_CELL_W-1:0] give_cell;

  assign take      = u_cell_alloc.alloc_valid && u_cell_alloc.alloc_ready;
  assign take_cell = u_cell_alloc.alloc_cell;
  assign give      = u_cell_alloc.free_valid;
  assign give_cell = u_cell_alloc.free_cell;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_use <= '0;
    end else begin
      if (take) in_use[take_cell] <= 1'b1;
      if (give) in_use[give_cell] <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (rst) take |-> !in_use[take_cell])
  else $error("cell handed out twice");
  assert property (@(posedge clk) disable iff (rst) give |-> in_use[give_cell])
  else $error("cell returned that was not in use");
  assert property (@(posedge clk) disable iff (rst)
                   init_done |-> u_cell_alloc.free_count + $countones(
      in_use
  ) == `DN_RX_CELLS)
  else $error("cells lost or made up");

  // ==========================================================================
  // Commit: the expected PSN never moves backward
  // ==========================================================================
  logic [`DN_PSN_W-1:0] old_epsn;
  logic [`DN_PSN_W-1:0] new_epsn;
  logic [`DN_PSN_W-1:0] step;

  assign old_epsn = u_commit.d_dyn[`DN_DYN_EPSN];
  assign new_epsn = u_commit.next_dyn[`DN_DYN_EPSN];
  assign step     = new_epsn - old_epsn;

  assert property (@(posedge clk) disable iff (rst) u_commit.decide_write |-> !step[`DN_PSN_W-1])
  else $error("expected PSN moved backward");
  assert property (@(posedge clk) disable iff (rst)
                   u_commit.decide_valid && u_commit.is_duplicate |-> step == 0)
  else $error("duplicate moved the expected PSN");
  assert property (@(posedge clk) disable iff (rst)
                   u_commit.decide_valid && u_commit.queue_empty |-> step == 0)
  else $error("RNR moved the expected PSN");

  // one dynamic-state write per cycle at most, and none lost
  assert property (@(posedge clk) disable iff (rst)
                   u_commit.write_pending_reg |-> !u_commit.decide_write)
  else $error("second commit write while one is pending");
  assert property (@(posedge clk) disable iff (rst)
                   u_commit.s3_valid_reg && u_commit.decide_hold |-> !u_commit.s2_valid_reg)
  else $error("packet behind a waiting decision");

endmodule

bind dn_rxp dn_rxp_chk u_chk (.*);
