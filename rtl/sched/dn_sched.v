// ----------------------------------------------------------------------------
// dn_sched.v
// Transmit scheduler, readiness and class arbitration
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched #(
    parameter CSLOTS     = `DN_CSLOTS,
    parameter PT_ENTRIES = 64,
    parameter PT_RESERVE = 4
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
    input wire                   s_qperr_valid,
    input wire [`DN_QPERR_W-1:0] s_qperr_data,

    // response jobs
    // Response jobs are not staged yet, so nothing of them is read.
    // slang lint_off unused-port
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                    s_rjob_valid,
    output wire                    s_rjob_ready,
    input  wire [  `DN_RJOB_W-1:0] s_rjob_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-port
    output wire                    m_rjdone_valid,
    output wire [`DN_RJDONE_W-1:0] m_rjdone_data,

    // reliability
    output wire                  m_wpsn_valid,
    input  wire                  m_wpsn_ready,
    output wire [`DN_WPSN_W-1:0] m_wpsn_data,
    input  wire                  s_rcmd_valid,
    output wire                  s_rcmd_ready,
    input  wire [`DN_RCMD_W-1:0] s_rcmd_data,

    // cells from the payload buffer
    output wire                      m_alloc_valid,
    input  wire                      m_alloc_ready,
    output wire [   `DN_ALLOC_W-1:0] m_alloc_data,
    input  wire                      s_alloc_rsp_valid,
    input  wire [`DN_ALLOCRSP_W-1:0] s_alloc_rsp_data,
    output wire                      m_dfree_valid,
    input  wire                      m_dfree_ready,
    output wire [    `DN_CELL_W-1:0] m_dfree_data,
    // The response class is not staged yet, so its room is not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `DN_NUM_CLASS:0] class_room
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Internal connections
  // ==========================================================================
  wire [                          7:0] ring_valid;
  wire [`DN_NUM_CLASS*`DN_CSLOT_W-1:0] ring_head;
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
  wire [                `DN_PSN_W-1:0] op_last_psn;
  wire [              `DN_SCONN_W-1:0] op_conn;
  wire                                 rsp_valid;
  wire                                 rsp_ok;
  wire [                 `DN_SQ_W-1:0] rsp_qp;
  wire [                 `DN_SW_W-1:0] rsp_info;
  wire [                 `DN_SP_W-1:0] rsp_first;

  wire                                 use_dec_valid;
  wire [              `DN_WSLOT_W-1:0] use_dec_wslot;
  wire                                 disc_valid;
  wire [              `DN_CSLOT_W-1:0] disc_cslot;
  wire                                 disc_kind;
  wire [                `DN_PSN_W-1:0] disc_psn;
  wire                                 pause_valid;
  wire [              `DN_CSLOT_W-1:0] pause_cslot;
  wire                                 pause_set;

  wire [                          8:0] pt_avail;
  wire [                          5:0] pt_free_entry;
  wire                                 create_valid;
  wire [                          5:0] create_entry;
  wire [              `DN_CSLOT_W-1:0] create_cslot;
  wire [              `DN_WSLOT_W-1:0] create_wslot;
  wire [              `DN_CLASS_W-1:0] create_class;
  wire [                `DN_PSN_W-1:0] create_psn;
  wire [                         13:0] create_bytes;
  wire [                          5:0] create_reads;
  wire [                `DN_PKT_W-1:0] create_desc;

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
      .init_done        (init_done),
      .s_wqev_valid     (s_wqev_valid),
      .s_wqev_ready     (s_wqev_ready),
      .s_wqev_data      (s_wqev_data),
      .s_rcmd_valid     (s_rcmd_valid),
      .s_rcmd_ready     (s_rcmd_ready),
      .s_rcmd_data      (s_rcmd_data),
      .s_qperr_valid    (s_qperr_valid),
      .s_qperr_data     (s_qperr_data),
      .s_dynfill_valid  (s_dynfill_valid),
      .s_dynfill_data   (s_dynfill_data),
      .s_dyngather_valid(s_dyngather_valid),
      .s_dyngather_data (s_dyngather_data),
      .m_gather_data    (m_gather_data),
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
      .op_last_psn      (op_last_psn),
      .op_conn          (op_conn),
      .rsp_valid        (rsp_valid),
      .rsp_ok           (rsp_ok),
      .rsp_qp           (rsp_qp),
      .rsp_info         (rsp_info),
      .rsp_first        (rsp_first),
      .ring_valid       (ring_valid),
      .ring_head        (ring_head),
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
      .pause_set        (pause_set)
  );

  // ==========================================================================
  // Staging
  // ==========================================================================
  dn_sched_stage u_stage (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .ring_valid       (ring_valid),
      .ring_head        (ring_head),
      .ring_pop         (ring_pop),
      .ring_pop_class   (ring_pop_class),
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
      .op_last_psn      (op_last_psn),
      .op_conn          (op_conn),
      .rsp_valid        (rsp_valid),
      .rsp_ok           (rsp_ok),
      .rsp_qp           (rsp_qp),
      .rsp_info         (rsp_info),
      .rsp_first        (rsp_first),
      .m_sctx_valid     (m_sctx_valid),
      .m_sctx_ready     (m_sctx_ready),
      .m_sctx_data      (m_sctx_data),
      .s_sctx_rsp_valid (s_sctx_rsp_valid),
      .s_sctx_rsp_data  (s_sctx_rsp_data),
      .m_swrd_valid     (m_swrd_valid),
      .m_swrd_ready     (m_swrd_ready),
      .m_swrd_data      (m_swrd_data),
      .s_swrd_rsp_valid (s_swrd_rsp_valid),
      .s_swrd_rsp_data  (s_swrd_rsp_data),
      .m_skey_valid     (m_skey_valid),
      .m_skey_ready     (m_skey_ready),
      .m_skey_data      (m_skey_data),
      .s_skey_rsp_valid (s_skey_rsp_valid),
      .s_skey_rsp_data  (s_skey_rsp_data),
      .m_alloc_valid    (m_alloc_valid),
      .m_alloc_ready    (m_alloc_ready),
      .m_alloc_data     (m_alloc_data),
      .s_alloc_rsp_valid(s_alloc_rsp_valid),
      .s_alloc_rsp_data (s_alloc_rsp_data),
      .m_dfree_valid    (stage_dfree_valid),
      .m_dfree_ready    (stage_dfree_ready),
      .m_dfree_data     (stage_dfree_data),
      .m_prd_valid      (m_prd_valid),
      .m_prd_ready      (m_prd_ready),
      .m_prd_data       (m_prd_data),
      .m_wpsn_valid     (m_wpsn_valid),
      .m_wpsn_ready     (m_wpsn_ready),
      .m_wpsn_data      (m_wpsn_data),
      .pt_avail         (pt_avail),
      .pt_free_entry    (pt_free_entry),
      .create_valid     (create_valid),
      .create_entry     (create_entry),
      .create_cslot     (create_cslot),
      .create_wslot     (create_wslot),
      .create_class     (create_class),
      .create_psn       (create_psn),
      .create_bytes     (create_bytes),
      .create_reads     (create_reads),
      .create_desc      (create_desc)
  );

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
      .use_dec_valid  (use_dec_valid),
      .use_dec_wslot  (use_dec_wslot)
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
  // Response jobs
  // ==========================================================================
  assign s_rjob_ready      = 1'b0;
  assign m_rjdone_valid    = 1'b0;
  assign m_rjdone_data     = {`DN_RJDONE_W{1'b0}};

endmodule
