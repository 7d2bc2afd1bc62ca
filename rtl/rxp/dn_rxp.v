// ----------------------------------------------------------------------------
// dn_rxp.v
// Receive parser, ICRC check and commit stage
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rxp #(
    parameter SRQ_EN = `DN_SRQ_EN
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [  `DN_CFG_W-1:0] cfg,
    output wire                   init_done,
    output wire [`DN_NUM_CNT-1:0] cnt_event,

    // frames from the MAC
    input  wire                  s_axis_rx_tvalid,
    output wire                  s_axis_rx_tready,
    input  wire [`DN_DATA_W-1:0] s_axis_rx_tdata,
    input  wire [`DN_KEEP_W-1:0] s_axis_rx_tkeep,
    input  wire                  s_axis_rx_tlast,
    input  wire                  s_axis_rx_tuser,

    // receive queue producer index, fixed latency 2
    output wire                   m_rqpi_valid,
    input  wire                   m_rqpi_ready,
    output wire [`DN_PIREQ_W-1:0] m_rqpi_data,
    input  wire                   s_rqpi_rsp_valid,
    input  wire [`DN_PIRSP_W-1:0] s_rqpi_rsp_data,

    // context lookup with a short pin
    output wire                    m_rctx_valid,
    input  wire                    m_rctx_ready,
    output wire [`DN_CTXREQ_W-1:0] m_rctx_data,
    input  wire                    s_rctx_rsp_valid,
    input  wire [`DN_CTXRSP_W-1:0] s_rctx_rsp_data,

    // short pin release
    output wire                   m_xunpin_valid,
    output wire [`DN_UNPIN_W-1:0] m_xunpin_data,

    // dynamic context half
    input  wire                                 s_dynfill_valid,
    input  wire [`DN_CSLOT_W+`DN_QPC_DYN_W-1:0] s_dynfill_data,
    input  wire                                 s_dynfill_req,
    input  wire                                 s_dyngather_valid,
    input  wire [              `DN_CSLOT_W-1:0] s_dyngather_data,
    output wire [            `DN_QPC_DYN_W-1:0] m_gather_data,
    output wire [                `DN_CSLOT_W:0] write_held,

    // QP error notice
    input  wire                   s_qperr_valid,
    input  wire [`DN_QPERR_W-1:0] s_qperr_data,
    output wire                   qperr_room,

    // SRQ WQE of a message cut by its QP's error
    output wire                   m_cut_valid,
    input  wire                   m_cut_ready,
    output wire [`DN_RXCUT_W-1:0] m_cut_data,

    // committed requests
    output wire                   m_rxreq_valid,
    input  wire                   m_rxreq_ready,
    output wire [`DN_RXPKT_W-1:0] m_rxreq_data,

    // rkey touch of a parsed request
    output wire                  m_touch_valid,
    output wire [`DN_KREQ_W-1:0] m_touch_data,

    // receive WQE posted behind one just taken
    output wire                    m_rahead_valid,
    output wire [`DN_RAHEAD_W-1:0] m_rahead_data,

    // response packets
    output wire                   m_rxrsp_valid,
    input  wire                   m_rxrsp_ready,
    output wire [`DN_RXPKT_W-1:0] m_rxrsp_data,

    // response events
    output wire                   m_rspev_valid,
    input  wire                   m_rspev_ready,
    output wire [`DN_RSPEV_W-1:0] m_rspev_data,

    // RX buffer row reads
    input  wire                  s_rxrd_resp_valid,
    output wire                  s_rxrd_resp_ready,
    input  wire [`DN_RXRD_W-1:0] s_rxrd_resp_data,
    output wire                  m_rxrd_resp_rsp_valid,
    output wire [`DN_DATA_W-1:0] m_rxrd_resp_rsp_data,
    input  wire                  s_rxrd_rel_valid,
    output wire                  s_rxrd_rel_ready,
    input  wire [`DN_RXRD_W-1:0] s_rxrd_rel_data,
    output wire                  m_rxrd_rel_rsp_valid,
    output wire [`DN_DATA_W-1:0] m_rxrd_rel_rsp_data,

    // packets released
    input wire                    s_rxdone_resp_valid,
    input wire [`DN_RX_PID_W-1:0] s_rxdone_resp_data,
    input wire                    s_rxdone_rel_valid,
    input wire [`DN_RX_PID_W-1:0] s_rxdone_rel_data,

    // duplicate READ or atomic dropped by the responder
    input wire s_dupdrop_valid
);

  // ==========================================================================
  // Buffer budget
  // ==========================================================================
  // Cells kept free for response packets, and for the header cells of
  // requests refused for room
  localparam RESP_RESERVE = 16;
  localparam REFUSE_CELLS = 8;
  localparam LIST_W = `DN_RX_PKT_CELLS * `DN_RX_CELL_W;

  localparam DROP_ICRC = 3'd1;
  localparam DROP_MAC = 3'd2;
  localparam DROP_FORMAT = 3'd3;
  localparam DROP_QP = 3'd4;

  // ==========================================================================
  // Reset sequencing
  // ==========================================================================
  wire alloc_init_done;
  wire commit_init_done;

  assign init_done = alloc_init_done & commit_init_done;

  // ==========================================================================
  // Cell allocator
  // ==========================================================================
  wire                     alloc_valid;
  wire                     alloc_ready;
  wire [`DN_RX_CELL_W-1:0] alloc_cell;
  wire                     free_valid;
  wire [`DN_RX_CELL_W-1:0] free_cell;
  wire [  `DN_RX_CELL_W:0] free_count;

  dn_cell_alloc #(
      .CELLS(`DN_RX_CELLS)
  ) u_cell_alloc (
      .clk        (clk),
      .rst        (rst),
      .init_done  (alloc_init_done),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_cell (alloc_cell),
      .free_valid (free_valid),
      .free_cell  (free_cell),
      .free_count (free_count)
  );

  // ==========================================================================
  // Intake
  // ==========================================================================
  wire                     row_valid;
  wire                     row_ready;
  wire [`DN_RX_CELL_W-1:0] row_cell;
  wire [              1:0] row_slot;
  wire [   `DN_DATA_W-1:0] row_data;
  wire                     list_valid;
  wire [ `DN_RX_PID_W-1:0] list_pid;
  wire [       LIST_W-1:0] list_cells;
  wire [              4:0] list_count;
  wire                     link_valid;
  wire [`DN_RX_CELL_W-1:0] link_cell;
  wire [`DN_RX_CELL_W-1:0] link_next;
  wire                     desc_valid;
  wire [ `DN_RX_PID_W-1:0] desc_pid;
  wire [  `DN_RXPKT_W-1:0] desc_data;
  wire                     start_valid;
  wire [ `DN_RX_PID_W-1:0] start_pid;
  wire [    `DN_QPN_W-1:0] start_qpn;
  wire                     start_response;
  wire                     start_refused;
  wire                     end_valid;
  wire [ `DN_RX_PID_W-1:0] end_pid;
  wire                     end_parked;
  wire [              2:0] end_drop;
  wire                     frame_event;
  wire                     nonroce_event;
  wire                     full_event;

  dn_rxp_ingress #(
      .RESP_RESERVE(RESP_RESERVE),
      .REFUSE_CELLS(REFUSE_CELLS)
  ) u_ingress (
      .clk             (clk),
      .rst             (rst),
      .enable          (init_done),
      .s_axis_rx_tvalid(s_axis_rx_tvalid),
      .s_axis_rx_tready(s_axis_rx_tready),
      .s_axis_rx_tdata (s_axis_rx_tdata),
      .s_axis_rx_tkeep (s_axis_rx_tkeep),
      .s_axis_rx_tlast (s_axis_rx_tlast),
      .s_axis_rx_tuser (s_axis_rx_tuser),
      .cell_available  (alloc_ready),
      .cell_take       (alloc_valid),
      .alloc_cell      (alloc_cell),
      .free_count      (free_count),
      .m_row_valid     (row_valid),
      .m_row_ready     (row_ready),
      .m_row_cell      (row_cell),
      .m_row_slot      (row_slot),
      .m_row_data      (row_data),
      .m_list_valid    (list_valid),
      .m_list_pid      (list_pid),
      .m_list_cells    (list_cells),
      .m_list_count    (list_count),
      .m_link_valid    (link_valid),
      .m_link_cell     (link_cell),
      .m_link_next     (link_next),
      .m_desc_valid    (desc_valid),
      .m_desc_pid      (desc_pid),
      .m_desc_data     (desc_data),
      .m_start_valid   (start_valid),
      .m_start_pid     (start_pid),
      .m_start_qpn     (start_qpn),
      .m_start_response(start_response),
      .m_start_refused (start_refused),
      .m_touch_valid   (m_touch_valid),
      .m_touch_data    (m_touch_data),
      .m_end_valid     (end_valid),
      .m_end_pid       (end_pid),
      .m_end_parked    (end_parked),
      .m_end_drop      (end_drop),
      .frame_event     (frame_event),
      .nonroce_event   (nonroce_event),
      .full_event      (full_event)
  );

  // ==========================================================================
  // Buffer
  // ==========================================================================
  dn_rxp_buffer u_buffer (
      .clk                  (clk),
      .rst                  (rst),
      .enable               (init_done),
      .s_row_valid          (row_valid),
      .s_row_ready          (row_ready),
      .s_row_cell           (row_cell),
      .s_row_slot           (row_slot),
      .s_row_data           (row_data),
      .s_list_valid         (list_valid),
      .s_list_pid           (list_pid),
      .s_list_cells         (list_cells),
      .s_rxrd_resp_valid    (s_rxrd_resp_valid),
      .s_rxrd_resp_ready    (s_rxrd_resp_ready),
      .s_rxrd_resp_data     (s_rxrd_resp_data),
      .m_rxrd_resp_rsp_valid(m_rxrd_resp_rsp_valid),
      .m_rxrd_resp_rsp_data (m_rxrd_resp_rsp_data),
      .s_rxrd_rel_valid     (s_rxrd_rel_valid),
      .s_rxrd_rel_ready     (s_rxrd_rel_ready),
      .s_rxrd_rel_data      (s_rxrd_rel_data),
      .m_rxrd_rel_rsp_valid (m_rxrd_rel_rsp_valid),
      .m_rxrd_rel_rsp_data  (m_rxrd_rel_rsp_data)
  );

  // ==========================================================================
  // Park list before commit
  // ==========================================================================
  wire                    drop_valid;
  wire                    drop_free;
  wire [`DN_RX_PID_W-1:0] drop_pid;
  wire [             2:0] drop_kind;
  wire [`DN_RX_PID_W-1:0] verdict_pid;
  wire                    verdict_checked;
  wire                    verdict_bad;
  wire                    pick_valid;
  wire                    pick_ready;
  wire [`DN_RX_PID_W-1:0] pick_pid;
  wire [   `DN_QPN_W-1:0] pick_qpn;
  wire                    pick_response;
  wire [             1:0] pick_status;
  wire [   `DN_QPS_W-1:0] pick_state;
  wire [ `DN_CSLOT_W-1:0] pick_cslot;
  wire [             2:0] pick_pmtu;
  wire [             7:0] pick_flags;
  wire [  `DN_SRQN_W-1:0] pick_srqn;
  wire [             4:0] pick_min_rnr;
  wire                    pick_refused;
  wire                    pick_checked;
  wire                    pick_bad;

  dn_rxp_window #(
      .ENTRIES(`DN_RX_CELLS),
      .ENTRY_W(`DN_RX_PID_W)
  ) u_window (
      .clk             (clk),
      .rst             (rst),
      .s_start_valid   (start_valid),
      .s_start_pid     (start_pid),
      .s_start_qpn     (start_qpn),
      .s_start_response(start_response),
      .s_start_refused (start_refused),
      .s_end_valid     (end_valid),
      .s_end_pid       (end_pid),
      .s_end_parked    (end_parked),
      .s_end_drop      (end_drop),
      .m_drop_valid    (drop_valid),
      .m_drop_free     (drop_free),
      .m_drop_pid      (drop_pid),
      .m_drop_kind     (drop_kind),
      .verdict_pid     (verdict_pid),
      .verdict_checked (verdict_checked),
      .verdict_bad     (verdict_bad),
      .m_rctx_valid    (m_rctx_valid),
      .m_rctx_ready    (m_rctx_ready),
      .m_rctx_data     (m_rctx_data),
      .s_rctx_rsp_valid(s_rctx_rsp_valid),
      .s_rctx_rsp_data (s_rctx_rsp_data),
      .m_pick_valid    (pick_valid),
      .m_pick_ready    (pick_ready),
      .m_pick_pid      (pick_pid),
      .m_pick_qpn      (pick_qpn),
      .m_pick_response (pick_response),
      .m_pick_status   (pick_status),
      .m_pick_state    (pick_state),
      .m_pick_cslot    (pick_cslot),
      .m_pick_pmtu     (pick_pmtu),
      .m_pick_flags    (pick_flags),
      .m_pick_srqn     (pick_srqn),
      .m_pick_min_rnr  (pick_min_rnr),
      .m_pick_refused  (pick_refused),
      .m_pick_checked  (pick_checked),
      .m_pick_bad      (pick_bad)
  );

  // ==========================================================================
  // Commit
  // ==========================================================================
  wire                    rspdrop_valid;
  wire [`DN_RX_PID_W-1:0] rspdrop_pid;
  wire                    note_valid;
  wire [`DN_RX_PID_W-1:0] note_pid;
  wire                    note_drop;
  wire                    note_unpin;
  wire [ `DN_CSLOT_W-1:0] note_cslot;
  wire                    release_valid;
  wire [ `DN_CSLOT_W-1:0] release_cslot;
  wire                    qp_drop_event;
  wire                    rsp_qp_drop_event;
  wire                    refuse_event;
  wire                    dup_event;
  wire                    seq_nak_event;
  wire                    rnr_event;

  dn_rxp_commit #(
      .SRQ_EN(SRQ_EN)
  ) u_commit (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (commit_init_done),
      .s_desc_valid     (desc_valid),
      .s_desc_pid       (desc_pid),
      .s_desc_data      (desc_data),
      .s_pick_valid     (pick_valid),
      .s_pick_ready     (pick_ready),
      .s_pick_pid       (pick_pid),
      .s_pick_qpn       (pick_qpn),
      .s_pick_response  (pick_response),
      .s_pick_status    (pick_status),
      .s_pick_state     (pick_state),
      .s_pick_cslot     (pick_cslot),
      .s_pick_pmtu      (pick_pmtu),
      .s_pick_flags     (pick_flags),
      .s_pick_srqn      (pick_srqn),
      .s_pick_min_rnr   (pick_min_rnr),
      .s_pick_refused   (pick_refused),
      .s_pick_checked   (pick_checked),
      .s_pick_bad       (pick_bad),
      .m_verdict_pid    (verdict_pid),
      .s_verdict_checked(verdict_checked),
      .s_verdict_bad    (verdict_bad),
      .m_rqpi_valid     (m_rqpi_valid),
      .m_rqpi_ready     (m_rqpi_ready),
      .m_rqpi_data      (m_rqpi_data),
      .s_rqpi_rsp_valid (s_rqpi_rsp_valid),
      .s_rqpi_rsp_data  (s_rqpi_rsp_data),
      .s_dynfill_valid  (s_dynfill_valid),
      .s_dynfill_data   (s_dynfill_data),
      .s_dynfill_req    (s_dynfill_req),
      .s_dyngather_valid(s_dyngather_valid),
      .s_dyngather_data (s_dyngather_data),
      .m_gather_data    (m_gather_data),
      .write_held       (write_held),
      .m_rxreq_valid    (m_rxreq_valid),
      .m_rxreq_ready    (m_rxreq_ready),
      .m_rxreq_data     (m_rxreq_data),
      .m_rahead_valid   (m_rahead_valid),
      .m_rahead_data    (m_rahead_data),
      .s_qperr_valid    (s_qperr_valid),
      .s_qperr_data     (s_qperr_data),
      .qperr_room       (qperr_room),
      .m_cut_valid      (m_cut_valid),
      .m_cut_ready      (m_cut_ready),
      .m_cut_data       (m_cut_data),
      .m_release_valid  (release_valid),
      .m_release_cslot  (release_cslot),
      .m_rspev_valid    (m_rspev_valid),
      .m_rspev_ready    (m_rspev_ready),
      .m_rspev_data     (m_rspev_data),
      .m_rxrsp_valid    (m_rxrsp_valid),
      .m_rxrsp_ready    (m_rxrsp_ready),
      .m_rxrsp_data     (m_rxrsp_data),
      .m_rspdrop_valid  (rspdrop_valid),
      .m_rspdrop_pid    (rspdrop_pid),
      .m_note_valid     (note_valid),
      .m_note_pid       (note_pid),
      .m_note_drop      (note_drop),
      .m_note_unpin     (note_unpin),
      .m_note_cslot     (note_cslot),
      .qp_drop_event    (qp_drop_event),
      .rsp_qp_drop_event(rsp_qp_drop_event),
      .refuse_event     (refuse_event),
      .dup_event        (dup_event),
      .seq_nak_event    (seq_nak_event),
      .rnr_event        (rnr_event)
  );

  // ==========================================================================
  // Release
  // ==========================================================================

  dn_rxp_free u_free (
      .clk                (clk),
      .rst                (rst),
      .s_link_valid       (link_valid),
      .s_link_cell        (link_cell),
      .s_link_next        (link_next),
      .s_list_valid       (list_valid),
      .s_list_pid         (list_pid),
      .s_list_count       (list_count),
      .s_drop_valid       (drop_free),
      .s_drop_pid         (drop_pid),
      .s_note_valid       (note_valid),
      .s_note_pid         (note_pid),
      .s_note_drop        (note_drop),
      .s_note_unpin       (note_unpin),
      .s_note_cslot       (note_cslot),
      .s_rspdrop_valid    (rspdrop_valid),
      .s_rspdrop_pid      (rspdrop_pid),
      .s_release_valid    (release_valid),
      .s_release_cslot    (release_cslot),
      .s_rxdone_resp_valid(s_rxdone_resp_valid),
      .s_rxdone_resp_data (s_rxdone_resp_data),
      .s_rxdone_rel_valid (s_rxdone_rel_valid),
      .s_rxdone_rel_data  (s_rxdone_rel_data),
      .free_valid         (free_valid),
      .free_cell          (free_cell),
      .m_xunpin_valid     (m_xunpin_valid),
      .m_xunpin_data      (m_xunpin_data)
  );

  // ==========================================================================
  // Counters
  // ==========================================================================
  // Several sources can count into one index in the same cycle, so each index
  // keeps a small backlog and pulses once a cycle until it is empty.
  localparam BACKLOG_W = 4;

  wire    [`DN_NUM_CNT*3-1:0] sources;
  reg     [    BACKLOG_W-1:0] backlog_reg              [0:`DN_NUM_CNT-1];
  reg     [  `DN_NUM_CNT-1:0] pulse_reg;
  integer                     index;

  wire                        window_drop = drop_valid;

  function [2:0] slot_sources;
    input a;
    input b;
    input c;
    begin
      slot_sources = {a, b, c};
    end
  endfunction

  genvar counter;
  generate
    for (counter = 0; counter < `DN_NUM_CNT; counter = counter + 1) begin : g_sources
      if (counter == `DN_CNT_RX_FRAMES) begin : g_frames
        assign sources[counter*3+:3] = slot_sources(frame_event, 1'b0, 1'b0);
      end else if (counter == `DN_CNT_RX_ICRC_DROP) begin : g_icrc
        assign sources[counter*3+:3] = slot_sources(
            window_drop & (drop_kind == DROP_ICRC), 1'b0, 1'b0
        );
      end else if (counter == `DN_CNT_RX_MAC_DROP) begin : g_mac
        assign sources[counter*3+:3] = slot_sources(
            window_drop & (drop_kind == DROP_MAC), 1'b0, 1'b0
        );
      end else if (counter == `DN_CNT_RX_NONROCE_DROP) begin : g_nonroce
        assign sources[counter*3+:3] = slot_sources(
            window_drop & (drop_kind == DROP_FORMAT), nonroce_event, 1'b0
        );
      end else if (counter == `DN_CNT_RX_QP_DROP) begin : g_qp
        assign sources[counter*3+:3] = slot_sources(
            window_drop & (drop_kind == DROP_QP), qp_drop_event, rsp_qp_drop_event
        );
      end else if (counter == `DN_CNT_RX_PARK_DROP) begin : g_park
        assign sources[counter*3+:3] = slot_sources(refuse_event, full_event, s_dupdrop_valid);
      end else if (counter == `DN_CNT_RX_DUP) begin : g_dup
        assign sources[counter*3+:3] = slot_sources(dup_event, 1'b0, 1'b0);
      end else if (counter == `DN_CNT_RX_SEQ_NAK) begin : g_seq
        assign sources[counter*3+:3] = slot_sources(seq_nak_event, 1'b0, 1'b0);
      end else if (counter == `DN_CNT_RNR_NAK_SENT) begin : g_rnr
        assign sources[counter*3+:3] = slot_sources(rnr_event, 1'b0, 1'b0);
      end else begin : g_other
        assign sources[counter*3+:3] = 3'd0;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      pulse_reg <= {`DN_NUM_CNT{1'b0}};
      for (index = 0; index < `DN_NUM_CNT; index = index + 1) begin
        backlog_reg[index] <= {BACKLOG_W{1'b0}};
      end
    end else begin
      for (index = 0; index < `DN_NUM_CNT; index = index + 1) begin
        pulse_reg[index] <= (backlog_reg[index] != 0) | (|sources[index*3+:3]);
        backlog_reg[index] <= backlog_reg[index] + sources[index*3] + sources[index*3+1] +
                              sources[index*3+2] -
                              (((backlog_reg[index] != 0) | (|sources[index*3+:3])) ? 4'd1 : 4'd0);
      end
    end
  end

  assign cnt_event = pulse_reg;

endmodule
