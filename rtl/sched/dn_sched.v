// ----------------------------------------------------------------------------
// dn_sched.v
// Transmit scheduler, readiness and class arbitration
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched #(
    parameter CSLOTS        = `DN_CSLOTS,
    parameter PT_ENTRIES    = 1 << `DN_PT_ENTRY_W,
    parameter PT_RESERVE    = 4,
    parameter RATE_LIMIT_EN = `DN_RATE_LIMIT_EN
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire [`DN_CFG_W-1:0] cfg,
    output wire                 init_done,

    // fetched WQEs
    input  wire                  s_wqev_valid,
    output wire                  s_wqev_ready,
    input  wire [`DN_WQEV_W-1:0] s_wqev_data,

    // WQE bodies
    output wire                   m_swrd_valid,
    input  wire                   m_swrd_ready,
    output wire [`DN_WSLOT_W-1:0] m_swrd_data,
    input  wire                   s_swrd_rsp_valid,
    input  wire [  `DN_WQE_W-1:0] s_swrd_rsp_data,

    // WQE slots freed
    output wire                   m_wfree_valid,
    input  wire                   m_wfree_ready,
    output wire [`DN_WFREE_W-1:0] m_wfree_data,
    output wire [ `DN_CSLOTS-1:0] sending,

    // key checks and translation
    output wire                  m_skey_valid,
    input  wire                  m_skey_ready,
    output wire [`DN_KREQ_W-1:0] m_skey_data,
    input  wire                  s_skey_rsp_valid,
    input  wire [`DN_KRSP_W-1:0] s_skey_rsp_data,

    // payload reads
    output wire                     m_prd_valid,
    input  wire                     m_prd_ready,
    output wire [ `DN_PRDREQ_W-1:0] m_prd_data,
    input  wire                     s_prddone_valid,
    input  wire [`DN_PRDDONE_W-1:0] s_prddone_data,
    input  wire [  `DN_NUM_CLASS:0] prd_room,

    // packet descriptors
    output wire                 m_pkt_valid,
    input  wire                 m_pkt_ready,
    output wire [`DN_PKT_W-1:0] m_pkt_data,

    // context lookups
    output wire                    m_sctx_valid,
    input  wire                    m_sctx_ready,
    output wire [`DN_CTXREQ_W-1:0] m_sctx_data,
    input  wire                    s_sctx_rsp_valid,
    input  wire [`DN_CTXRSP_W-1:0] s_sctx_rsp_data,

    // dynamic context fields
    input  wire                     s_dynfill_valid,
    input  wire [`DN_DYNFILL_W-1:0] s_dynfill_data,
    input  wire                     s_dyngather_valid,
    input  wire [  `DN_CSLOT_W-1:0] s_dyngather_data,
    output wire [            511:0] m_gather_data,

    // QP errors
    input  wire                   s_qperr_valid,
    input  wire [`DN_QPERR_W-1:0] s_qperr_data,
    output wire                   qperr_room,

    // response jobs
    input  wire                    s_rjob_valid,
    output wire                    s_rjob_ready,
    input  wire [  `DN_RJOB_W-1:0] s_rjob_data,
    output wire                    m_rjdone_valid,
    output wire [`DN_RJDONE_W-1:0] m_rjdone_data,
    output wire                    m_rrefuse_valid,
    input  wire                    m_rrefuse_ready,
    output wire [   `DN_QPN_W-1:0] m_rrefuse_data,

    // reliability
    output wire                  m_wpsn_valid,
    input  wire                  m_wpsn_ready,
    output wire [`DN_WPSN_W-1:0] m_wpsn_data,
    input  wire                  s_rcmd_valid,
    output wire                  s_rcmd_ready,
    input  wire [`DN_RCMD_W-1:0] s_rcmd_data,
    output wire                   m_rdfail_valid,
    output wire [`DN_WSLOT_W-1:0] m_rdfail_data,

    // cells from the payload buffer
    output wire                      m_alloc_valid,
    input  wire                      m_alloc_ready,
    output wire [   `DN_ALLOC_W-1:0] m_alloc_data,
    input  wire                      s_alloc_rsp_valid,
    input  wire [`DN_ALLOCRSP_W-1:0] s_alloc_rsp_data,
    output wire                      m_dfree_valid,
    input  wire                      m_dfree_ready,
    output wire [    `DN_CELL_W-1:0] m_dfree_data,
    // The response engine asks for its cells directly, so the response
    // class's room is not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `DN_NUM_CLASS:0] class_room
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Internal connections
  // ==========================================================================
  wire [                          7:0] ring_valid;
  wire [`DN_NUM_CLASS*`DN_CSLOT_W-1:0] ring_head;
  wire [            `DN_NUM_CLASS-1:0] ring_wake;
  wire                                 ring_pop;
  wire [                          2:0] ring_pop_class;

  wire                                 op_valid;
  wire                                 op_ready;
  wire [                `DN_SOP_W-1:0] op_kind;
  wire [              `DN_CSLOT_W-1:0] op_cslot;
  wire [              `DN_WSLOT_W-1:0] op_wslot;
  wire [                          7:0] op_gen;
  wire [                         31:0] op_offset;
  wire [                `DN_PSN_W-1:0] op_psn;
  wire                                 op_done;
  wire                                 op_packet;
  wire                                 op_release;
  wire                                 op_set_error;
  wire                                 op_rd_inc;
  wire [                          7:0] op_ack_count;
  wire                                 op_first_write;
  wire                                 op_front;
  wire [                `DN_PSN_W-1:0] op_last_psn;
  wire [              `DN_SCONN_W-1:0] op_conn;
  wire                                 rsp_valid;
  wire                                 rsp_ok;
  wire [                 `DN_SQ_W-1:0] rsp_qp;
  wire [                 `DN_SW_W-1:0] rsp_info;
  wire [                 `DN_SP_W-1:0] rsp_first;

  wire                                 use_dec_valid;
  wire [              `DN_WSLOT_W-1:0] use_dec_wslot;
  wire                                 sent_valid;
  wire [                          2:0] sent_class;
  wire [                         13:0] sent_bytes;
  wire                                 disc_valid;
  wire [              `DN_CSLOT_W-1:0] disc_cslot;
  wire                                 disc_kind;
  wire [                `DN_PSN_W-1:0] disc_psn;
  wire                                 pause_valid;
  wire [              `DN_CSLOT_W-1:0] pause_cslot;
  wire                                 pause_set;

  wire [                          8:0] pt_avail;
  wire [               `DN_PT_ENTRY_W-1:0] pt_free_entry;
  wire                                 create_valid;
  wire [               `DN_PT_ENTRY_W-1:0] create_entry;
  wire [              `DN_CSLOT_W-1:0] create_cslot;
  wire [              `DN_WSLOT_W-1:0] create_wslot;
  wire [              `DN_CLASS_W-1:0] create_class;
  wire [                `DN_PSN_W-1:0] create_psn;
  wire [                         13:0] create_bytes;
  wire [                          5:0] create_reads;
  wire [                `DN_PKT_W-1:0] create_desc;

  wire                                 req_sctx_valid;
  wire                                 req_sctx_ready;
  wire [             `DN_CTXREQ_W-1:0] req_sctx_data;
  wire                                 req_sctx_rsp_valid;
  wire                                 req_skey_valid;
  wire                                 req_skey_ready;
  wire [               `DN_KREQ_W-1:0] req_skey_data;
  wire                                 req_skey_rsp_valid;
  wire                                 req_alloc_valid;
  wire                                 req_alloc_ready;
  wire [              `DN_ALLOC_W-1:0] req_alloc_data;
  wire                                 req_alloc_rsp_valid;
  wire                                 req_prd_valid;
  wire                                 req_prd_ready;
  wire [             `DN_PRDREQ_W-1:0] req_prd_data;
  wire                                 req_create_valid;
  wire                                 req_create_ready;
  wire [              `DN_CSLOT_W-1:0] req_create_cslot;
  wire [              `DN_WSLOT_W-1:0] req_create_wslot;
  wire [              `DN_CLASS_W-1:0] req_create_class;
  wire [                `DN_PSN_W-1:0] req_create_psn;
  wire [                         13:0] req_create_bytes;
  wire [                          5:0] req_create_reads;
  wire [                `DN_PKT_W-1:0] req_create_desc;

  wire                                 resp_sctx_valid;
  wire                                 resp_sctx_ready;
  wire [             `DN_CTXREQ_W-1:0] resp_sctx_data;
  wire                                 resp_sctx_rsp_valid;
  wire                                 resp_skey_valid;
  wire                                 resp_skey_ready;
  wire [               `DN_KREQ_W-1:0] resp_skey_data;
  wire                                 resp_skey_rsp_valid;
  wire                                 resp_alloc_valid;
  wire                                 resp_alloc_ready;
  wire [              `DN_ALLOC_W-1:0] resp_alloc_data;
  wire                                 resp_alloc_rsp_valid;
  wire                                 resp_prd_valid;
  wire                                 resp_prd_ready;
  wire [             `DN_PRDREQ_W-1:0] resp_prd_data;
  wire                                 resp_create_valid;
  wire                                 resp_create_ready;
  wire [              `DN_CSLOT_W-1:0] resp_create_cslot;
  wire [                          5:0] resp_create_reads;
  wire [                         13:0] resp_create_bytes;
  wire                                 resp_create_job_last;
  wire [            `DN_RRE_IDX_W-1:0] resp_create_rre;
  wire [                `DN_PKT_W-1:0] resp_create_desc;
  wire                                 create_job_last;
  wire [            `DN_RRE_IDX_W-1:0] create_rre;
  wire                                 create_held;
  wire                                 create_discard;
  wire                                 req_create_discard;
  wire                                 pt_hold_valid;
  wire [                          2:0] pt_hold_class;
  wire                                 pt_unhold_valid;
  wire [                          2:0] pt_unhold_class;
  wire                                 pt_drop_valid;
  wire [                          2:0] pt_drop_class;
  wire                                 pt_return_valid;
  wire [                          2:0] pt_return_class;

  wire                                 drop_valid;
  wire                                 drop_ready;
  wire [             `DN_RJDONE_W-1:0] drop_data;
  wire                                 send_rjdone_valid;
  wire [             `DN_RJDONE_W-1:0] send_rjdone_data;

  wire [                          7:0] stage_ring_valid;
  wire                                 stage_ring_pop;
  wire [                          2:0] stage_ring_pop_class;
  wire                                 stage_op_valid;
  wire                                 stage_op_ready;
  wire [                `DN_SOP_W-1:0] stage_op_kind;
  wire [              `DN_CSLOT_W-1:0] stage_op_cslot;
  wire                                 stage_op_release;
  wire                                 stage_op_front;
  // Charges are read only in a build with rate limiters.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                 charge_valid;
  wire [              `DN_CSLOT_W-1:0] charge_cslot;
  wire [                         12:0] charge_pay;
  wire [                          7:0] charge_opcode;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                 qp_init_done;
  wire                                 qp_qperr_room;
  // With rate limiters the tokens come from the limiter, not the per-slot copy.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                        511:0] qp_gather_data;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                                 stage_dfree_valid;
  wire                                 stage_dfree_ready;
  wire [               `DN_CELL_W-1:0] stage_dfree_data;
  wire                                 send_dfree_valid;
  wire                                 send_dfree_ready;
  wire [               `DN_CELL_W-1:0] send_dfree_data;

  // ==========================================================================
  // Per-slot state
  // ==========================================================================
  dn_sched_qp #(
      .CSLOTS(CSLOTS)
  ) u_qp (
      .clk              (clk),
      .rst              (rst),
      .init_done        (qp_init_done),
      .s_wqev_valid     (s_wqev_valid),
      .s_wqev_ready     (s_wqev_ready),
      .s_wqev_data      (s_wqev_data),
      .s_rcmd_valid     (s_rcmd_valid),
      .s_rcmd_ready     (s_rcmd_ready),
      .s_rcmd_data      (s_rcmd_data),
      .s_qperr_valid    (s_qperr_valid),
      .s_qperr_data     (s_qperr_data),
      .qperr_room       (qp_qperr_room),
      .s_dynfill_valid  (s_dynfill_valid),
      .s_dynfill_data   (s_dynfill_data),
      .s_dyngather_valid(s_dyngather_valid),
      .s_dyngather_data (s_dyngather_data),
      .m_gather_data    (qp_gather_data),
      .m_wfree_valid    (m_wfree_valid),
      .m_wfree_ready    (m_wfree_ready),
      .m_wfree_data     (m_wfree_data),
      .op_valid         (op_valid),
      .op_ready         (op_ready),
      .op_kind          (op_kind),
      .op_cslot         (op_cslot),
      .op_wslot         (op_wslot),
      .op_gen           (op_gen),
      .op_offset        (op_offset),
      .op_psn           (op_psn),
      .op_done          (op_done),
      .op_packet        (op_packet),
      .op_release       (op_release),
      .op_set_error     (op_set_error),
      .op_rd_inc        (op_rd_inc),
      .op_ack_count     (op_ack_count),
      .op_first_write   (op_first_write),
      .op_front         (op_front),
      .op_last_psn      (op_last_psn),
      .op_conn          (op_conn),
      .rsp_valid        (rsp_valid),
      .rsp_ok           (rsp_ok),
      .rsp_qp           (rsp_qp),
      .rsp_info         (rsp_info),
      .rsp_first        (rsp_first),
      .ring_valid       (ring_valid),
      .ring_head        (ring_head),
      .ring_wake        (ring_wake),
      .ring_pop         (ring_pop),
      .ring_pop_class   (ring_pop_class),
      .class_room       (class_room[`DN_NUM_CLASS-1:0]),
      .use_dec_valid    (use_dec_valid),
      .use_dec_wslot    (use_dec_wslot),
      .disc_valid       (disc_valid),
      .disc_cslot       (disc_cslot),
      .disc_kind        (disc_kind),
      .disc_psn         (disc_psn),
      .pause_valid      (pause_valid),
      .pause_cslot      (pause_cslot),
      .pause_set        (pause_set),
      .sending          (sending)
  );

  // ==========================================================================
  // Staging
  // ==========================================================================
  dn_sched_stage u_stage (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .ring_valid       (stage_ring_valid),
      .ring_head        (ring_head),
      .ring_wake        (ring_wake),
      .ring_pop         (stage_ring_pop),
      .ring_pop_class   (stage_ring_pop_class),
      .op_valid         (stage_op_valid),
      .op_ready         (stage_op_ready),
      .op_kind          (stage_op_kind),
      .op_cslot         (stage_op_cslot),
      .op_wslot         (op_wslot),
      .op_gen           (op_gen),
      .op_offset        (op_offset),
      .op_psn           (op_psn),
      .op_done          (op_done),
      .op_packet        (op_packet),
      .op_release       (stage_op_release),
      .op_set_error     (op_set_error),
      .op_rd_inc        (op_rd_inc),
      .op_ack_count     (op_ack_count),
      .op_first_write   (op_first_write),
      .op_front         (stage_op_front),
      .op_last_psn      (op_last_psn),
      .op_conn          (op_conn),
      .rsp_valid        (rsp_valid),
      .rsp_ok           (rsp_ok),
      .rsp_qp           (rsp_qp),
      .rsp_info         (rsp_info),
      .rsp_first        (rsp_first),
      .m_sctx_valid     (req_sctx_valid),
      .m_sctx_ready     (req_sctx_ready),
      .m_sctx_data      (req_sctx_data),
      .s_sctx_rsp_valid (req_sctx_rsp_valid),
      .s_sctx_rsp_data  (s_sctx_rsp_data),
      .m_swrd_valid     (m_swrd_valid),
      .m_swrd_ready     (m_swrd_ready),
      .m_swrd_data      (m_swrd_data),
      .s_swrd_rsp_valid (s_swrd_rsp_valid),
      .s_swrd_rsp_data  (s_swrd_rsp_data),
      .m_skey_valid     (req_skey_valid),
      .m_skey_ready     (req_skey_ready),
      .m_skey_data      (req_skey_data),
      .s_skey_rsp_valid (req_skey_rsp_valid),
      .s_skey_rsp_data  (s_skey_rsp_data),
      .m_alloc_valid    (req_alloc_valid),
      .m_alloc_ready    (req_alloc_ready),
      .m_alloc_data     (req_alloc_data),
      .s_alloc_rsp_valid(req_alloc_rsp_valid),
      .s_alloc_rsp_data (s_alloc_rsp_data),
      .m_dfree_valid    (stage_dfree_valid),
      .m_dfree_ready    (stage_dfree_ready),
      .m_dfree_data     (stage_dfree_data),
      .m_prd_valid      (req_prd_valid),
      .m_prd_ready      (req_prd_ready),
      .m_prd_data       (req_prd_data),
      .prd_room         (prd_room[`DN_NUM_CLASS-1:0]),
      .m_wpsn_valid     (m_wpsn_valid),
      .m_wpsn_ready     (m_wpsn_ready),
      .m_wpsn_data      (m_wpsn_data),
      .pt_avail         (pt_avail),
      .pt_hold_valid    (pt_hold_valid),
      .pt_hold_class    (pt_hold_class),
      .pt_unhold_valid  (pt_unhold_valid),
      .pt_unhold_class  (pt_unhold_class),
      .pt_drop_valid    (pt_drop_valid),
      .pt_drop_class    (pt_drop_class),
      .pt_return_valid  (pt_return_valid),
      .pt_return_class  (pt_return_class),
      .create_ready     (req_create_ready),
      .create_entry     (pt_free_entry),
      .create_valid     (req_create_valid),
      .create_cslot     (req_create_cslot),
      .create_wslot     (req_create_wslot),
      .create_class     (req_create_class),
      .create_psn       (req_create_psn),
      .create_bytes     (req_create_bytes),
      .create_reads     (req_create_reads),
      .create_desc      (req_create_desc),
      .create_discard   (req_create_discard),
      .disc_valid       (disc_valid),
      .disc_cslot       (disc_cslot),
      .disc_kind        (disc_kind),
      .disc_psn         (disc_psn),
      .charge_valid     (charge_valid),
      .charge_cslot     (charge_cslot),
      .charge_pay       (charge_pay),
      .charge_opcode    (charge_opcode),
      .sent_valid       (sent_valid),
      .sent_class       (sent_class),
      .sent_bytes       (sent_bytes)
  );

  // ==========================================================================
  // Rate limiters
  // ==========================================================================
  generate
    if (RATE_LIMIT_EN != 0) begin : g_rate
      wire                   wake_valid;
      wire [`DN_CSLOT_W-1:0] wake_cslot;
      wire                   rate_init_done;
      wire [           31:0] gather_tokens;
      wire                   rate_qperr_room;

      dn_sched_rate #(
          .CSLOTS(CSLOTS)
      ) u_rate (
          .clk              (clk),
          .rst              (rst),
          .cfg              (cfg),
          .init_done        (rate_init_done),
          .s_ring_valid     (ring_valid),
          .s_ring_head      (ring_head),
          .m_ring_valid     (stage_ring_valid),
          .stage_pop        (stage_ring_pop),
          .stage_pop_class  (stage_ring_pop_class),
          .ring_pop         (ring_pop),
          .ring_pop_class   (ring_pop_class),
          .charge_valid     (charge_valid),
          .charge_cslot     (charge_cslot),
          .charge_pay       (charge_pay),
          .charge_opcode    (charge_opcode),
          .s_sctx_rsp_valid (req_sctx_rsp_valid),
          .s_sctx_rsp_data  (s_sctx_rsp_data),
          .s_dynfill_valid  (s_dynfill_valid),
          .s_dynfill_data   (s_dynfill_data),
          .s_dyngather_valid(s_dyngather_valid),
          .s_dyngather_data (s_dyngather_data),
          .m_gather_tokens  (gather_tokens),
          .s_qperr_valid    (s_qperr_valid),
          .s_qperr_data     (s_qperr_data),
          .qperr_room       (rate_qperr_room),
          .m_wake_valid     (wake_valid),
          .m_wake_ready     (op_ready),
          .m_wake_cslot     (wake_cslot)
      );

      // A wake puts its QP back in its ring with a requeue, ahead of staging.
      assign op_valid       = wake_valid || stage_op_valid;
      assign stage_op_ready = op_ready && !wake_valid;
      assign op_kind        = wake_valid ? `DN_SOP_REQUEUE : stage_op_kind;
      assign op_cslot       = wake_valid ? wake_cslot : stage_op_cslot;
      assign op_release     = !wake_valid && stage_op_release;
      assign op_front       = !wake_valid && stage_op_front;

      assign init_done      = qp_init_done && rate_init_done;
      assign qperr_room     = qp_qperr_room && rate_qperr_room;
      assign m_gather_data  = {qp_gather_data[511:160],
                               gather_tokens, qp_gather_data[127:0]};
    end else begin : g_no_rate
      assign stage_ring_valid = ring_valid;
      assign ring_pop         = stage_ring_pop;
      assign ring_pop_class   = stage_ring_pop_class;
      assign op_valid         = stage_op_valid;
      assign stage_op_ready   = op_ready;
      assign op_kind          = stage_op_kind;
      assign op_cslot         = stage_op_cslot;
      assign op_release       = stage_op_release;
      assign op_front         = stage_op_front;
      assign init_done        = qp_init_done;
      assign qperr_room       = qp_qperr_room;
      assign m_gather_data    = qp_gather_data;
    end
  endgenerate

  // ==========================================================================
  // Response staging
  // ==========================================================================
  dn_sched_resp u_resp (
      .clk              (clk),
      .rst              (rst),
      .s_rjob_valid     (s_rjob_valid),
      .s_rjob_ready     (s_rjob_ready),
      .s_rjob_data      (s_rjob_data),
      .drop_valid       (drop_valid),
      .drop_data        (drop_data),
      .drop_ready       (drop_ready),
      .m_refuse_valid   (m_rrefuse_valid),
      .m_refuse_ready   (m_rrefuse_ready),
      .m_refuse_qpn     (m_rrefuse_data),
      .m_ctx_valid      (resp_sctx_valid),
      .m_ctx_ready      (resp_sctx_ready),
      .m_ctx_data       (resp_sctx_data),
      .s_ctx_rsp_valid  (resp_sctx_rsp_valid),
      .s_ctx_rsp_data   (s_sctx_rsp_data),
      .m_key_valid      (resp_skey_valid),
      .m_key_ready      (resp_skey_ready),
      .m_key_data       (resp_skey_data),
      .s_key_rsp_valid  (resp_skey_rsp_valid),
      .s_key_rsp_data   (s_skey_rsp_data),
      .m_alloc_valid    (resp_alloc_valid),
      .m_alloc_ready    (resp_alloc_ready),
      .m_alloc_data     (resp_alloc_data),
      .s_alloc_rsp_valid(resp_alloc_rsp_valid),
      .s_alloc_rsp_data (s_alloc_rsp_data),
      .m_prd_valid      (resp_prd_valid),
      .m_prd_ready      (resp_prd_ready),
      .m_prd_data       (resp_prd_data),
      .prd_room         (prd_room[`DN_CLASS_RESP]),
      .pt_room          (pt_avail[`DN_NUM_CLASS]),
      .create_valid     (resp_create_valid),
      .create_ready     (resp_create_ready),
      .create_entry     (pt_free_entry),
      .create_cslot     (resp_create_cslot),
      .create_reads     (resp_create_reads),
      .create_bytes     (resp_create_bytes),
      .create_job_last  (resp_create_job_last),
      .create_rre       (resp_create_rre),
      .create_desc      (resp_create_desc)
  );

  // responses are told apart by tag or class
  assign req_sctx_rsp_valid   = s_sctx_rsp_valid && !s_sctx_rsp_data[`DN_CTXRSP_TAG_TOP];
  assign resp_sctx_rsp_valid  = s_sctx_rsp_valid && s_sctx_rsp_data[`DN_CTXRSP_TAG_TOP];
  assign req_skey_rsp_valid   = s_skey_rsp_valid && !s_skey_rsp_data[`DN_KRSP_TAG_TOP];
  assign resp_skey_rsp_valid  = s_skey_rsp_valid && s_skey_rsp_data[`DN_KRSP_TAG_TOP];
  assign resp_alloc_rsp_valid = s_alloc_rsp_valid &&
                                (s_alloc_rsp_data[`DN_ALLOCRSP_CLASS] == `DN_CLASS_RESP);
  assign req_alloc_rsp_valid  = s_alloc_rsp_valid &&
                                (s_alloc_rsp_data[`DN_ALLOCRSP_CLASS] != `DN_CLASS_RESP);

  dn_sched_mux #(
      .WIDTH(`DN_CTXREQ_W)
  ) u_sctx_mux (
      .clk      (clk),
      .rst      (rst),
      .s_a_valid(req_sctx_valid),
      .s_a_ready(req_sctx_ready),
      .s_a_data (req_sctx_data),
      .s_b_valid(resp_sctx_valid),
      .s_b_ready(resp_sctx_ready),
      .s_b_data (resp_sctx_data),
      .m_valid  (m_sctx_valid),
      .m_ready  (m_sctx_ready),
      .m_data   (m_sctx_data)
  );

  dn_sched_mux #(
      .WIDTH(`DN_KREQ_W)
  ) u_skey_mux (
      .clk      (clk),
      .rst      (rst),
      .s_a_valid(req_skey_valid),
      .s_a_ready(req_skey_ready),
      .s_a_data (req_skey_data),
      .s_b_valid(resp_skey_valid),
      .s_b_ready(resp_skey_ready),
      .s_b_data (resp_skey_data),
      .m_valid  (m_skey_valid),
      .m_ready  (m_skey_ready),
      .m_data   (m_skey_data)
  );

  dn_sched_mux #(
      .WIDTH(`DN_ALLOC_W)
  ) u_alloc_mux (
      .clk      (clk),
      .rst      (rst),
      .s_a_valid(req_alloc_valid),
      .s_a_ready(req_alloc_ready),
      .s_a_data (req_alloc_data),
      .s_b_valid(resp_alloc_valid),
      .s_b_ready(resp_alloc_ready),
      .s_b_data (resp_alloc_data),
      .m_valid  (m_alloc_valid),
      .m_ready  (m_alloc_ready),
      .m_data   (m_alloc_data)
  );

  dn_sched_mux #(
      .WIDTH(`DN_PRDREQ_W)
  ) u_prd_mux (
      .clk      (clk),
      .rst      (rst),
      .s_a_valid(req_prd_valid),
      .s_a_ready(req_prd_ready),
      .s_a_data (req_prd_data),
      .s_b_valid(resp_prd_valid),
      .s_b_ready(resp_prd_ready),
      .s_b_data (resp_prd_data),
      .m_valid  (m_prd_valid),
      .m_ready  (m_prd_ready),
      .m_data   (m_prd_data)
  );

  // ==========================================================================
  // Packet creation
  // ==========================================================================
  localparam CREATE_W = `DN_CSLOT_W + `DN_WSLOT_W + `DN_CLASS_W + `DN_PSN_W + 14 + 6 + `DN_PKT_W + 1 +
                      `DN_RRE_IDX_W + 2;

  wire [CREATE_W-1:0] req_create_bundle = {
    req_create_cslot,
    req_create_wslot,
    req_create_class,
    req_create_psn,
    req_create_bytes,
    req_create_reads,
    req_create_desc,
    1'b0,
    {`DN_RRE_IDX_W{1'b0}},
    1'b1,
    req_create_discard
  };
  wire [CREATE_W-1:0] resp_create_bundle = {
    resp_create_cslot,
    {`DN_WSLOT_W{1'b0}},
    `DN_CLASS_RESP,
    resp_create_desc[`DN_PKT_PSN],
    resp_create_bytes,
    resp_create_reads,
    resp_create_desc,
    resp_create_job_last,
    resp_create_rre,
    1'b0,
    1'b0
  };
  wire [CREATE_W-1:0] create_bundle;

  dn_sched_mux #(
      .WIDTH(CREATE_W)
  ) u_create_mux (
      .clk      (clk),
      .rst      (rst),
      .s_a_valid(req_create_valid),
      .s_a_ready(req_create_ready),
      .s_a_data (req_create_bundle),
      .s_b_valid(resp_create_valid),
      .s_b_ready(resp_create_ready),
      .s_b_data (resp_create_bundle),
      .m_valid  (create_valid),
      .m_ready  (1'b1),
      .m_data   (create_bundle)
  );

  assign {
    create_cslot,
    create_wslot,
    create_class,
    create_psn,
    create_bytes,
    create_reads,
    create_desc,
    create_job_last,
    create_rre,
    create_held,
    create_discard
  } = create_bundle;
  assign create_entry = pt_free_entry;

  // ==========================================================================
  // Packet table and arbitration
  // ==========================================================================
  dn_sched_send #(
      .PT_ENTRIES(PT_ENTRIES),
      .PT_RESERVE(PT_RESERVE)
  ) u_send (
      .clk            (clk),
      .rst            (rst),
      .cfg            (cfg),
      .pt_avail       (pt_avail),
      .pt_free_entry  (pt_free_entry),
      .create_valid   (create_valid),
      .create_entry   (create_entry),
      .create_cslot   (create_cslot),
      .create_wslot   (create_wslot),
      .create_class   (create_class),
      .create_psn     (create_psn),
      .create_bytes   (create_bytes),
      .create_reads   (create_reads),
      .create_desc    (create_desc),
      .create_job_last(create_job_last),
      .create_rre     (create_rre),
      .create_held    (create_held),
      .create_discard (create_discard),
      .hold_valid     (pt_hold_valid),
      .hold_class     (pt_hold_class),
      .unhold_valid   (pt_unhold_valid),
      .unhold_class   (pt_unhold_class),
      .drop_valid     (pt_drop_valid),
      .drop_class     (pt_drop_class),
      .return_valid   (pt_return_valid),
      .return_class   (pt_return_class),
      .s_prddone_valid(s_prddone_valid),
      .s_prddone_data (s_prddone_data),
      .disc_valid     (disc_valid),
      .disc_cslot     (disc_cslot),
      .disc_kind      (disc_kind),
      .disc_psn       (disc_psn),
      .pause_valid    (pause_valid),
      .pause_cslot    (pause_cslot),
      .pause_set      (pause_set),
      .m_pkt_valid    (m_pkt_valid),
      .m_pkt_ready    (m_pkt_ready),
      .m_pkt_data     (m_pkt_data),
      .m_dfree_valid  (send_dfree_valid),
      .m_dfree_ready  (send_dfree_ready),
      .m_dfree_data   (send_dfree_data),
      .m_rjdone_valid (send_rjdone_valid),
      .m_rjdone_data  (send_rjdone_data),
      .use_dec_valid  (use_dec_valid),
      .use_dec_wslot  (use_dec_wslot),
      .sent_valid     (sent_valid),
      .sent_class     (sent_class),
      .sent_bytes     (sent_bytes),
      .rdfail_valid   (m_rdfail_valid),
      .rdfail_wslot   (m_rdfail_data)
  );

  // ==========================================================================
  // Discarded cells
  // ==========================================================================
  // The owner holds the port until its cell is taken, so the data never
  // changes under a valid.
  reg owner_send_reg;
  wire owner_send = (send_dfree_valid && !stage_dfree_valid) || (owner_send_reg && send_dfree_valid);

  always @(posedge clk) begin
    if (rst) begin
      owner_send_reg <= 1'b0;
    end else begin
      owner_send_reg <= owner_send && !m_dfree_ready;
    end
  end

  assign m_dfree_valid     = owner_send ? send_dfree_valid : stage_dfree_valid;
  assign m_dfree_data      = owner_send ? send_dfree_data : stage_dfree_data;
  assign send_dfree_ready  = owner_send && m_dfree_ready;
  assign stage_dfree_ready = !owner_send && m_dfree_ready;

  // ==========================================================================
  // Response job notices
  // ==========================================================================
  // A job handed to the builder goes first, and a job dropped without a
  // context waits a cycle.
  assign drop_ready     = !send_rjdone_valid;
  assign m_rjdone_valid = send_rjdone_valid || drop_valid;
  assign m_rjdone_data  = send_rjdone_valid ? send_rjdone_data : drop_data;

endmodule
