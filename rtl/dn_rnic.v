// ----------------------------------------------------------------------------
// dn_rnic.v
// RoCEv2 RC transport engine top level
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rnic #(
    parameter ATOMIC_EN     = `DN_ATOMIC_EN,
    parameter SRQ_EN        = `DN_SRQ_EN,
    parameter RATE_LIMIT_EN = `DN_RATE_LIMIT_EN
) (
    input  wire                       clk,
    input  wire                       rst,

    // register port
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [`DN_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    input  wire [`DN_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                3:0] s_axil_wstrb,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    output wire [                1:0] s_axil_bresp,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    input  wire [`DN_AXIL_ADDR_W-1:0] s_axil_araddr,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,
    output wire [`DN_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,

    // host memory
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [  `DN_AXI_ID_W-1:0]  m_axi_awid,
    output wire [   `DN_HADDR_W-1:0]  m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    output wire [    `DN_DATA_W-1:0]  m_axi_wdata,
    output wire [    `DN_KEEP_W-1:0]  m_axi_wstrb,
    output wire                       m_axi_wlast,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    input  wire [  `DN_AXI_ID_W-1:0]  m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `DN_AXI_ID_W-1:0]  m_axi_arid,
    output wire [   `DN_HADDR_W-1:0]  m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `DN_AXI_ID_W-1:0]  m_axi_rid,
    input  wire [    `DN_DATA_W-1:0]  m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,

    // frames to the MAC
    output wire                       m_axis_tx_tvalid,
    input  wire                       m_axis_tx_tready,
    output wire [    `DN_DATA_W-1:0]  m_axis_tx_tdata,
    output wire [    `DN_KEEP_W-1:0]  m_axis_tx_tkeep,
    output wire                       m_axis_tx_tlast,

    // frames from the MAC
    input  wire                       s_axis_rx_tvalid,
    output wire                       s_axis_rx_tready,
    input  wire [    `DN_DATA_W-1:0]  s_axis_rx_tdata,
    input  wire [    `DN_KEEP_W-1:0]  s_axis_rx_tkeep,
    input  wire                       s_axis_rx_tlast,
    input  wire                       s_axis_rx_tuser
);

  // ==========================================================================
  // Shared signals
  // ==========================================================================
  wire [        `DN_CFG_W-1:0] cfg;
  wire [      `DN_NUM_CNT-1:0] cnt_event;
  wire [      `DN_NUM_CNT-1:0] cnt_build;
  wire [      `DN_NUM_CNT-1:0] cnt_dma;
  wire [      `DN_NUM_CNT-1:0] cnt_rxp;
  wire [      `DN_NUM_CNT-1:0] cnt_rel;
  wire [      `DN_NUM_CNT-1:0] cnt_cqe;
  wire [    `DN_WRNUM_W-1:0]   wr_issued;
  wire [    `DN_WRNUM_W-1:0]   wr_done;

  wire init_done_db;
  wire init_done_qpc;
  wire init_done_wqe;
  wire init_done_key;
  wire init_done_sched;
  wire init_done_pbuf;
  wire init_done_dma;
  wire init_done_build;
  wire init_done_rxp;
  wire init_done_resp;
  wire init_done_rel;
  wire init_done_cqe;
  wire engine_init_done;

  assign engine_init_done = init_done_db & init_done_qpc & init_done_wqe & init_done_key &
                            init_done_sched & init_done_pbuf & init_done_dma & init_done_build &
                            init_done_rxp & init_done_resp & init_done_rel & init_done_cqe;

  // The receive stream opens only when every unit is initialized, and closes
  // for good after a fatal error. Its valid is masked with the ready, so the
  // parser takes a beat exactly when the port does.
  wire fatal;
  wire rx_open;
  wire rx_tvalid;
  wire rx_tready;

  assign rx_open          = engine_init_done & ~fatal & ~rst;
  assign rx_tvalid        = s_axis_rx_tvalid & rx_open;
  assign s_axis_rx_tready = rx_tready & rx_open;

  // Every counter index has one driver, so an OR merges the pulses.
  assign cnt_event = cnt_build | cnt_dma | cnt_rxp | cnt_rel | cnt_cqe;

  // commands
  wire                          cmd_valid;
  wire [         `DN_CMD_W-1:0] cmd_data;
  wire [     `DN_CMD_UNITS-1:0] cmd_done;
  wire [   8*`DN_CMD_UNITS-1:0] cmd_status;

  // ==========================================================================
  // Channels
  // ==========================================================================
  // doorbells
  wire                          dbell_valid;
  wire                          dbell_ready;
  wire [       `DN_DBELL_W-1:0] dbell_data;
  wire                          cqdb_valid;
  wire                          cqdb_ready;
  wire [        `DN_CQDB_W-1:0] cqdb_data;
  wire                          act_valid;
  wire                          act_ready;
  wire [         `DN_ACT_W-1:0] act_data;
  wire                          actreq_valid;
  wire                          actreq_ready;
  wire [      `DN_ACTREQ_W-1:0] actreq_data;
  wire                          rqpi_valid;
  wire                          rqpi_ready;
  wire [       `DN_PIREQ_W-1:0] rqpi_data;
  wire                          rqpi_rsp_valid;
  wire [       `DN_PIRSP_W-1:0] rqpi_rsp_data;
  wire                          rqflush_valid;
  wire                          rqflush_ready;
  wire [        `DN_RQFL_W-1:0] rqflush_data;
  wire                          rqnote_valid;
  wire                          rqnote_ready;
  wire [      `DN_RQNOTE_W-1:0] rqnote_data;

  // interrupt vectors
  wire                          vec_valid;
  wire                          vec_ready;
  wire [          `DN_VEC_W-1:0] vec_data;
  wire                          vec_rsp_valid;
  wire [       `DN_VECRSP_W-1:0] vec_rsp_data;

  // context lookups
  wire                          wctx_valid;
  wire                          wctx_ready;
  wire [      `DN_CTXREQ_W-1:0] wctx_data;
  wire                          wctx_rsp_valid;
  wire [      `DN_CTXRSP_W-1:0] wctx_rsp_data;
  wire                          sctx_valid;
  wire                          sctx_ready;
  wire [      `DN_CTXREQ_W-1:0] sctx_data;
  wire                          sctx_rsp_valid;
  wire [      `DN_CTXRSP_W-1:0] sctx_rsp_data;
  wire                          rctx_valid;
  wire                          rctx_ready;
  wire [      `DN_CTXREQ_W-1:0] rctx_data;
  wire                          rctx_rsp_valid;
  wire [      `DN_CTXRSP_W-1:0] rctx_rsp_data;
  wire                          cctx_valid;
  wire                          cctx_ready;
  wire [      `DN_CTXREQ_W-1:0] cctx_data;
  wire                          cctx_rsp_valid;
  wire [      `DN_CTXRSP_W-1:0] cctx_rsp_data;

  // pin releases
  wire                          wunpin_valid;
  wire [       `DN_UNPIN_W-1:0] wunpin_data;
  wire                          bunpin_valid;
  wire [       `DN_UNPIN_W-1:0] bunpin_data;
  wire                          sent_valid;
  wire [        `DN_SENT_W-1:0] sent_data;
  wire                          xunpin_valid;
  wire [       `DN_UNPIN_W-1:0] xunpin_data;
  wire                          punpin_valid;
  wire [       `DN_UNPIN_W-1:0] punpin_data;
  wire                          cunpin_valid;
  wire [       `DN_UNPIN_W-1:0] cunpin_data;

  // connection segment reads
  wire                          bconn_valid;
  wire                          bconn_ready;
  wire [     `DN_SLOTREQ_W-1:0] bconn_data;
  wire                          bconn_rsp_valid;
  wire [     `DN_QPC_CONN_W-1:0] bconn_rsp_data;
  wire                          rconn_valid;
  wire                          rconn_ready;
  wire [     `DN_SLOTREQ_W-1:0] rconn_data;
  wire                          rconn_rsp_valid;
  wire [     `DN_QPC_CONN_W-1:0] rconn_rsp_data;

  // dynamic state scatter and gather
  wire                          dynfill_valid;
  wire [     `DN_DYNFILL_W-1:0] dynfill_data;
  wire                          dynfill_req;
  wire                          dyngather_valid;
  wire [     `DN_SLOTREQ_W-1:0] dyngather_data;
  wire [      `DN_QPC_DYN_W-1:0] gather_wqe_data;
  wire [      `DN_QPC_DYN_W-1:0] gather_sched_data;
  wire [      `DN_QPC_DYN_W-1:0] gather_rel_data;
  wire [      `DN_QPC_DYN_W-1:0] gather_rxp_data;
  wire [      `DN_QPC_DYN_W-1:0] gather_data;
  wire [          `DN_CSLOT_W:0] commit_held;

  // Each owner returns zeros outside its own fields, so an OR assembles the line.
  assign gather_data = gather_wqe_data | gather_sched_data | gather_rel_data | gather_rxp_data;

  // QP state and errors
  wire                          qpst_valid;
  wire                          qpst_ready;
  wire [        `DN_QPST_W-1:0] qpst_data;
  wire                          qperr_valid;
  wire [       `DN_QPERR_W-1:0] qperr_data;
  // room in the notice queue of every unit that queues notices
  wire                          qperr_room_db;
  wire                          qperr_room_sched;
  wire                          qperr_room_rxp;
  wire                          qperr_room_resp;
  wire                          qperr_room_rel;

  // WQEs
  wire                          wqev_valid;
  wire                          wqev_ready;
  wire [        `DN_WQEV_W-1:0] wqev_data;
  wire                          swrd_valid;
  wire                          swrd_ready;
  wire [      `DN_WRDREQ_W-1:0] swrd_data;
  wire                          swrd_rsp_valid;
  wire [         `DN_WQE_W-1:0] swrd_rsp_data;
  wire                          lwrd_valid;
  wire                          lwrd_ready;
  wire [      `DN_WRDREQ_W-1:0] lwrd_data;
  wire                          lwrd_rsp_valid;
  wire [         `DN_WQE_W-1:0] lwrd_rsp_data;
  wire                          wfree_valid;
  wire                          wfree_ready;
  wire [       `DN_WFREE_W-1:0] wfree_data;
  wire [     `DN_NUM_CLASS-1:0] wqe_short;
  wire [        `DN_CSLOTS-1:0] sched_sending;

  // key checks
  wire                          skey_valid;
  wire                          skey_ready;
  wire [        `DN_KREQ_W-1:0] skey_data;
  wire                          skey_rsp_valid;
  wire [        `DN_KRSP_W-1:0] skey_rsp_data;
  wire                          pkey_valid;
  wire                          pkey_ready;
  wire [        `DN_KREQ_W-1:0] pkey_data;
  wire                          pkey_rsp_valid;
  wire [        `DN_KRSP_W-1:0] pkey_rsp_data;
  wire                          lkey_valid;
  wire                          lkey_ready;
  wire [        `DN_KREQ_W-1:0] lkey_data;
  wire                          lkey_rsp_valid;
  wire [        `DN_KRSP_W-1:0] lkey_rsp_data;

  // host reads
  wire                          keyrd_valid;
  wire                          keyrd_ready;
  wire [       `DN_RDREQ_W-1:0] keyrd_data;
  wire                          keyrd_rsp_valid;
  wire [       `DN_RDDAT_W-1:0] keyrd_rsp_data;
  wire                          ctxrd_valid;
  wire                          ctxrd_ready;
  wire [       `DN_RDREQ_W-1:0] ctxrd_data;
  wire                          ctxrd_rsp_valid;
  wire [       `DN_RDDAT_W-1:0] ctxrd_rsp_data;
  wire                          wqerd_valid;
  wire                          wqerd_ready;
  wire [       `DN_RDREQ_W-1:0] wqerd_data;
  wire                          wqerd_rsp_valid;
  wire [       `DN_RDDAT_W-1:0] wqerd_rsp_data;
  wire                          rsprd_valid;
  wire                          rsprd_ready;
  wire [       `DN_RDREQ_W-1:0] rsprd_data;
  wire                          rsprd_rsp_valid;
  wire [       `DN_RDDAT_W-1:0] rsprd_rsp_data;

  // payload reads
  wire                          prd_valid;
  wire                          prd_ready;
  wire [     `DN_PRDREQ_W-1:0]  prd_data;
  wire                          prddone_valid;
  wire [    `DN_PRDDONE_W-1:0]  prddone_data;
  wire                          prow_valid;
  wire [        `DN_PROW_W-1:0] prow_data;
  wire [       `DN_NUM_CLASS:0]  prd_room;

  // host writes
  wire                          ctxwr_valid;
  wire                          ctxwr_ready;
  wire [      `DN_WRBEAT_W-1:0] ctxwr_data;
  wire                          ctxwr_rsp_valid;
  wire [      `DN_WRDONE_W-1:0] ctxwr_rsp_data;
  wire                          rspwr_valid;
  wire                          rspwr_ready;
  wire [      `DN_WRBEAT_W-1:0] rspwr_data;
  wire                          rspwr_rsp_valid;
  wire [      `DN_WRDONE_W-1:0] rspwr_rsp_data;
  wire                          relwr_valid;
  wire                          relwr_ready;
  wire [      `DN_WRBEAT_W-1:0] relwr_data;
  wire                          relwr_rsp_valid;
  wire [      `DN_WRDONE_W-1:0] relwr_rsp_data;
  wire                          cqewr_valid;
  wire                          cqewr_ready;
  wire [      `DN_WRBEAT_W-1:0] cqewr_data;
  wire                          cqewr_rsp_valid;
  wire [      `DN_WRDONE_W-1:0] cqewr_rsp_data;
  wire                          dmaerr_valid;
  wire                          dmaerr_ready;
  wire [      `DN_DMAERR_W-1:0] dmaerr_data;

  // packets and payload rows
  wire                          pkt_valid;
  wire                          pkt_ready;
  wire [         `DN_PKT_W-1:0] pkt_data;
  wire                          pbrd_frame_room;
  wire                          pbrd_valid;
  wire                          pbrd_ready;
  wire [        `DN_PBRD_W-1:0] pbrd_data;
  wire                          pbrd_rsp_valid;
  wire [        `DN_DATA_W-1:0] pbrd_rsp_data;
  wire                          pbfree_valid;
  wire [      `DN_PBFREE_W-1:0] pbfree_data;

  // receive path
  wire                          rahead_valid;
  wire [      `DN_RAHEAD_W-1:0] rahead_data;
  wire                          rxcut_valid;
  wire                          rxcut_ready;
  wire [       `DN_RXCUT_W-1:0] rxcut_data;
  wire                          ktouch_valid;
  wire [        `DN_KREQ_W-1:0] ktouch_data;
  wire                          wtouch_valid;
  wire [        `DN_KREQ_W-1:0] wtouch_data;
  wire                          rxreq_valid;
  wire                          rxreq_ready;
  wire [       `DN_RXPKT_W-1:0] rxreq_data;
  wire                          rxrsp_valid;
  wire                          rxrsp_ready;
  wire [       `DN_RXPKT_W-1:0] rxrsp_data;
  wire                          rspev_valid;
  wire                          rspev_ready;
  wire [       `DN_RSPEV_W-1:0] rspev_data;
  wire                          rxrd_resp_valid;
  wire                          rxrd_resp_ready;
  wire [        `DN_RXRD_W-1:0] rxrd_resp_data;
  wire                          rxrd_resp_rsp_valid;
  wire [        `DN_DATA_W-1:0] rxrd_resp_rsp_data;
  wire                          rxrd_rel_valid;
  wire                          rxrd_rel_ready;
  wire [        `DN_RXRD_W-1:0] rxrd_rel_data;
  wire                          rxrd_rel_rsp_valid;
  wire [        `DN_DATA_W-1:0] rxrd_rel_rsp_data;
  wire                          rxdone_resp_valid;
  wire [      `DN_RXDONE_W-1:0] rxdone_resp_data;
  wire                          rxdone_rel_valid;
  wire [      `DN_RXDONE_W-1:0] rxdone_rel_data;

  // responses
  wire                          rjob_valid;
  wire                          rjob_ready;
  wire [        `DN_RJOB_W-1:0] rjob_data;
  wire                          rjdone_valid;
  wire [      `DN_RJDONE_W-1:0] rjdone_data;
  wire                          rrefuse_valid;
  wire                          rrefuse_ready;
  wire [         `DN_QPN_W-1:0] rrefuse_data;
  wire                          rspknown_valid;
  wire [         `DN_QPN_W-1:0] rspknown_data;
  wire                          dupdrop_valid;

  // payload cell admission
  wire                          alloc_valid;
  wire                          alloc_ready;
  wire [       `DN_ALLOC_W-1:0] alloc_data;
  wire                          alloc_rsp_valid;
  wire [    `DN_ALLOCRSP_W-1:0] alloc_rsp_data;
  wire                          dfree_valid;
  wire                          dfree_ready;
  wire [        `DN_CELL_W-1:0] dfree_data;

  // reliability
  wire                          wpsn_valid;
  wire                          wpsn_ready;
  wire [        `DN_WPSN_W-1:0] wpsn_data;
  wire                          rcmd_valid;
  wire                          rcmd_ready;
  wire [        `DN_RCMD_W-1:0] rcmd_data;
  wire                          rdfail_valid;
  wire [       `DN_WSLOT_W-1:0] rdfail_wslot;

  // completions and errors
  wire                          scpl_valid;
  wire                          scpl_ready;
  wire [         `DN_CPL_W-1:0] scpl_data;
  wire                          rcpl_valid;
  wire                          rcpl_ready;
  wire [         `DN_CPL_W-1:0] rcpl_data;
  wire                          relerr_valid;
  wire                          relerr_ready;
  wire [         `DN_CPL_W-1:0] relerr_data;
  wire                          rsperr_valid;
  wire                          rsperr_ready;
  wire [         `DN_CPL_W-1:0] rsperr_data;

  // ==========================================================================
  // Register file
  // ==========================================================================
  dn_csr #(
      .SRQ_EN(SRQ_EN)
  ) u_csr (
      .clk             (clk),
      .rst             (rst),
      .engine_init_done(engine_init_done),
      .fatal           (fatal),
      .cfg             (cfg),
      .cnt_event       (cnt_event),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .m_dbell_valid   (dbell_valid),
      .m_dbell_ready   (dbell_ready),
      .m_dbell_data    (dbell_data),
      .m_cqdb_valid    (cqdb_valid),
      .m_cqdb_ready    (cqdb_ready),
      .m_cqdb_data     (cqdb_data),
      .m_cmd_valid     (cmd_valid),
      .m_cmd_data      (cmd_data),
      .cmd_done        (cmd_done),
      .cmd_status      (cmd_status),
      .s_vec_valid     (vec_valid),
      .s_vec_ready     (vec_ready),
      .s_vec_data      (vec_data),
      .m_vec_rsp_valid (vec_rsp_valid),
      .m_vec_rsp_data  (vec_rsp_data)
  );

  // ==========================================================================
  // Doorbell and send-queue manager
  // ==========================================================================
  dn_db u_db (
      .clk             (clk),
      .rst             (rst),
      .cfg             (cfg),
      .init_done       (init_done_db),
      .s_dbell_valid   (dbell_valid),
      .s_dbell_ready   (dbell_ready),
      .s_dbell_data    (dbell_data),
      .m_act_valid     (act_valid),
      .m_act_ready     (act_ready),
      .m_act_data      (act_data),
      .s_actreq_valid  (actreq_valid),
      .s_actreq_ready  (actreq_ready),
      .s_actreq_data   (actreq_data),
      .s_rqpi_valid    (rqpi_valid),
      .s_rqpi_ready    (rqpi_ready),
      .s_rqpi_data     (rqpi_data),
      .m_rqpi_rsp_valid(rqpi_rsp_valid),
      .m_rqpi_rsp_data (rqpi_rsp_data),
      .m_rqflush_valid (rqflush_valid),
      .m_rqflush_ready (rqflush_ready),
      .m_rqflush_data  (rqflush_data),
      .s_rqnote_valid  (rqnote_valid),
      .s_rqnote_ready  (rqnote_ready),
      .s_rqnote_data   (rqnote_data),
      .s_qperr_valid   (qperr_valid),
      .s_qperr_data    (qperr_data),
      .qperr_room      (qperr_room_db),
      .s_cmd_valid     (cmd_valid),
      .s_cmd_data      (cmd_data),
      .cmd_done        (cmd_done[`DN_CMDU_DB]),
      .cmd_status      (cmd_status[8*`DN_CMDU_DB+:8]),
      .qpc_cmd_done    (cmd_done[`DN_CMDU_QPC]),
      .qpc_cmd_status  (cmd_status[8*`DN_CMDU_QPC+:8]),
      .resp_cmd_done   (cmd_done[`DN_CMDU_RESP]),
      .resp_cmd_status (cmd_status[8*`DN_CMDU_RESP+:8])
  );

  // ==========================================================================
  // QP context cache
  // ==========================================================================
  dn_qpc u_qpc (
      .clk                (clk),
      .rst                (rst),
      .cfg                (cfg),
      .init_done          (init_done_qpc),
      .s_cmd_valid        (cmd_valid),
      .s_cmd_data         (cmd_data),
      .cmd_done           (cmd_done[`DN_CMDU_QPC]),
      .cmd_status         (cmd_status[8*`DN_CMDU_QPC+:8]),
      .s_wctx_valid       (wctx_valid),
      .s_wctx_ready       (wctx_ready),
      .s_wctx_data        (wctx_data),
      .m_wctx_rsp_valid   (wctx_rsp_valid),
      .m_wctx_rsp_data    (wctx_rsp_data),
      .s_sctx_valid       (sctx_valid),
      .s_sctx_ready       (sctx_ready),
      .s_sctx_data        (sctx_data),
      .m_sctx_rsp_valid   (sctx_rsp_valid),
      .m_sctx_rsp_data    (sctx_rsp_data),
      .s_rctx_valid       (rctx_valid),
      .s_rctx_ready       (rctx_ready),
      .s_rctx_data        (rctx_data),
      .m_rctx_rsp_valid   (rctx_rsp_valid),
      .m_rctx_rsp_data    (rctx_rsp_data),
      .s_cctx_valid       (cctx_valid),
      .s_cctx_ready       (cctx_ready),
      .s_cctx_data        (cctx_data),
      .m_cctx_rsp_valid   (cctx_rsp_valid),
      .m_cctx_rsp_data    (cctx_rsp_data),
      .s_wunpin_valid     (wunpin_valid),
      .s_wunpin_data      (wunpin_data),
      .s_bunpin_valid     (bunpin_valid),
      .s_bunpin_data      (bunpin_data),
      .s_xunpin_valid     (xunpin_valid),
      .s_xunpin_data      (xunpin_data),
      .s_punpin_valid     (punpin_valid),
      .s_punpin_data      (punpin_data),
      .s_cunpin_valid     (cunpin_valid),
      .s_cunpin_data      (cunpin_data),
      .s_bconn_valid      (bconn_valid),
      .s_bconn_ready      (bconn_ready),
      .s_bconn_data       (bconn_data),
      .m_bconn_rsp_valid  (bconn_rsp_valid),
      .m_bconn_rsp_data   (bconn_rsp_data),
      .s_rconn_valid      (rconn_valid),
      .s_rconn_ready      (rconn_ready),
      .s_rconn_data       (rconn_data),
      .m_rconn_rsp_valid  (rconn_rsp_valid),
      .m_rconn_rsp_data   (rconn_rsp_data),
      .m_dynfill_valid    (dynfill_valid),
      .m_dynfill_data     (dynfill_data),
      .m_dynfill_req      (dynfill_req),
      .m_dyngather_valid  (dyngather_valid),
      .m_dyngather_data   (dyngather_data),
      .s_gather_data      (gather_data),
      .commit_held        (commit_held),
      .s_qpst_valid       (qpst_valid),
      .s_qpst_ready       (qpst_ready),
      .s_qpst_data        (qpst_data),
      .m_ctxrd_valid      (ctxrd_valid),
      .m_ctxrd_ready      (ctxrd_ready),
      .m_ctxrd_data       (ctxrd_data),
      .s_ctxrd_rsp_valid  (ctxrd_rsp_valid),
      .s_ctxrd_rsp_data   (ctxrd_rsp_data),
      .m_ctxwr_valid      (ctxwr_valid),
      .m_ctxwr_ready      (ctxwr_ready),
      .m_ctxwr_data       (ctxwr_data),
      .s_ctxwr_rsp_valid  (ctxwr_rsp_valid),
      .s_ctxwr_rsp_data   (ctxwr_rsp_data)
  );

  // ==========================================================================
  // WQE prefetcher
  // ==========================================================================
  dn_wqe u_wqe (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (init_done_wqe),
      .s_act_valid      (act_valid),
      .s_act_ready      (act_ready),
      .s_act_data       (act_data),
      .m_actreq_valid   (actreq_valid),
      .m_actreq_ready   (actreq_ready),
      .m_actreq_data    (actreq_data),
      .m_wctx_valid     (wctx_valid),
      .m_wctx_ready     (wctx_ready),
      .m_wctx_data      (wctx_data),
      .s_wctx_rsp_valid (wctx_rsp_valid),
      .s_wctx_rsp_data  (wctx_rsp_data),
      .m_wunpin_valid   (wunpin_valid),
      .m_wunpin_data    (wunpin_data),
      .m_wqerd_valid    (wqerd_valid),
      .m_wqerd_ready    (wqerd_ready),
      .m_wqerd_data     (wqerd_data),
      .s_wqerd_rsp_valid(wqerd_rsp_valid),
      .s_wqerd_rsp_data (wqerd_rsp_data),
      .m_touch_valid    (wtouch_valid),
      .m_touch_data     (wtouch_data),
      .m_wqev_valid     (wqev_valid),
      .m_wqev_ready     (wqev_ready),
      .m_wqev_data      (wqev_data),
      .s_swrd_valid     (swrd_valid),
      .s_swrd_ready     (swrd_ready),
      .s_swrd_data      (swrd_data),
      .m_swrd_rsp_valid (swrd_rsp_valid),
      .m_swrd_rsp_data  (swrd_rsp_data),
      .s_lwrd_valid     (lwrd_valid),
      .s_lwrd_ready     (lwrd_ready),
      .s_lwrd_data      (lwrd_data),
      .m_lwrd_rsp_valid (lwrd_rsp_valid),
      .m_lwrd_rsp_data  (lwrd_rsp_data),
      .s_wfree_valid    (wfree_valid),
      .s_wfree_ready    (wfree_ready),
      .s_wfree_data     (wfree_data),
      .s_dynfill_valid  (dynfill_valid),
      .s_dynfill_data   (dynfill_data),
      .s_dyngather_valid(dyngather_valid),
      .s_dyngather_data (dyngather_data),
      .m_gather_data    (gather_wqe_data),
      .s_qperr_valid    (qperr_valid),
      .s_qperr_data     (qperr_data),
      .slot_short       (wqe_short)
  );

  // ==========================================================================
  // Memory key and translation cache
  // ==========================================================================
  dn_key u_key (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (init_done_key),
      .halt             (fatal),
      .s_skey_valid     (skey_valid),
      .s_skey_ready     (skey_ready),
      .s_skey_data      (skey_data),
      .m_skey_rsp_valid (skey_rsp_valid),
      .m_skey_rsp_data  (skey_rsp_data),
      .s_pkey_valid     (pkey_valid),
      .s_pkey_ready     (pkey_ready),
      .s_pkey_data      (pkey_data),
      .m_pkey_rsp_valid (pkey_rsp_valid),
      .m_pkey_rsp_data  (pkey_rsp_data),
      .s_lkey_valid     (lkey_valid),
      .s_lkey_ready     (lkey_ready),
      .s_lkey_data      (lkey_data),
      .m_lkey_rsp_valid (lkey_rsp_valid),
      .m_lkey_rsp_data  (lkey_rsp_data),
      .s_touch_valid    (ktouch_valid),
      .s_touch_data     (ktouch_data),
      .s_wtouch_valid   (wtouch_valid),
      .s_wtouch_data    (wtouch_data),
      .m_keyrd_valid    (keyrd_valid),
      .m_keyrd_ready    (keyrd_ready),
      .m_keyrd_data     (keyrd_data),
      .s_keyrd_rsp_valid(keyrd_rsp_valid),
      .s_keyrd_rsp_data (keyrd_rsp_data),
      .s_cmd_valid      (cmd_valid),
      .s_cmd_data       (cmd_data),
      .cmd_done         (cmd_done[`DN_CMDU_KEY]),
      .cmd_status       (cmd_status[8*`DN_CMDU_KEY+:8])
  );

  // ==========================================================================
  // Transmit scheduler and payload buffer
  // ==========================================================================
  wire [`DN_NUM_CLASS:0] class_room;

  dn_sched #(
      .RATE_LIMIT_EN(RATE_LIMIT_EN)
  ) u_sched (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (init_done_sched),
      .s_wqev_valid     (wqev_valid),
      .s_wqev_ready     (wqev_ready),
      .s_wqev_data      (wqev_data),
      .m_swrd_valid     (swrd_valid),
      .m_swrd_ready     (swrd_ready),
      .m_swrd_data      (swrd_data),
      .s_swrd_rsp_valid (swrd_rsp_valid),
      .s_swrd_rsp_data  (swrd_rsp_data),
      .m_wfree_valid    (wfree_valid),
      .m_wfree_ready    (wfree_ready),
      .m_wfree_data     (wfree_data),
      .sending          (sched_sending),
      .m_skey_valid     (skey_valid),
      .m_skey_ready     (skey_ready),
      .m_skey_data      (skey_data),
      .s_skey_rsp_valid (skey_rsp_valid),
      .s_skey_rsp_data  (skey_rsp_data),
      .m_sctx_valid     (sctx_valid),
      .m_sctx_ready     (sctx_ready),
      .m_sctx_data      (sctx_data),
      .s_sctx_rsp_valid (sctx_rsp_valid),
      .s_sctx_rsp_data  (sctx_rsp_data),
      .m_prd_valid      (prd_valid),
      .m_prd_ready      (prd_ready),
      .m_prd_data       (prd_data),
      .s_prddone_valid  (prddone_valid),
      .s_prddone_data   (prddone_data),
      .prd_room         (prd_room),
      .m_pkt_valid      (pkt_valid),
      .m_pkt_ready      (pkt_ready),
      .m_pkt_data       (pkt_data),
      .m_wpsn_valid     (wpsn_valid),
      .m_wpsn_ready     (wpsn_ready),
      .m_wpsn_data      (wpsn_data),
      .s_rcmd_valid     (rcmd_valid),
      .s_rcmd_ready     (rcmd_ready),
      .s_rcmd_data      (rcmd_data),
      .m_rdfail_valid   (rdfail_valid),
      .m_rdfail_data    (rdfail_wslot),
      .s_rjob_valid     (rjob_valid),
      .s_rjob_ready     (rjob_ready),
      .s_rjob_data      (rjob_data),
      .m_rjdone_valid   (rjdone_valid),
      .m_rjdone_data    (rjdone_data),
      .m_rrefuse_valid  (rrefuse_valid),
      .m_rrefuse_ready  (rrefuse_ready),
      .m_rrefuse_data   (rrefuse_data),
      .s_dynfill_valid  (dynfill_valid),
      .s_dynfill_data   (dynfill_data),
      .s_dyngather_valid(dyngather_valid),
      .s_dyngather_data (dyngather_data),
      .m_gather_data    (gather_sched_data),
      .s_qperr_valid    (qperr_valid),
      .s_qperr_data     (qperr_data),
      .qperr_room       (qperr_room_sched),
      .m_alloc_valid    (alloc_valid),
      .m_alloc_ready    (alloc_ready),
      .m_alloc_data     (alloc_data),
      .s_alloc_rsp_valid(alloc_rsp_valid),
      .s_alloc_rsp_data (alloc_rsp_data),
      .m_dfree_valid    (dfree_valid),
      .m_dfree_ready    (dfree_ready),
      .m_dfree_data     (dfree_data),
      .class_room       (class_room)
  );

  dn_pbuf u_pbuf (
      .clk             (clk),
      .rst             (rst),
      .cfg             (cfg),
      .init_done       (init_done_pbuf),
      .s_prow_valid    (prow_valid),
      .s_prow_data     (prow_data),
      .frame_room      (pbrd_frame_room),
      .s_pbrd_valid    (pbrd_valid),
      .s_pbrd_ready    (pbrd_ready),
      .s_pbrd_data     (pbrd_data),
      .m_pbrd_rsp_valid(pbrd_rsp_valid),
      .m_pbrd_rsp_data (pbrd_rsp_data),
      .s_pbfree_valid  (pbfree_valid),
      .s_pbfree_data   (pbfree_data),
      .s_alloc_valid   (alloc_valid),
      .s_alloc_ready   (alloc_ready),
      .s_alloc_data    (alloc_data),
      .m_alloc_rsp_valid(alloc_rsp_valid),
      .m_alloc_rsp_data(alloc_rsp_data),
      .s_dfree_valid   (dfree_valid),
      .s_dfree_ready   (dfree_ready),
      .s_dfree_data    (dfree_data),
      .class_room      (class_room)
  );

  // ==========================================================================
  // Host DMA engine
  // ==========================================================================
  dn_dma u_dma (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (init_done_dma),
      .engine_init_done (engine_init_done),
      .halt             (fatal),
      .cnt_event        (cnt_dma),
      .wr_issued        (wr_issued),
      .wr_done          (wr_done),
      .s_keyrd_valid    (keyrd_valid),
      .s_keyrd_ready    (keyrd_ready),
      .s_keyrd_data     (keyrd_data),
      .m_keyrd_rsp_valid(keyrd_rsp_valid),
      .m_keyrd_rsp_data (keyrd_rsp_data),
      .s_ctxrd_valid    (ctxrd_valid),
      .s_ctxrd_ready    (ctxrd_ready),
      .s_ctxrd_data     (ctxrd_data),
      .m_ctxrd_rsp_valid(ctxrd_rsp_valid),
      .m_ctxrd_rsp_data (ctxrd_rsp_data),
      .s_wqerd_valid    (wqerd_valid),
      .s_wqerd_ready    (wqerd_ready),
      .s_wqerd_data     (wqerd_data),
      .m_wqerd_rsp_valid(wqerd_rsp_valid),
      .m_wqerd_rsp_data (wqerd_rsp_data),
      .s_rsprd_valid    (rsprd_valid),
      .s_rsprd_ready    (rsprd_ready),
      .s_rsprd_data     (rsprd_data),
      .m_rsprd_rsp_valid(rsprd_rsp_valid),
      .m_rsprd_rsp_data (rsprd_rsp_data),
      .s_prd_valid      (prd_valid),
      .s_prd_ready      (prd_ready),
      .s_prd_data       (prd_data),
      .m_prddone_valid  (prddone_valid),
      .m_prddone_data   (prddone_data),
      .m_prow_valid     (prow_valid),
      .m_prow_data      (prow_data),
      .prd_room         (prd_room),
      .s_ctxwr_valid    (ctxwr_valid),
      .s_ctxwr_ready    (ctxwr_ready),
      .s_ctxwr_data     (ctxwr_data),
      .m_ctxwr_rsp_valid(ctxwr_rsp_valid),
      .m_ctxwr_rsp_data (ctxwr_rsp_data),
      .s_rspwr_valid    (rspwr_valid),
      .s_rspwr_ready    (rspwr_ready),
      .s_rspwr_data     (rspwr_data),
      .m_rspwr_rsp_valid(rspwr_rsp_valid),
      .m_rspwr_rsp_data (rspwr_rsp_data),
      .s_relwr_valid    (relwr_valid),
      .s_relwr_ready    (relwr_ready),
      .s_relwr_data     (relwr_data),
      .m_relwr_rsp_valid(relwr_rsp_valid),
      .m_relwr_rsp_data (relwr_rsp_data),
      .s_cqewr_valid    (cqewr_valid),
      .s_cqewr_ready    (cqewr_ready),
      .s_cqewr_data     (cqewr_data),
      .m_cqewr_rsp_valid(cqewr_rsp_valid),
      .m_cqewr_rsp_data (cqewr_rsp_data),
      .m_dmaerr_valid   (dmaerr_valid),
      .m_dmaerr_ready   (dmaerr_ready),
      .m_dmaerr_data    (dmaerr_data),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast)
  );

  // ==========================================================================
  // Packet builder
  // ==========================================================================
  dn_build u_build (
      .clk             (clk),
      .rst             (rst),
      .cfg             (cfg),
      .init_done       (init_done_build),
      .cnt_event       (cnt_build),
      .s_pkt_valid     (pkt_valid),
      .s_pkt_ready     (pkt_ready),
      .s_pkt_data      (pkt_data),
      .m_bconn_valid   (bconn_valid),
      .m_bconn_ready   (bconn_ready),
      .m_bconn_data    (bconn_data),
      .s_bconn_rsp_valid(bconn_rsp_valid),
      .s_bconn_rsp_data(bconn_rsp_data),
      .pbrd_frame_room (pbrd_frame_room),
      .m_pbrd_valid    (pbrd_valid),
      .m_pbrd_ready    (pbrd_ready),
      .m_pbrd_data     (pbrd_data),
      .s_pbrd_rsp_valid(pbrd_rsp_valid),
      .s_pbrd_rsp_data (pbrd_rsp_data),
      .m_pbfree_valid  (pbfree_valid),
      .m_pbfree_data   (pbfree_data),
      .m_bunpin_valid  (bunpin_valid),
      .m_bunpin_data   (bunpin_data),
      .m_sent_valid    (sent_valid),
      .m_sent_data     (sent_data),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(m_axis_tx_tready),
      .m_axis_tx_tdata (m_axis_tx_tdata),
      .m_axis_tx_tkeep (m_axis_tx_tkeep),
      .m_axis_tx_tlast (m_axis_tx_tlast)
  );

  // ==========================================================================
  // Receive parser
  // ==========================================================================
  dn_rxp #(
      .SRQ_EN(SRQ_EN)
  ) u_rxp (
      .clk                  (clk),
      .rst                  (rst),
      .cfg                  (cfg),
      .init_done            (init_done_rxp),
      .cnt_event            (cnt_rxp),
      .s_axis_rx_tvalid     (rx_tvalid),
      .s_axis_rx_tready     (rx_tready),
      .s_axis_rx_tdata      (s_axis_rx_tdata),
      .s_axis_rx_tkeep      (s_axis_rx_tkeep),
      .s_axis_rx_tlast      (s_axis_rx_tlast),
      .s_axis_rx_tuser      (s_axis_rx_tuser),
      .m_rctx_valid         (rctx_valid),
      .m_rctx_ready         (rctx_ready),
      .m_rctx_data          (rctx_data),
      .s_rctx_rsp_valid     (rctx_rsp_valid),
      .s_rctx_rsp_data      (rctx_rsp_data),
      .m_xunpin_valid       (xunpin_valid),
      .m_xunpin_data        (xunpin_data),
      .m_rqpi_valid         (rqpi_valid),
      .m_rqpi_ready         (rqpi_ready),
      .m_rqpi_data          (rqpi_data),
      .s_rqpi_rsp_valid     (rqpi_rsp_valid),
      .s_rqpi_rsp_data      (rqpi_rsp_data),
      .s_dynfill_valid      (dynfill_valid),
      .s_dynfill_data       (dynfill_data),
      .s_dynfill_req        (dynfill_req),
      .s_dyngather_valid    (dyngather_valid),
      .s_dyngather_data     (dyngather_data),
      .m_gather_data        (gather_rxp_data),
      .write_held           (commit_held),
      .s_qperr_valid        (qperr_valid),
      .s_qperr_data         (qperr_data),
      .qperr_room           (qperr_room_rxp),
      .m_rxreq_valid        (rxreq_valid),
      .m_rxreq_ready        (rxreq_ready),
      .m_rxreq_data         (rxreq_data),
      .m_touch_valid        (ktouch_valid),
      .m_touch_data         (ktouch_data),
      .m_rahead_valid       (rahead_valid),
      .m_rahead_data        (rahead_data),
      .m_cut_valid          (rxcut_valid),
      .m_cut_ready          (rxcut_ready),
      .m_cut_data           (rxcut_data),
      .m_rxrsp_valid        (rxrsp_valid),
      .m_rxrsp_ready        (rxrsp_ready),
      .m_rxrsp_data         (rxrsp_data),
      .m_rspev_valid        (rspev_valid),
      .m_rspev_ready        (rspev_ready),
      .m_rspev_data         (rspev_data),
      .s_rxrd_resp_valid    (rxrd_resp_valid),
      .s_rxrd_resp_ready    (rxrd_resp_ready),
      .s_rxrd_resp_data     (rxrd_resp_data),
      .m_rxrd_resp_rsp_valid(rxrd_resp_rsp_valid),
      .m_rxrd_resp_rsp_data (rxrd_resp_rsp_data),
      .s_rxrd_rel_valid     (rxrd_rel_valid),
      .s_rxrd_rel_ready     (rxrd_rel_ready),
      .s_rxrd_rel_data      (rxrd_rel_data),
      .m_rxrd_rel_rsp_valid (rxrd_rel_rsp_valid),
      .m_rxrd_rel_rsp_data  (rxrd_rel_rsp_data),
      .s_rxdone_resp_valid  (rxdone_resp_valid),
      .s_rxdone_resp_data   (rxdone_resp_data),
      .s_rxdone_rel_valid   (rxdone_rel_valid),
      .s_rxdone_rel_data    (rxdone_rel_data),
      .s_dupdrop_valid      (dupdrop_valid)
  );

  // ==========================================================================
  // Responder
  // ==========================================================================
  dn_resp #(
      .ATOMIC_EN(ATOMIC_EN),
      .SRQ_EN   (SRQ_EN)
  ) u_resp (
      .clk                  (clk),
      .rst                  (rst),
      .cfg                  (cfg),
      .init_done            (init_done_resp),
      .wr_issued            (wr_issued),
      .wr_done              (wr_done),
      .s_cmd_valid          (cmd_valid),
      .s_cmd_data           (cmd_data),
      .cmd_done             (cmd_done[`DN_CMDU_RESP]),
      .cmd_status           (cmd_status[8*`DN_CMDU_RESP+:8]),
      .s_rxreq_valid        (rxreq_valid),
      .s_rxreq_ready        (rxreq_ready),
      .s_rxreq_data         (rxreq_data),
      .s_rahead_valid       (rahead_valid),
      .s_rahead_data        (rahead_data),
      .s_cut_valid          (rxcut_valid),
      .s_cut_ready          (rxcut_ready),
      .s_cut_data           (rxcut_data),
      .s_rspev_valid        (rspev_valid),
      .s_rspev_ready        (rspev_ready),
      .s_rspev_data         (rspev_data),
      .m_rxrd_resp_valid    (rxrd_resp_valid),
      .m_rxrd_resp_ready    (rxrd_resp_ready),
      .m_rxrd_resp_data     (rxrd_resp_data),
      .s_rxrd_resp_rsp_valid(rxrd_resp_rsp_valid),
      .s_rxrd_resp_rsp_data (rxrd_resp_rsp_data),
      .m_rxdone_resp_valid  (rxdone_resp_valid),
      .m_rxdone_resp_data   (rxdone_resp_data),
      .m_rconn_valid        (rconn_valid),
      .m_rconn_ready        (rconn_ready),
      .m_rconn_data         (rconn_data),
      .s_rconn_rsp_valid    (rconn_rsp_valid),
      .s_rconn_rsp_data     (rconn_rsp_data),
      .m_punpin_valid       (punpin_valid),
      .m_punpin_data        (punpin_data),
      .m_pkey_valid         (pkey_valid),
      .m_pkey_ready         (pkey_ready),
      .m_pkey_data          (pkey_data),
      .s_pkey_rsp_valid     (pkey_rsp_valid),
      .s_pkey_rsp_data      (pkey_rsp_data),
      .m_rsprd_valid        (rsprd_valid),
      .m_rsprd_ready        (rsprd_ready),
      .m_rsprd_data         (rsprd_data),
      .s_rsprd_rsp_valid    (rsprd_rsp_valid),
      .s_rsprd_rsp_data     (rsprd_rsp_data),
      .m_rspwr_valid        (rspwr_valid),
      .m_rspwr_ready        (rspwr_ready),
      .m_rspwr_data         (rspwr_data),
      .s_rspwr_rsp_valid    (rspwr_rsp_valid),
      .s_rspwr_rsp_data     (rspwr_rsp_data),
      .m_rjob_valid         (rjob_valid),
      .m_rjob_ready         (rjob_ready),
      .m_rjob_data          (rjob_data),
      .s_rjdone_valid       (rjdone_valid),
      .s_rjdone_data        (rjdone_data),
      .s_rrefuse_valid      (rrefuse_valid),
      .s_rrefuse_ready      (rrefuse_ready),
      .s_rrefuse_data       (rrefuse_data),
      .m_rcpl_valid         (rcpl_valid),
      .m_rcpl_ready         (rcpl_ready),
      .m_rcpl_data          (rcpl_data),
      .m_rsperr_valid       (rsperr_valid),
      .m_rsperr_ready       (rsperr_ready),
      .m_rsperr_data        (rsperr_data),
      .m_rqnote_valid       (rqnote_valid),
      .m_rqnote_ready       (rqnote_ready),
      .m_rqnote_data        (rqnote_data),
      .s_qperr_valid        (qperr_valid),
      .s_qperr_data         (qperr_data),
      .qperr_room           (qperr_room_resp),
      .s_rspknown_valid     (rspknown_valid),
      .s_rspknown_data      (rspknown_data),
      .m_dupdrop_valid      (dupdrop_valid)
  );

  // ==========================================================================
  // Requester reliability
  // ==========================================================================
  dn_rel u_rel (
      .clk                 (clk),
      .rst                 (rst),
      .cfg                 (cfg),
      .init_done           (init_done_rel),
      .cnt_event           (cnt_rel),
      .wr_issued           (wr_issued),
      .wr_done             (wr_done),
      .s_rxrsp_valid       (rxrsp_valid),
      .s_rxrsp_ready       (rxrsp_ready),
      .s_rxrsp_data        (rxrsp_data),
      .m_rxrd_rel_valid    (rxrd_rel_valid),
      .m_rxrd_rel_ready    (rxrd_rel_ready),
      .m_rxrd_rel_data     (rxrd_rel_data),
      .s_rxrd_rel_rsp_valid(rxrd_rel_rsp_valid),
      .s_rxrd_rel_rsp_data (rxrd_rel_rsp_data),
      .m_rxdone_rel_valid  (rxdone_rel_valid),
      .m_rxdone_rel_data   (rxdone_rel_data),
      .s_wpsn_valid        (wpsn_valid),
      .s_wpsn_ready        (wpsn_ready),
      .s_wpsn_data         (wpsn_data),
      .m_rcmd_valid        (rcmd_valid),
      .m_rcmd_ready        (rcmd_ready),
      .m_rcmd_data         (rcmd_data),
      .s_rdfail_valid      (rdfail_valid),
      .s_rdfail_data       (rdfail_wslot),
      .s_sent_valid        (sent_valid),
      .s_sent_data         (sent_data),
      .wqe_short           (wqe_short),
      .sched_sending       (sched_sending),
      .m_lwrd_valid        (lwrd_valid),
      .m_lwrd_ready        (lwrd_ready),
      .m_lwrd_data         (lwrd_data),
      .s_lwrd_rsp_valid    (lwrd_rsp_valid),
      .s_lwrd_rsp_data     (lwrd_rsp_data),
      .m_lkey_valid        (lkey_valid),
      .m_lkey_ready        (lkey_ready),
      .m_lkey_data         (lkey_data),
      .s_lkey_rsp_valid    (lkey_rsp_valid),
      .s_lkey_rsp_data     (lkey_rsp_data),
      .m_relwr_valid       (relwr_valid),
      .m_relwr_ready       (relwr_ready),
      .m_relwr_data        (relwr_data),
      .s_relwr_rsp_valid   (relwr_rsp_valid),
      .s_relwr_rsp_data    (relwr_rsp_data),
      .m_scpl_valid        (scpl_valid),
      .m_scpl_ready        (scpl_ready),
      .m_scpl_data         (scpl_data),
      .m_relerr_valid      (relerr_valid),
      .m_relerr_ready      (relerr_ready),
      .m_relerr_data       (relerr_data),
      .s_dynfill_valid     (dynfill_valid),
      .s_dynfill_data      (dynfill_data),
      .s_dyngather_valid   (dyngather_valid),
      .s_dyngather_data    (dyngather_data),
      .m_gather_data       (gather_rel_data),
      .s_qperr_valid       (qperr_valid),
      .s_qperr_data        (qperr_data),
      .qperr_room          (qperr_room_rel)
  );

  // ==========================================================================
  // Completion engine
  // ==========================================================================
  dn_cqe u_cqe (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (init_done_cqe),
      .cnt_event        (cnt_cqe),
      .wr_issued        (wr_issued),
      .wr_done          (wr_done),
      .s_scpl_valid     (scpl_valid),
      .s_scpl_ready     (scpl_ready),
      .s_scpl_data      (scpl_data),
      .s_rcpl_valid     (rcpl_valid),
      .s_rcpl_ready     (rcpl_ready),
      .s_rcpl_data      (rcpl_data),
      .s_relerr_valid   (relerr_valid),
      .s_relerr_ready   (relerr_ready),
      .s_relerr_data    (relerr_data),
      .s_rsperr_valid   (rsperr_valid),
      .s_rsperr_ready   (rsperr_ready),
      .s_rsperr_data    (rsperr_data),
      .s_dmaerr_valid   (dmaerr_valid),
      .s_dmaerr_ready   (dmaerr_ready),
      .s_dmaerr_data    (dmaerr_data),
      .fatal            (fatal),
      .s_rqflush_valid  (rqflush_valid),
      .s_rqflush_ready  (rqflush_ready),
      .s_rqflush_data   (rqflush_data),
      .s_cqdb_valid     (cqdb_valid),
      .s_cqdb_ready     (cqdb_ready),
      .s_cqdb_data      (cqdb_data),
      .s_cmd_valid      (cmd_valid),
      .s_cmd_data       (cmd_data),
      .cmd_done         (cmd_done[`DN_CMDU_CQE]),
      .cmd_status       (cmd_status[8*`DN_CMDU_CQE+:8]),
      .m_cctx_valid     (cctx_valid),
      .m_cctx_ready     (cctx_ready),
      .m_cctx_data      (cctx_data),
      .s_cctx_rsp_valid (cctx_rsp_valid),
      .s_cctx_rsp_data  (cctx_rsp_data),
      .m_cunpin_valid   (cunpin_valid),
      .m_cunpin_data    (cunpin_data),
      .m_qpst_valid     (qpst_valid),
      .m_qpst_ready     (qpst_ready),
      .m_qpst_data      (qpst_data),
      .m_qperr_valid    (qperr_valid),
      .m_qperr_data     (qperr_data),
      .qperr_room       (qperr_room_db & qperr_room_sched & qperr_room_rxp &
                         qperr_room_resp & qperr_room_rel),
      .m_rspknown_valid (rspknown_valid),
      .m_rspknown_data  (rspknown_data),
      .m_cqewr_valid    (cqewr_valid),
      .m_cqewr_ready    (cqewr_ready),
      .m_cqewr_data     (cqewr_data),
      .s_cqewr_rsp_valid(cqewr_rsp_valid),
      .s_cqewr_rsp_data (cqewr_rsp_data),
      .m_vec_valid      (vec_valid),
      .m_vec_ready      (vec_ready),
      .m_vec_data       (vec_data),
      .s_vec_rsp_valid  (vec_rsp_valid),
      .s_vec_rsp_data   (vec_rsp_data)
  );

endmodule
