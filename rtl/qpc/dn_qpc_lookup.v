// ----------------------------------------------------------------------------
// dn_qpc_lookup.v
// Probe decisions, slot state and misses
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc_lookup #(
    parameter WBS = 8
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      tx_st1_valid,
    input  wire [               1:0] tx_op,
    input  wire [               1:0] tx_pin,
    input  wire [     `DN_QPN_W-1:0] tx_qpn,
    input  wire [             127:0] tx_word,
    input  wire                      rx_st1_valid,
    input  wire [               1:0] rx_pin,
    input  wire [     `DN_QPN_W-1:0] rx_qpn,
    input  wire [             127:0] rx_word,
    input  wire [    `DN_CSLOTS-1:0] pinned_vec,
    input  wire [           WBS-1:0] wb_live,
    input  wire [ WBS*`DN_QPN_W-1:0] wb_qpns,
    input  wire [           WBS-1:0] wb_failed,
    input  wire                      wb_free_any,
    input  wire                      wb_free_spare,
    input  wire                      tx_rd_en,
    input  wire [               7:0] tx_rd_set,
    input  wire                      rx_rd_en,
    input  wire [               7:0] rx_rd_set,
    input  wire [     `DN_QPS_W-1:0] tx_state_value,
    input  wire                      cmd_state_valid,
    input  wire [   `DN_CSLOT_W-1:0] cmd_slot,
    input  wire [     `DN_QPS_W-1:0] cmd_state_value,
    input  wire [    `DN_CSLOTS-1:0] long_vec,
    input  wire [              63:0] qpc_base,
    input  wire                      cmd_refresh_valid,
    input  wire [     `DN_QPN_W-1:0] cmd_req_qpn,
    input  wire                      cmd_patch,
    input  wire                      cmd_patch_req,
    input  wire [ `DN_QPC_DYN_W-1:0] cmd_patch_data,
    input  wire [ `DN_QPC_DYN_W-1:0] wb_rd_data,
    input  wire                      m_ctxrd_ready,
    input  wire                      s_ctxrd_rsp_valid,
    input  wire [   `DN_RDDAT_W-1:0] s_ctxrd_rsp_data,
    output wire [    `DN_CSLOTS-1:0] slot_valid,
    output wire [    `DN_CSLOTS-1:0] slot_reserved,
    output wire [    `DN_CSLOTS-1:0] slot_kept,
    output wire                      tx_grant,
    output wire                      tx_want,
    output wire                      tx_respond,
    output wire [               1:0] tx_status,
    output wire                      tx_do_pin,
    output wire [   `DN_CSLOT_W-1:0] tx_hit_slot,
    output wire                      tx_join,
    output wire [               2:0] tx_join_mshr,
    output wire                      tx_park,
    output wire                      tx_alloc,
    output wire                      tx_state_write,
    output wire                      rx_grant,
    output wire                      rx_want,
    output wire                      rx_respond,
    output wire [               1:0] rx_status,
    output wire                      rx_do_pin,
    output wire [   `DN_CSLOT_W-1:0] rx_hit_slot,
    output wire                      rx_join,
    output wire [               2:0] rx_join_mshr,
    output wire                      rx_park,
    output wire                      rx_alloc,
    output wire                      any_evict,
    output wire [   `DN_CSLOT_W-1:0] evict_slot,
    output wire                      wb_alloc,
    output wire [     `DN_QPN_W-1:0] wb_alloc_qpn,
    output wire                      wb_lock,
    output wire [               2:0] wb_lock_index,
    output wire                      wb_drop,
    output wire [               2:0] wb_drop_index,
    output wire                      bitmap_wr_en,
    output wire [               6:0] bitmap_wr_addr,
    output wire [             127:0] bitmap_wr_data,
    output wire                      fill_done,
    output wire [   `DN_CSLOT_W-1:0] fill_slot,
    output wire [     `DN_QPS_W-1:0] tx_hit_state,
    output wire [     `DN_QPS_W-1:0] rx_hit_state,
    output wire [     `DN_QPS_W-1:0] cmd_state,
    output wire [     `DN_QPS_W-1:0] evict_state,
    output wire [               2:0] alloc_mshr,
    output wire                      cmd_refresh_ready,
    output wire                      cmd_refresh_done,
    output wire                      cmd_refresh_err,
    output wire                      fill_write,
    output wire [               2:0] fill_mshr,
    output wire [`DN_QPC_CONN_W-1:0] fill_conn,
    output wire [               2:0] wb_rd_index,
    output wire                      wb_unlock,
    output wire [               2:0] wb_unlock_index,
    output wire                      wb_unlock_err,
    output wire                      m_dynfill_valid,
    output wire [ `DN_DYNFILL_W-1:0] m_dynfill_data,
    output wire                      m_dynfill_req,
    output wire                      m_ctxrd_valid,
    output wire [   `DN_RDREQ_W-1:0] m_ctxrd_data
);

  localparam SET_SLOTS = `DN_QPC_SETS * `DN_QPC_WAYS;
  localparam SLOTS = `DN_CSLOTS;
  localparam SLOT_W = `DN_CSLOT_W;
  localparam QPN_W = `DN_QPN_W;
  localparam OVF = `DN_QPC_OVERFLOW;
  localparam MSHRS = 8;

  // ==========================================================================
  // Way views and decisions
  // ==========================================================================
  wire [  OVF*QPN_W-1:0] ovf_qpns;
  wire [            3:0] tx_way_valid;
  wire [            3:0] tx_way_reserved;
  wire [            3:0] tx_way_pinned;
  wire [            3:0] tx_way_long;
  wire [            3:0] tx_way_recent;
  wire [            3:0] tx_way_exclude;
  wire [           23:0] tx_way_tags;
  wire [        OVF-1:0] tx_ovf_exclude;
  wire                   tx_contended;
  wire [            5:0] tx_contended_tag;
  wire [            3:0] rx_way_valid;
  wire [            3:0] rx_way_reserved;
  wire [            3:0] rx_way_pinned;
  wire [            3:0] rx_way_long;
  wire [            3:0] rx_way_recent;
  wire [            3:0] rx_way_exclude;
  wire [           23:0] rx_way_tags;
  wire [        OVF-1:0] rx_ovf_exclude;
  wire                   rx_contended;
  wire [            5:0] rx_contended_tag;
  wire [      MSHRS-1:0] mshr_valid;
  wire [MSHRS*QPN_W-1:0] mshr_qpns;
  wire                   mshr_free;
  wire                   fill_err;
  wire [  `DN_QPS_W-1:0] fill_state;
  wire                   tx_mark;
  wire [            1:0] tx_mark_way;
  wire                   tx_set_contended;
  wire                   tx_clear_contended;
  wire                   rx_mark;
  wire [            1:0] rx_mark_way;
  wire                   rx_set_contended;
  wire                   rx_clear_contended;
  wire                   any_alloc;
  wire [     SLOT_W-1:0] alloc_slot;
  wire                   alloc_set;
  wire [            3:0] alloc_ovf;
  wire [      QPN_W-1:0] alloc_qpn;
  wire                   alloc_wb_hit;
  wire [            2:0] alloc_wb_index;
  wire                   alloc_create;

  // ==========================================================================
  // Probe decisions
  // ==========================================================================
  dn_qpc_decide #(
      .MSHRS(MSHRS),
      .WBS  (WBS)
  ) u_decide (
      .clk               (clk),
      .rst               (rst),
      .tx_st1_valid      (tx_st1_valid),
      .tx_op             (tx_op),
      .tx_pin            (tx_pin),
      .tx_qpn            (tx_qpn),
      .tx_word           (tx_word),
      .tx_way_valid      (tx_way_valid),
      .tx_way_reserved   (tx_way_reserved),
      .tx_way_pinned     (tx_way_pinned),
      .tx_way_long       (tx_way_long),
      .tx_way_recent     (tx_way_recent),
      .tx_way_exclude    (tx_way_exclude),
      .tx_way_tags       (tx_way_tags),
      .tx_ovf_exclude    (tx_ovf_exclude),
      .tx_contended      (tx_contended),
      .tx_contended_tag  (tx_contended_tag),
      .rx_st1_valid      (rx_st1_valid),
      .rx_pin            (rx_pin),
      .rx_qpn            (rx_qpn),
      .rx_word           (rx_word),
      .rx_way_valid      (rx_way_valid),
      .rx_way_reserved   (rx_way_reserved),
      .rx_way_pinned     (rx_way_pinned),
      .rx_way_long       (rx_way_long),
      .rx_way_recent     (rx_way_recent),
      .rx_way_exclude    (rx_way_exclude),
      .rx_way_tags       (rx_way_tags),
      .rx_ovf_exclude    (rx_ovf_exclude),
      .rx_contended      (rx_contended),
      .rx_contended_tag  (rx_contended_tag),
      .ovf_valid         (slot_valid[SLOTS-1:SET_SLOTS]),
      .ovf_reserved      (slot_reserved[SLOTS-1:SET_SLOTS]),
      .ovf_pinned        (pinned_vec[SLOTS-1:SET_SLOTS]),
      .ovf_qpns          (ovf_qpns),
      .ovf_long          (long_vec[SLOTS-1:SET_SLOTS]),
      .mshr_valid        (mshr_valid),
      .mshr_qpns         (mshr_qpns),
      .mshr_free         (mshr_free),
      .wb_live           (wb_live),
      .wb_qpns           (wb_qpns),
      .wb_failed         (wb_failed),
      .wb_free_any       (wb_free_any),
      .wb_free_spare     (wb_free_spare),
      .alloc_mshr        (alloc_mshr),
      .fill_done         (fill_done),
      .fill_mshr         (fill_mshr),
      .fill_err          (fill_err),
      .tx_grant          (tx_grant),
      .tx_want           (tx_want),
      .tx_respond        (tx_respond),
      .tx_status         (tx_status),
      .tx_do_pin         (tx_do_pin),
      .tx_hit_slot       (tx_hit_slot),
      .tx_join           (tx_join),
      .tx_join_mshr      (tx_join_mshr),
      .tx_park           (tx_park),
      .tx_alloc          (tx_alloc),
      .tx_state_write    (tx_state_write),
      .tx_mark           (tx_mark),
      .tx_mark_way       (tx_mark_way),
      .tx_set_contended  (tx_set_contended),
      .tx_clear_contended(tx_clear_contended),
      .rx_grant          (rx_grant),
      .rx_want           (rx_want),
      .rx_respond        (rx_respond),
      .rx_status         (rx_status),
      .rx_do_pin         (rx_do_pin),
      .rx_hit_slot       (rx_hit_slot),
      .rx_join           (rx_join),
      .rx_join_mshr      (rx_join_mshr),
      .rx_park           (rx_park),
      .rx_alloc          (rx_alloc),
      .rx_mark           (rx_mark),
      .rx_mark_way       (rx_mark_way),
      .rx_set_contended  (rx_set_contended),
      .rx_clear_contended(rx_clear_contended),
      .any_alloc         (any_alloc),
      .alloc_slot        (alloc_slot),
      .alloc_set         (alloc_set),
      .alloc_ovf         (alloc_ovf),
      .alloc_qpn         (alloc_qpn),
      .alloc_wb_hit      (alloc_wb_hit),
      .alloc_wb_index    (alloc_wb_index),
      .alloc_create      (alloc_create),
      .any_evict         (any_evict),
      .evict_slot        (evict_slot),
      .wb_alloc          (wb_alloc),
      .wb_alloc_qpn      (wb_alloc_qpn),
      .wb_lock           (wb_lock),
      .wb_lock_index     (wb_lock_index),
      .wb_drop           (wb_drop),
      .wb_drop_index     (wb_drop_index),
      .bitmap_wr_en      (bitmap_wr_en),
      .bitmap_wr_addr    (bitmap_wr_addr),
      .bitmap_wr_data    (bitmap_wr_data)
  );

  // ==========================================================================
  // Slot state and way tags
  // ==========================================================================
  dn_qpc_ways u_ways (
      .clk               (clk),
      .rst               (rst),
      .tx_rd_en          (tx_rd_en),
      .tx_rd_set         (tx_rd_set),
      .rx_rd_en          (rx_rd_en),
      .rx_rd_set         (rx_rd_set),
      .tx_st1_valid      (tx_st1_valid),
      .tx_qpn            (tx_qpn),
      .rx_st1_valid      (rx_st1_valid),
      .rx_qpn            (rx_qpn),
      .alloc_valid       (any_alloc),
      .alloc_tx          (tx_alloc),
      .alloc_slot        (alloc_slot),
      .alloc_set         (alloc_set),
      .alloc_ovf         (alloc_ovf),
      .alloc_qpn         (alloc_qpn),
      .evict_valid       (any_evict),
      .evict_slot        (evict_slot),
      .fill_done         (fill_done),
      .fill_slot         (fill_slot),
      .fill_err          (fill_err),
      .fill_state        (fill_state),
      .tx_state_valid    (tx_st1_valid && tx_state_write),
      .tx_state_slot     (tx_hit_slot),
      .tx_state_value    (tx_state_value),
      .cmd_state_valid   (cmd_state_valid),
      .cmd_slot          (cmd_slot),
      .cmd_state_value   (cmd_state_value),
      .tx_mark           (tx_mark),
      .tx_mark_way       (tx_mark_way),
      .rx_mark           (rx_mark),
      .rx_mark_way       (rx_mark_way),
      .tx_set_contended  (tx_set_contended),
      .tx_clear_contended(tx_clear_contended),
      .rx_set_contended  (rx_set_contended),
      .rx_clear_contended(rx_clear_contended),
      .pinned_vec        (pinned_vec),
      .long_vec          (long_vec),
      .slot_valid        (slot_valid),
      .slot_reserved     (slot_reserved),
      .slot_kept         (slot_kept),
      .ovf_qpns          (ovf_qpns),
      .tx_way_valid      (tx_way_valid),
      .tx_way_reserved   (tx_way_reserved),
      .tx_way_pinned     (tx_way_pinned),
      .tx_way_long       (tx_way_long),
      .tx_way_recent     (tx_way_recent),
      .tx_way_exclude    (tx_way_exclude),
      .tx_way_tags       (tx_way_tags),
      .tx_ovf_exclude    (tx_ovf_exclude),
      .tx_contended      (tx_contended),
      .tx_contended_tag  (tx_contended_tag),
      .rx_way_valid      (rx_way_valid),
      .rx_way_reserved   (rx_way_reserved),
      .rx_way_pinned     (rx_way_pinned),
      .rx_way_long       (rx_way_long),
      .rx_way_recent     (rx_way_recent),
      .rx_way_exclude    (rx_way_exclude),
      .rx_way_tags       (rx_way_tags),
      .rx_ovf_exclude    (rx_ovf_exclude),
      .rx_contended      (rx_contended),
      .rx_contended_tag  (rx_contended_tag),
      .tx_hit_slot       (tx_hit_slot),
      .rx_hit_slot       (rx_hit_slot),
      .tx_hit_state      (tx_hit_state),
      .rx_hit_state      (rx_hit_state),
      .cmd_state         (cmd_state),
      .evict_state       (evict_state)
  );

  // ==========================================================================
  // Misses and fills
  // ==========================================================================
  dn_qpc_miss #(
      .MSHRS(MSHRS)
  ) u_miss (
      .clk               (clk),
      .rst               (rst),
      .qpc_base          (qpc_base),
      .alloc_valid       (any_alloc),
      .alloc_qpn         (alloc_qpn),
      .alloc_slot        (alloc_slot),
      .alloc_wb_hit      (alloc_wb_hit),
      .alloc_wb_index    (alloc_wb_index),
      .alloc_create      (alloc_create),
      .mshr_valid        (mshr_valid),
      .mshr_qpns         (mshr_qpns),
      .mshr_free         (mshr_free),
      .mshr_free_index   (alloc_mshr),
      .refresh_valid     (cmd_refresh_valid),
      .refresh_ready     (cmd_refresh_ready),
      .refresh_qpn       (cmd_req_qpn),
      .refresh_slot      (cmd_slot),
      .refresh_patch     (cmd_patch),
      .refresh_patch_req (cmd_patch_req),
      .refresh_patch_data(cmd_patch_data),
      .refresh_done      (cmd_refresh_done),
      .refresh_err       (cmd_refresh_err),
      .fill_write        (fill_write),
      .fill_done         (fill_done),
      .fill_mshr         (fill_mshr),
      .fill_slot         (fill_slot),
      .fill_err          (fill_err),
      .fill_conn         (fill_conn),
      .fill_state        (fill_state),
      .wb_rd_index       (wb_rd_index),
      .wb_rd_data        (wb_rd_data),
      .wb_unlock         (wb_unlock),
      .wb_unlock_index   (wb_unlock_index),
      .wb_unlock_err     (wb_unlock_err),
      .m_dynfill_valid   (m_dynfill_valid),
      .m_dynfill_data    (m_dynfill_data),
      .m_dynfill_req     (m_dynfill_req),
      .m_ctxrd_valid     (m_ctxrd_valid),
      .m_ctxrd_ready     (m_ctxrd_ready),
      .m_ctxrd_data      (m_ctxrd_data),
      .s_ctxrd_rsp_valid (s_ctxrd_rsp_valid),
      .s_ctxrd_rsp_data  (s_ctxrd_rsp_data)
  );

endmodule
