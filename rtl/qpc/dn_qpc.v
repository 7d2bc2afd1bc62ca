// ----------------------------------------------------------------------------
// dn_qpc.v
// QP context cache, four ways with overflow
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc (
    input  wire                      clk,
    input  wire                      rst,
    // only the context table base is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                      init_done,
    // commands
    input  wire                      s_cmd_valid,
    input  wire [     `DN_CMD_W-1:0] s_cmd_data,
    output wire                      cmd_done,
    output wire [               7:0] cmd_status,
    // context lookups
    input  wire                      s_wctx_valid,
    output wire                      s_wctx_ready,
    input  wire [  `DN_CTXREQ_W-1:0] s_wctx_data,
    output wire                      m_wctx_rsp_valid,
    output wire [  `DN_CTXRSP_W-1:0] m_wctx_rsp_data,
    input  wire                      s_sctx_valid,
    output wire                      s_sctx_ready,
    input  wire [  `DN_CTXREQ_W-1:0] s_sctx_data,
    output wire                      m_sctx_rsp_valid,
    output wire [  `DN_CTXRSP_W-1:0] m_sctx_rsp_data,
    input  wire                      s_cctx_valid,
    output wire                      s_cctx_ready,
    input  wire [  `DN_CTXREQ_W-1:0] s_cctx_data,
    output wire                      m_cctx_rsp_valid,
    output wire [  `DN_CTXRSP_W-1:0] m_cctx_rsp_data,
    input  wire                      s_rctx_valid,
    output wire                      s_rctx_ready,
    input  wire [  `DN_CTXREQ_W-1:0] s_rctx_data,
    output wire                      m_rctx_rsp_valid,
    output wire [  `DN_CTXRSP_W-1:0] m_rctx_rsp_data,
    // pin releases
    input  wire                      s_wunpin_valid,
    input  wire [   `DN_UNPIN_W-1:0] s_wunpin_data,
    input  wire                      s_bunpin_valid,
    input  wire [   `DN_UNPIN_W-1:0] s_bunpin_data,
    input  wire                      s_xunpin_valid,
    input  wire [   `DN_UNPIN_W-1:0] s_xunpin_data,
    input  wire                      s_punpin_valid,
    input  wire [   `DN_UNPIN_W-1:0] s_punpin_data,
    input  wire                      s_cunpin_valid,
    input  wire [   `DN_UNPIN_W-1:0] s_cunpin_data,
    // connection segment reads
    input  wire                      s_bconn_valid,
    output wire                      s_bconn_ready,
    input  wire [   `DN_CSLOT_W-1:0] s_bconn_data,
    output wire                      m_bconn_rsp_valid,
    output wire [`DN_QPC_CONN_W-1:0] m_bconn_rsp_data,
    input  wire                      s_rconn_valid,
    output wire                      s_rconn_ready,
    input  wire [   `DN_CSLOT_W-1:0] s_rconn_data,
    output wire                      m_rconn_rsp_valid,
    output wire [`DN_QPC_CONN_W-1:0] m_rconn_rsp_data,
    // dynamic half
    output wire                      m_dynfill_valid,
    output wire [ `DN_DYNFILL_W-1:0] m_dynfill_data,
    output wire                      m_dynfill_req,
    output wire                      m_dyngather_valid,
    output wire [   `DN_CSLOT_W-1:0] m_dyngather_data,
    input  wire [ `DN_QPC_DYN_W-1:0] s_gather_data,
    input  wire [     `DN_CSLOT_W:0] commit_held,
    // QP state changes
    input  wire                      s_qpst_valid,
    output wire                      s_qpst_ready,
    input  wire [    `DN_QPST_W-1:0] s_qpst_data,
    // host reads
    output wire                      m_ctxrd_valid,
    input  wire                      m_ctxrd_ready,
    output wire [   `DN_RDREQ_W-1:0] m_ctxrd_data,
    input  wire                      s_ctxrd_rsp_valid,
    input  wire [   `DN_RDDAT_W-1:0] s_ctxrd_rsp_data,
    // host writes
    output wire                      m_ctxwr_valid,
    input  wire                      m_ctxwr_ready,
    output wire [  `DN_WRBEAT_W-1:0] m_ctxwr_data,
    input  wire                      s_ctxwr_rsp_valid,
    input  wire [  `DN_WRDONE_W-1:0] s_ctxwr_rsp_data
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam SLOTS = `DN_CSLOTS;
  localparam SLOT_W = `DN_CSLOT_W;
  localparam QPN_W = `DN_QPN_W;
  localparam WBS = 8;
  localparam WAITERS = 16;
  localparam WAIT_W = 4;
  localparam REQ_W = `DN_QPCREQ_W;

  // ==========================================================================
  // Outputs held low in reset
  // ==========================================================================
  wire ctxwr_valid;
  wire cmd_done_pulse;
  wire bconn_rsp_valid;
  wire rconn_rsp_valid;
  wire rctx_rsp_valid;

  assign m_ctxwr_valid     = ctxwr_valid && !rst;
  assign cmd_done          = cmd_done_pulse && !rst;
  assign m_bconn_rsp_valid = bconn_rsp_valid && !rst;
  assign m_rconn_rsp_valid = rconn_rsp_valid && !rst;
  assign m_rctx_rsp_valid  = rctx_rsp_valid && !rst;

  // ==========================================================================
  // Shared submodules
  // ==========================================================================
  wire             valid_init_done;
  wire [    127:0] tx_word;
  wire [    127:0] rx_word;
  wire             bitmap_wr_en;
  wire [      6:0] bitmap_wr_addr;
  wire [    127:0] bitmap_wr_data;
  wire             tx_rd_en;
  wire             rx_rd_en;
  wire [QPN_W-1:0] tx_rd_qpn;
  wire [QPN_W-1:0] rx_rd_qpn;

  assign init_done = valid_init_done;

  dn_qpc_valid u_valid (
      .clk       (clk),
      .rst       (rst),
      .init_done (valid_init_done),
      .tx_rd_en  (tx_rd_en),
      .tx_rd_addr(tx_rd_qpn[13:7]),
      .tx_rd_data(tx_word),
      .rx_rd_en  (rx_rd_en),
      .rx_rd_addr(rx_rd_qpn[13:7]),
      .rx_rd_data(rx_word),
      .wr_en     (bitmap_wr_en),
      .wr_addr   (bitmap_wr_addr),
      .wr_data   (bitmap_wr_data)
  );

  // write-back buffer
  wire                     wb_alloc;
  wire [        QPN_W-1:0] wb_alloc_qpn;
  wire                     wb_free_any;
  wire                     wb_free_spare;
  wire                     wb_reload_valid;
  wire                     wb_reload_ready;
  wire [        QPN_W-1:0] wb_reload_qpn;
  wire [              2:0] wb_free_index;
  wire [          WBS-1:0] wb_live;
  wire [    WBS*QPN_W-1:0] wb_qpns;
  wire [          WBS-1:0] wb_failed;
  wire                     wb_capture;
  wire [              2:0] wb_capture_index;
  wire [`DN_QPC_DYN_W-1:0] capture_data;
  wire                     wb_lock;
  wire [              2:0] wb_lock_index;
  wire                     wb_unlock;
  wire [              2:0] wb_unlock_index;
  wire                     wb_unlock_err;
  wire                     wb_drop;
  wire [              2:0] wb_drop_index;
  wire [              2:0] wb_rd_index;
  wire [`DN_QPC_DYN_W-1:0] wb_rd_data;
  wire                     wb_free_event;
  wire                     wb_fail_event;

  dn_qpc_wb #(
      .ENTRIES(WBS)
  ) u_wb (
      .clk              (clk),
      .rst              (rst),
      .qpc_base         (cfg[`DN_CFG_QPC_BASE]),
      .alloc_valid      (wb_alloc),
      .alloc_qpn        (wb_alloc_qpn),
      .free_any         (wb_free_any),
      .free_spare       (wb_free_spare),
      .free_index       (wb_free_index),
      .live             (wb_live),
      .qpns             (wb_qpns),
      .failed           (wb_failed),
      .capture_valid    (wb_capture),
      .capture_index    (wb_capture_index),
      .capture_data     (capture_data),
      .lock_valid       (wb_lock),
      .lock_index       (wb_lock_index),
      .unlock_valid     (wb_unlock),
      .unlock_index     (wb_unlock_index),
      .unlock_err       (wb_unlock_err),
      .drop_valid       (wb_drop),
      .drop_index       (wb_drop_index),
      .rd_index         (wb_rd_index),
      .rd_data          (wb_rd_data),
      .free_event       (wb_free_event),
      .fail_event       (wb_fail_event),
      .reload_valid     (wb_reload_valid),
      .reload_ready     (wb_reload_ready),
      .reload_qpn       (wb_reload_qpn),
      .m_ctxwr_valid    (ctxwr_valid),
      .m_ctxwr_ready    (m_ctxwr_ready),
      .m_ctxwr_data     (m_ctxwr_data),
      .s_ctxwr_rsp_valid(s_ctxwr_rsp_valid),
      .s_ctxwr_rsp_data (s_ctxwr_rsp_data)
  );

  // commands
  wire                     cmd_req_valid;
  wire                     cmd_req_ready;
  wire [              1:0] cmd_req_op;
  wire [              1:0] cmd_req_pin;
  wire [        QPN_W-1:0] cmd_req_qpn;
  wire                     cmd_rsp_valid;
  wire [              1:0] cmd_rsp_status;
  wire [       SLOT_W-1:0] cmd_rsp_slot;
  wire                     cmd_gather_valid;
  wire                     cmd_gather_grant;
  wire                     cmd_gather_done;
  wire                     cmd_refresh_valid;
  wire                     cmd_refresh_ready;
  wire                     cmd_refresh_done;
  wire                     cmd_refresh_err;
  wire [       SLOT_W-1:0] cmd_slot;
  wire                     cmd_patch;
  wire                     cmd_patch_req;
  wire [`DN_QPC_DYN_W-1:0] cmd_patch_data;
  wire                     cmd_state_valid;
  wire [    `DN_QPS_W-1:0] cmd_state_value;
  wire [    `DN_QPS_W-1:0] cmd_state;
  wire                     cmd_unpin_valid;

  dn_qpc_cmd u_cmd (
      .clk              (clk),
      .rst              (rst),
      .s_cmd_valid      (s_cmd_valid && valid_init_done),
      .s_cmd_data       (s_cmd_data),
      .cmd_done         (cmd_done_pulse),
      .cmd_status       (cmd_status),
      .req_valid        (cmd_req_valid),
      .req_ready        (cmd_req_ready),
      .req_op           (cmd_req_op),
      .req_pin          (cmd_req_pin),
      .req_qpn          (cmd_req_qpn),
      .rsp_valid        (cmd_rsp_valid),
      .rsp_status       (cmd_rsp_status),
      .rsp_slot         (cmd_rsp_slot),
      .gather_valid     (cmd_gather_valid),
      .gather_grant     (cmd_gather_grant),
      .gather_data_valid(cmd_gather_done),
      .gather_data      (capture_data),
      .refresh_valid    (cmd_refresh_valid),
      .refresh_ready    (cmd_refresh_ready),
      .refresh_done     (cmd_refresh_done),
      .refresh_err      (cmd_refresh_err),
      .slot             (cmd_slot),
      .patch            (cmd_patch),
      .patch_req        (cmd_patch_req),
      .patch_data       (cmd_patch_data),
      .state_valid      (cmd_state_valid),
      .state_value      (cmd_state_value),
      .slot_state       (cmd_state),
      .unpin_valid      (cmd_unpin_valid)
  );

  // ==========================================================================
  // Request selection
  // ==========================================================================
  wire              tx_replay_valid;
  wire [WAIT_W-1:0] tx_replay_index;
  wire [ REQ_W-1:0] tx_replay_req;
  wire              tx_room;
  wire              tx_take_replay;
  wire              rx_replay_valid;
  wire [WAIT_W-1:0] rx_replay_index;
  wire [ REQ_W-1:0] rx_replay_req;
  wire              rx_room;
  wire              rx_take_replay;
  wire              tx_st1_valid;
  wire              tx_st1_replay;
  wire [WAIT_W-1:0] tx_st1_widx;
  wire [ REQ_W-1:0] tx_st1_req;
  wire              rx_st1_valid;
  wire              rx_st1_replay;
  wire [WAIT_W-1:0] rx_st1_widx;
  wire [ REQ_W-1:0] rx_st1_req;

  dn_qpc_select #(
      .WAIT_W(WAIT_W)
  ) u_select (
      .clk            (clk),
      .rst            (rst),
      .init_done      (valid_init_done),
      .s_wctx_valid   (s_wctx_valid),
      .s_wctx_ready   (s_wctx_ready),
      .s_wctx_data    (s_wctx_data),
      .s_sctx_valid   (s_sctx_valid),
      .s_sctx_ready   (s_sctx_ready),
      .s_sctx_data    (s_sctx_data),
      .s_cctx_valid   (s_cctx_valid),
      .s_cctx_ready   (s_cctx_ready),
      .s_cctx_data    (s_cctx_data),
      .cmd_valid      (cmd_req_valid),
      .cmd_ready      (cmd_req_ready),
      .cmd_op         (cmd_req_op),
      .cmd_pin        (cmd_req_pin),
      .cmd_qpn        (cmd_req_qpn),
      .s_qpst_valid   (s_qpst_valid),
      .s_qpst_ready   (s_qpst_ready),
      .s_qpst_data    (s_qpst_data),
      .reload_valid   (wb_reload_valid),
      .reload_ready   (wb_reload_ready),
      .reload_qpn     (wb_reload_qpn),
      .s_rctx_valid   (s_rctx_valid),
      .s_rctx_ready   (s_rctx_ready),
      .s_rctx_data    (s_rctx_data),
      .tx_replay_valid(tx_replay_valid),
      .tx_replay_index(tx_replay_index),
      .tx_replay_req  (tx_replay_req),
      .tx_room        (tx_room),
      .tx_take_replay (tx_take_replay),
      .rx_replay_valid(rx_replay_valid),
      .rx_replay_index(rx_replay_index),
      .rx_replay_req  (rx_replay_req),
      .rx_room        (rx_room),
      .rx_take_replay (rx_take_replay),
      .tx_rd_en       (tx_rd_en),
      .tx_rd_qpn      (tx_rd_qpn),
      .rx_rd_en       (rx_rd_en),
      .rx_rd_qpn      (rx_rd_qpn),
      .tx_st1_valid   (tx_st1_valid),
      .tx_st1_replay  (tx_st1_replay),
      .tx_st1_widx    (tx_st1_widx),
      .tx_st1_req     (tx_st1_req),
      .rx_st1_valid   (rx_st1_valid),
      .rx_st1_replay  (rx_st1_replay),
      .rx_st1_widx    (rx_st1_widx),
      .rx_st1_req     (rx_st1_req)
  );

  wire [         QPN_W-1:0] tx_qpn = tx_st1_req[`DN_QPCREQ_QPN];
  wire [               7:0] tx_tag = tx_st1_req[`DN_QPCREQ_TAG];
  wire [               1:0] tx_pin = tx_st1_req[`DN_QPCREQ_PIN];
  wire [               1:0] tx_op = tx_st1_req[`DN_QPCREQ_OP];
  wire [               2:0] tx_src = tx_st1_req[`DN_QPCREQ_SRC];
  wire [         QPN_W-1:0] rx_qpn = rx_st1_req[`DN_QPCREQ_QPN];
  wire [               7:0] rx_tag = rx_st1_req[`DN_QPCREQ_TAG];
  wire [               1:0] rx_pin = rx_st1_req[`DN_QPCREQ_PIN];

  // ==========================================================================
  // Slot views, misses and fills
  // ==========================================================================
  // the set ways of the first two and all of the third are read by the bound
  // checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         SLOTS-1:0] slot_valid;
  wire [         SLOTS-1:0] slot_reserved;
  wire [         SLOTS-1:0] slot_kept;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         SLOTS-1:0] pinned_vec;
  wire [         SLOTS-1:0] long_vec;
  wire [     `DN_QPS_W-1:0] tx_hit_state;
  wire [     `DN_QPS_W-1:0] rx_hit_state;
  wire [     `DN_QPS_W-1:0] evict_state;

  // miss table view and fill results
  wire [               2:0] alloc_mshr;
  wire                      fill_write;
  wire                      fill_done;
  wire [               2:0] fill_mshr;
  wire [        SLOT_W-1:0] fill_slot;
  wire [`DN_QPC_CONN_W-1:0] fill_conn;

  // ==========================================================================
  // Commit write held by a fill
  // ==========================================================================
  // The receive commit stage can put off a QP's state write past its last
  // unpin. Its slot counts as pinned until the write lands, so no eviction
  // gathers it, and a command gather waits as well.
  wire              held_valid = commit_held[SLOT_W];
  wire [SLOT_W-1:0] held_slot = commit_held[SLOT_W-1:0];
  wire [ SLOTS-1:0] held_vec = {{(SLOTS - 1) {1'b0}}, held_valid} << held_slot;
  wire [ SLOTS-1:0] busy_vec = pinned_vec | held_vec;
  wire              cmd_gather_hold = held_valid || m_dynfill_valid;

  // ==========================================================================
  // Probes, slot state and misses
  // ==========================================================================
  wire                      tx_grant;
  wire                      tx_want;
  wire                      tx_respond;
  wire [               1:0] tx_status;
  wire                      tx_do_pin;
  wire [        SLOT_W-1:0] tx_hit_slot;
  wire                      tx_join;
  wire [               2:0] tx_join_mshr;
  wire                      tx_park;
  wire                      tx_alloc;
  wire                      tx_state_write;
  wire                      rx_grant;
  wire                      rx_want;
  wire                      rx_respond;
  wire [               1:0] rx_status;
  wire                      rx_do_pin;
  wire [        SLOT_W-1:0] rx_hit_slot;
  wire                      rx_join;
  wire [               2:0] rx_join_mshr;
  wire                      rx_park;
  wire                      rx_alloc;
  wire                      any_evict;
  wire [        SLOT_W-1:0] evict_slot;

  dn_qpc_lookup #(
      .WBS(WBS)
  ) u_lookup (
      .clk              (clk),
      .rst              (rst),
      .tx_st1_valid     (tx_st1_valid),
      .tx_op            (tx_op),
      .tx_pin           (tx_pin),
      .tx_qpn           (tx_qpn),
      .tx_word          (tx_word),
      .rx_st1_valid     (rx_st1_valid),
      .rx_pin           (rx_pin),
      .rx_qpn           (rx_qpn),
      .rx_word          (rx_word),
      .slot_valid       (slot_valid),
      .slot_reserved    (slot_reserved),
      .slot_kept        (slot_kept),
      .pinned_vec       (busy_vec),
      .wb_live          (wb_live),
      .wb_qpns          (wb_qpns),
      .wb_failed        (wb_failed),
      .wb_free_any      (wb_free_any),
      .wb_free_spare    (wb_free_spare),
      .tx_grant         (tx_grant),
      .tx_want          (tx_want),
      .tx_respond       (tx_respond),
      .tx_status        (tx_status),
      .tx_do_pin        (tx_do_pin),
      .tx_hit_slot      (tx_hit_slot),
      .tx_join          (tx_join),
      .tx_join_mshr     (tx_join_mshr),
      .tx_park          (tx_park),
      .tx_alloc         (tx_alloc),
      .tx_state_write   (tx_state_write),
      .rx_grant         (rx_grant),
      .rx_want          (rx_want),
      .rx_respond       (rx_respond),
      .rx_status        (rx_status),
      .rx_do_pin        (rx_do_pin),
      .rx_hit_slot      (rx_hit_slot),
      .rx_join          (rx_join),
      .rx_join_mshr     (rx_join_mshr),
      .rx_park          (rx_park),
      .rx_alloc         (rx_alloc),
      .any_evict        (any_evict),
      .evict_slot       (evict_slot),
      .wb_alloc         (wb_alloc),
      .wb_alloc_qpn     (wb_alloc_qpn),
      .wb_lock          (wb_lock),
      .wb_lock_index    (wb_lock_index),
      .wb_drop          (wb_drop),
      .wb_drop_index    (wb_drop_index),
      .bitmap_wr_en     (bitmap_wr_en),
      .bitmap_wr_addr   (bitmap_wr_addr),
      .bitmap_wr_data   (bitmap_wr_data),
      .tx_rd_en         (tx_rd_en),
      .tx_rd_set        (tx_rd_qpn[7:0]),
      .rx_rd_en         (rx_rd_en),
      .rx_rd_set        (rx_rd_qpn[7:0]),
      .fill_done        (fill_done),
      .fill_slot        (fill_slot),
      .tx_state_value   (tx_tag[`DN_QPS_W-1:0]),
      .cmd_state_valid  (cmd_state_valid),
      .cmd_slot         (cmd_slot),
      .cmd_state_value  (cmd_state_value),
      .long_vec         (long_vec),
      .tx_hit_state     (tx_hit_state),
      .rx_hit_state     (rx_hit_state),
      .cmd_state        (cmd_state),
      .evict_state      (evict_state),
      .qpc_base         (cfg[`DN_CFG_QPC_BASE]),
      .alloc_mshr       (alloc_mshr),
      .cmd_refresh_valid(cmd_refresh_valid),
      .cmd_refresh_ready(cmd_refresh_ready),
      .cmd_req_qpn      (cmd_req_qpn),
      .cmd_patch        (cmd_patch),
      .cmd_patch_req    (cmd_patch_req),
      .cmd_patch_data   (cmd_patch_data),
      .cmd_refresh_done (cmd_refresh_done),
      .cmd_refresh_err  (cmd_refresh_err),
      .fill_write       (fill_write),
      .fill_mshr        (fill_mshr),
      .fill_conn        (fill_conn),
      .wb_rd_index      (wb_rd_index),
      .wb_rd_data       (wb_rd_data),
      .wb_unlock        (wb_unlock),
      .wb_unlock_index  (wb_unlock_index),
      .wb_unlock_err    (wb_unlock_err),
      .m_dynfill_valid  (m_dynfill_valid),
      .m_dynfill_data   (m_dynfill_data),
      .m_dynfill_req    (m_dynfill_req),
      .m_ctxrd_valid    (m_ctxrd_valid),
      .m_ctxrd_ready    (m_ctxrd_ready),
      .m_ctxrd_data     (m_ctxrd_data),
      .s_ctxrd_rsp_valid(s_ctxrd_rsp_valid),
      .s_ctxrd_rsp_data (s_ctxrd_rsp_data)
  );

  // a failed write-back wakes a destroy parked on its entry
  wire resource_event = fill_done || wb_free_event || wb_fail_event;

  // ==========================================================================
  // Waiter pools
  // ==========================================================================
  wire tx_park_any = tx_park || tx_join;
  wire tx_on_mshr = tx_alloc || tx_join;
  wire [2:0] tx_park_mshr = tx_alloc ? alloc_mshr : tx_join_mshr;
  wire       tx_park_wake = tx_on_mshr ? (tx_join && fill_done && fill_mshr == tx_join_mshr) :
                                         ((tx_want && !tx_grant) || resource_event);
  wire rx_park_any = rx_park || rx_join;
  wire rx_on_mshr = rx_alloc || rx_join;
  wire [2:0] rx_park_mshr = rx_alloc ? alloc_mshr : rx_join_mshr;
  wire       rx_park_wake = rx_on_mshr ? (rx_join && fill_done && fill_mshr == rx_join_mshr) :
                                         ((rx_want && !rx_grant) || resource_event);

  dn_qpc_wait #(
      .ENTRIES(WAITERS),
      .INDEX_W(WAIT_W),
      .REQ_W  (REQ_W)
  ) u_tx_wait (
      .clk              (clk),
      .rst              (rst),
      .park_valid       (tx_st1_valid && tx_park_any),
      .park_replay      (tx_st1_replay),
      .park_replay_index(tx_st1_widx),
      .park_req         (tx_st1_req),
      .park_on_mshr     (tx_on_mshr),
      .park_mshr        (tx_park_mshr),
      .park_wake        (tx_park_wake),
      .release_valid    (tx_st1_valid && tx_st1_replay && tx_respond),
      .release_index    (tx_st1_widx),
      .wake_mshr_valid  (fill_done),
      .wake_mshr        (fill_mshr),
      .wake_resource    (resource_event),
      .replay_valid     (tx_replay_valid),
      .replay_index     (tx_replay_index),
      .replay_req       (tx_replay_req),
      .replay_take      (tx_take_replay),
      .room             (tx_room)
  );

  dn_qpc_wait #(
      .ENTRIES(WAITERS),
      .INDEX_W(WAIT_W),
      .REQ_W  (REQ_W)
  ) u_rx_wait (
      .clk              (clk),
      .rst              (rst),
      .park_valid       (rx_st1_valid && rx_park_any),
      .park_replay      (rx_st1_replay),
      .park_replay_index(rx_st1_widx),
      .park_req         (rx_st1_req),
      .park_on_mshr     (rx_on_mshr),
      .park_mshr        (rx_park_mshr),
      .park_wake        (rx_park_wake),
      .release_valid    (rx_st1_valid && rx_st1_replay && rx_respond),
      .release_index    (rx_st1_widx),
      .wake_mshr_valid  (fill_done),
      .wake_mshr        (fill_mshr),
      .wake_resource    (resource_event),
      .replay_valid     (rx_replay_valid),
      .replay_index     (rx_replay_index),
      .replay_req       (rx_replay_req),
      .replay_take      (rx_take_replay),
      .room             (rx_room)
  );

  // ==========================================================================
  // Pin counts
  // ==========================================================================
  dn_qpc_pins u_pins (
      .clk(clk),
      .rst(rst),
      .tx_pin_valid(tx_st1_valid && tx_do_pin),
      .tx_pin_kind(tx_pin),
      .tx_pin_slot(tx_hit_slot),
      .rx_pin_valid(rx_st1_valid && rx_do_pin),
      .rx_pin_kind(rx_pin),
      .rx_pin_slot(rx_hit_slot),
      .unpin_valid({
        cmd_unpin_valid,
        s_cunpin_valid,
        s_punpin_valid,
        s_xunpin_valid,
        s_bunpin_valid,
        s_wunpin_valid
      }),
      .unpin_data({
        `DN_PIN_SHORT,
        cmd_slot,
        s_cunpin_data,
        s_punpin_data,
        s_xunpin_data,
        s_bunpin_data,
        s_wunpin_data
      }),
      .pinned_vec(pinned_vec),
      .long_vec(long_vec)
  );

  // ==========================================================================
  // Gather
  // ==========================================================================
  dn_qpc_gather u_gather (
      .clk              (clk),
      .rst              (rst),
      .evict_valid      (any_evict),
      .evict_slot       (evict_slot),
      .evict_wb_index   (wb_free_index),
      .evict_state      (evict_state),
      .cmd_valid        (cmd_gather_valid),
      .cmd_hold         (cmd_gather_hold),
      .cmd_grant        (cmd_gather_grant),
      .cmd_slot         (cmd_slot),
      .cmd_state        (cmd_state),
      .cmd_done         (cmd_gather_done),
      .m_dyngather_valid(m_dyngather_valid),
      .m_dyngather_data (m_dyngather_data),
      .s_gather_data    (s_gather_data),
      .capture_data     (capture_data),
      .wb_capture       (wb_capture),
      .wb_capture_index (wb_capture_index)
  );

  // ==========================================================================
  // Response stages
  // ==========================================================================
  wire                    tx_rsp_valid;
  wire [             2:0] tx_rsp_source;
  wire [`DN_CTXRSP_W-1:0] tx_rsp;

  dn_qpc_answer u_answer (
      .clk              (clk),
      .rst              (rst),
      .tx_valid         (tx_st1_valid && tx_respond),
      .tx_source        (tx_src),
      .tx_status        (tx_status),
      .tx_slot          (tx_hit_slot),
      .tx_state         (tx_state_write ? tx_tag[`DN_QPS_W-1:0] : tx_hit_state),
      .tx_tag           (tx_tag),
      .tx_qpn           (tx_qpn),
      .tx_rsp_valid     (tx_rsp_valid),
      .tx_rsp_source    (tx_rsp_source),
      .tx_rsp_data      (tx_rsp),
      .rx_valid         (rx_st1_valid && rx_respond),
      .rx_status        (rx_status),
      .rx_slot          (rx_hit_slot),
      .rx_state         (rx_hit_state),
      .rx_tag           (rx_tag),
      .rx_qpn           (rx_qpn),
      .rx_rsp_valid     (rctx_rsp_valid),
      .rx_rsp_data      (m_rctx_rsp_data),
      .fill_write       (fill_write),
      .fill_slot        (fill_slot),
      .fill_conn        (fill_conn),
      .s_bconn_valid    (s_bconn_valid),
      .s_bconn_ready    (s_bconn_ready),
      .s_bconn_data     (s_bconn_data),
      .m_bconn_rsp_valid(bconn_rsp_valid),
      .m_bconn_rsp_data (m_bconn_rsp_data),
      .s_rconn_valid    (s_rconn_valid),
      .s_rconn_ready    (s_rconn_ready),
      .s_rconn_data     (s_rconn_data),
      .m_rconn_rsp_valid(rconn_rsp_valid),
      .m_rconn_rsp_data (m_rconn_rsp_data)
  );

  assign m_wctx_rsp_valid = tx_rsp_valid && !rst && (tx_rsp_source == `DN_QPCSRC_WCTX);
  assign m_sctx_rsp_valid = tx_rsp_valid && !rst && (tx_rsp_source == `DN_QPCSRC_SCTX);
  assign m_cctx_rsp_valid = tx_rsp_valid && !rst && (tx_rsp_source == `DN_QPCSRC_CCTX);
  assign m_wctx_rsp_data  = tx_rsp;
  assign m_sctx_rsp_data  = tx_rsp;
  assign m_cctx_rsp_data  = tx_rsp;
  assign cmd_rsp_valid    = tx_rsp_valid && (tx_rsp_source == `DN_QPCSRC_CMD);
  assign cmd_rsp_status   = tx_rsp[`DN_CTXRSP_STATUS];
  assign cmd_rsp_slot     = tx_rsp[`DN_CTXRSP_CSLOT];

endmodule
