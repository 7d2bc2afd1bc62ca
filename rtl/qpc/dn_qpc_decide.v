// ----------------------------------------------------------------------------
// dn_qpc_decide.v
// Probes of both sides and the grant between them
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc_decide #(
    parameter MSHRS = 8,
    parameter WBS   = 8
) (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire                                  tx_st1_valid,
    input  wire [                           1:0] tx_op,
    input  wire [                           1:0] tx_pin,
    input  wire [                 `DN_QPN_W-1:0] tx_qpn,
    input  wire [                         127:0] tx_word,
    input  wire [                           3:0] tx_way_valid,
    input  wire [                           3:0] tx_way_reserved,
    input  wire [                           3:0] tx_way_pinned,
    input  wire [                           3:0] tx_way_long,
    input  wire [                           3:0] tx_way_recent,
    input  wire [                           3:0] tx_way_exclude,
    input  wire [                          23:0] tx_way_tags,
    input  wire [          `DN_QPC_OVERFLOW-1:0] tx_ovf_exclude,
    input  wire                                  tx_contended,
    input  wire [                           5:0] tx_contended_tag,
    input  wire                                  rx_st1_valid,
    input  wire [                           1:0] rx_pin,
    input  wire [                 `DN_QPN_W-1:0] rx_qpn,
    input  wire [                         127:0] rx_word,
    input  wire [                           3:0] rx_way_valid,
    input  wire [                           3:0] rx_way_reserved,
    input  wire [                           3:0] rx_way_pinned,
    input  wire [                           3:0] rx_way_long,
    input  wire [                           3:0] rx_way_recent,
    input  wire [                           3:0] rx_way_exclude,
    input  wire [                          23:0] rx_way_tags,
    input  wire [          `DN_QPC_OVERFLOW-1:0] rx_ovf_exclude,
    input  wire                                  rx_contended,
    input  wire [                           5:0] rx_contended_tag,
    input  wire [          `DN_QPC_OVERFLOW-1:0] ovf_valid,
    input  wire [          `DN_QPC_OVERFLOW-1:0] ovf_reserved,
    input  wire [          `DN_QPC_OVERFLOW-1:0] ovf_pinned,
    input  wire [`DN_QPC_OVERFLOW*`DN_QPN_W-1:0] ovf_qpns,
    input  wire [          `DN_QPC_OVERFLOW-1:0] ovf_long,
    input  wire [                     MSHRS-1:0] mshr_valid,
    input  wire [           MSHRS*`DN_QPN_W-1:0] mshr_qpns,
    input  wire                                  mshr_free,
    input  wire [                       WBS-1:0] wb_live,
    input  wire [             WBS*`DN_QPN_W-1:0] wb_qpns,
    input  wire [                       WBS-1:0] wb_failed,
    input  wire                                  wb_free_any,
    input  wire                                  wb_free_spare,
    input  wire [                           2:0] alloc_mshr,
    input  wire                                  fill_done,
    input  wire [                           2:0] fill_mshr,
    input  wire                                  fill_err,
    output wire                                  tx_grant,
    output wire                                  tx_want,
    output wire                                  tx_respond,
    output wire [                           1:0] tx_status,
    output wire                                  tx_do_pin,
    output wire [               `DN_CSLOT_W-1:0] tx_hit_slot,
    output wire                                  tx_join,
    output wire [                           2:0] tx_join_mshr,
    output wire                                  tx_park,
    output wire                                  tx_alloc,
    output wire                                  tx_state_write,
    output wire                                  tx_mark,
    output wire [                           1:0] tx_mark_way,
    output wire                                  tx_set_contended,
    output wire                                  tx_clear_contended,
    output wire                                  rx_grant,
    output wire                                  rx_want,
    output wire                                  rx_respond,
    output wire [                           1:0] rx_status,
    output wire                                  rx_do_pin,
    output wire [               `DN_CSLOT_W-1:0] rx_hit_slot,
    output wire                                  rx_join,
    output wire [                           2:0] rx_join_mshr,
    output wire                                  rx_park,
    output wire                                  rx_alloc,
    output wire                                  rx_mark,
    output wire [                           1:0] rx_mark_way,
    output wire                                  rx_set_contended,
    output wire                                  rx_clear_contended,
    output wire                                  any_alloc,
    output wire [               `DN_CSLOT_W-1:0] alloc_slot,
    output wire                                  alloc_set,
    output wire [                           3:0] alloc_ovf,
    output wire [                 `DN_QPN_W-1:0] alloc_qpn,
    output wire                                  alloc_wb_hit,
    output wire [                           2:0] alloc_wb_index,
    output wire                                  alloc_create,
    output wire                                  any_evict,
    output wire [               `DN_CSLOT_W-1:0] evict_slot,
    output wire                                  wb_alloc,
    output wire [                 `DN_QPN_W-1:0] wb_alloc_qpn,
    output wire                                  wb_lock,
    output wire [                           2:0] wb_lock_index,
    output wire                                  wb_drop,
    output wire [                           2:0] wb_drop_index,
    output wire                                  bitmap_wr_en,
    output wire [                           6:0] bitmap_wr_addr,
    output wire [                         127:0] bitmap_wr_data
);

  localparam QPN_W = `DN_QPN_W;
  localparam SLOT_W = `DN_CSLOT_W;

  // ==========================================================================
  // Probes
  // ==========================================================================
  // The receive side never changes state, the bitmap or the write-back
  // buffer, and the raw hits stay inside the probes.
  // slang lint_off unused-but-set-net
  /* verilator lint_off UNUSEDSIGNAL */
  wire              tx_hit;
  wire              rx_hit;
  wire              rx_state_write;
  wire              rx_bitmap_set;
  wire              rx_bitmap_clear;
  wire              rx_wb_drop;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-net
  wire [SLOT_W-1:0] tx_alloc_slot;
  wire              tx_alloc_set;
  wire [       3:0] tx_alloc_ovf;
  wire              tx_evict;
  wire [SLOT_W-1:0] tx_evict_slot;
  wire [ QPN_W-1:0] tx_evict_qpn;
  wire              tx_wb_hit;
  wire [       2:0] tx_wb_index;
  wire              tx_bitmap_set;
  wire              tx_bitmap_clear;

  wire [SLOT_W-1:0] rx_alloc_slot;
  wire              rx_alloc_set;
  wire [       3:0] rx_alloc_ovf;
  wire              rx_evict;
  wire [SLOT_W-1:0] rx_evict_slot;
  wire [ QPN_W-1:0] rx_evict_qpn;
  wire              rx_wb_hit;
  wire [       2:0] rx_wb_index;

  reg               prio_tx_reg;
  reg               create_loaded_reg;
  reg               create_failed_reg;
  reg  [       2:0] create_mshr_reg;

  // overflow entries held long, from the registered pin counts
  reg     [4:0] ovf_long_count;
  integer       i;

  always @(*) begin
    ovf_long_count = 5'd0;
    for (i = 0; i < `DN_QPC_OVERFLOW; i = i + 1) begin
      ovf_long_count = ovf_long_count + {4'd0, ovf_long[i]};
    end
  end

  assign tx_grant = tx_want && (!rx_want || prio_tx_reg);
  assign rx_grant = rx_want && !tx_grant;

  dn_qpc_probe #(
      .MSHRS(MSHRS),
      .WBS  (WBS)
  ) u_tx_probe (
      .req_valid      (tx_st1_valid),
      .req_create     (tx_op == `DN_QPCOP_CREATE),
      .req_destroy    (tx_op == `DN_QPCOP_DESTROY),
      .req_state      (tx_op == `DN_QPCOP_STATE),
      .req_pin        (tx_pin),
      .req_qpn        (tx_qpn),
      .valid_bit      (tx_word[tx_qpn[6:0]]),
      .create_loaded  (create_loaded_reg),
      .create_failed  (create_failed_reg),
      .way_valid      (tx_way_valid),
      .way_reserved   (tx_way_reserved),
      .way_pinned     (tx_way_pinned),
      .way_long       (tx_way_long),
      .way_recent     (tx_way_recent),
      .way_exclude    (tx_way_exclude),
      .way_tags       (tx_way_tags),
      .ovf_valid      (ovf_valid),
      .ovf_reserved   (ovf_reserved),
      .ovf_pinned     (ovf_pinned),
      .ovf_exclude    (tx_ovf_exclude),
      .ovf_qpns       (ovf_qpns),
      .ovf_long       (ovf_long),
      .ovf_long_count (ovf_long_count),
      .mshr_valid     (mshr_valid),
      .mshr_qpns      (mshr_qpns),
      .mshr_free      (mshr_free),
      .wb_live        (wb_live),
      .wb_qpns        (wb_qpns),
      .wb_failed      (wb_failed),
      .wb_free        (wb_free_any),
      .wb_spare       (wb_free_spare),
      .contended      (tx_contended),
      .contended_tag  (tx_contended_tag),
      .grant          (tx_grant),
      .hit            (tx_hit),
      .hit_slot       (tx_hit_slot),
      .want_alloc     (tx_want),
      .respond        (tx_respond),
      .status         (tx_status),
      .pin            (tx_do_pin),
      .merge          (tx_join),
      .merge_mshr     (tx_join_mshr),
      .park           (tx_park),
      .alloc          (tx_alloc),
      .alloc_slot     (tx_alloc_slot),
      .alloc_set_way  (tx_alloc_set),
      .alloc_ovf      (tx_alloc_ovf),
      .evict          (tx_evict),
      .evict_slot     (tx_evict_slot),
      .evict_qpn      (tx_evict_qpn),
      .wb_hit         (tx_wb_hit),
      .wb_index       (tx_wb_index),
      .wb_drop        (wb_drop),
      .state_write    (tx_state_write),
      .mark_recent    (tx_mark),
      .mark_way       (tx_mark_way),
      .set_contended  (tx_set_contended),
      .clear_contended(tx_clear_contended),
      .bitmap_set     (tx_bitmap_set),
      .bitmap_clear   (tx_bitmap_clear)
  );

  dn_qpc_probe #(
      .MSHRS(MSHRS),
      .WBS  (WBS)
  ) u_rx_probe (
      .req_valid      (rx_st1_valid),
      .req_create     (1'b0),
      .req_destroy    (1'b0),
      .req_state      (1'b0),
      .req_pin        (rx_pin),
      .req_qpn        (rx_qpn),
      .valid_bit      (rx_word[rx_qpn[6:0]]),
      .create_loaded  (1'b0),
      .create_failed  (1'b0),
      .way_valid      (rx_way_valid),
      .way_reserved   (rx_way_reserved),
      .way_pinned     (rx_way_pinned),
      .way_long       (rx_way_long),
      .way_recent     (rx_way_recent),
      .way_exclude    (rx_way_exclude),
      .way_tags       (rx_way_tags),
      .ovf_valid      (ovf_valid),
      .ovf_reserved   (ovf_reserved),
      .ovf_pinned     (ovf_pinned),
      .ovf_exclude    (rx_ovf_exclude),
      .ovf_qpns       (ovf_qpns),
      .ovf_long       (ovf_long),
      .ovf_long_count (ovf_long_count),
      .mshr_valid     (mshr_valid),
      .mshr_qpns      (mshr_qpns),
      .mshr_free      (mshr_free),
      .wb_live        (wb_live),
      .wb_qpns        (wb_qpns),
      .wb_failed      (wb_failed),
      .wb_free        (wb_free_any),
      .wb_spare       (wb_free_spare),
      .contended      (rx_contended),
      .contended_tag  (rx_contended_tag),
      .grant          (rx_grant),
      .hit            (rx_hit),
      .hit_slot       (rx_hit_slot),
      .want_alloc     (rx_want),
      .respond        (rx_respond),
      .status         (rx_status),
      .pin            (rx_do_pin),
      .merge          (rx_join),
      .merge_mshr     (rx_join_mshr),
      .park           (rx_park),
      .alloc          (rx_alloc),
      .alloc_slot     (rx_alloc_slot),
      .alloc_set_way  (rx_alloc_set),
      .alloc_ovf      (rx_alloc_ovf),
      .evict          (rx_evict),
      .evict_slot     (rx_evict_slot),
      .evict_qpn      (rx_evict_qpn),
      .wb_hit         (rx_wb_hit),
      .wb_index       (rx_wb_index),
      .wb_drop        (rx_wb_drop),
      .state_write    (rx_state_write),
      .mark_recent    (rx_mark),
      .mark_way       (rx_mark_way),
      .set_contended  (rx_set_contended),
      .clear_contended(rx_clear_contended),
      .bitmap_set     (rx_bitmap_set),
      .bitmap_clear   (rx_bitmap_clear)
  );

  // ==========================================================================
  // Granted allocation
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      prio_tx_reg <= 1'b0;
    end else if (tx_want && rx_want) begin
      prio_tx_reg <= !prio_tx_reg;
    end
  end

  assign any_alloc = tx_alloc || rx_alloc;
  assign any_evict = tx_evict || rx_evict;
  assign alloc_slot = tx_alloc ? tx_alloc_slot : rx_alloc_slot;
  assign alloc_set = tx_alloc ? tx_alloc_set : rx_alloc_set;
  assign alloc_ovf = tx_alloc ? tx_alloc_ovf : rx_alloc_ovf;
  assign alloc_qpn = tx_alloc ? tx_qpn : rx_qpn;
  assign alloc_wb_hit = tx_alloc ? tx_wb_hit : rx_wb_hit;
  assign alloc_wb_index = tx_alloc ? tx_wb_index : rx_wb_index;
  assign evict_slot = tx_evict ? tx_evict_slot : rx_evict_slot;

  wire [QPN_W-1:0] evict_qpn = tx_evict ? tx_evict_qpn : rx_evict_qpn;

  assign wb_alloc      = any_evict;
  assign wb_alloc_qpn  = evict_qpn;
  assign wb_lock       = any_alloc && alloc_wb_hit;
  assign wb_lock_index = alloc_wb_index;
  assign wb_drop_index = tx_wb_index;

  // ==========================================================================
  // Create load
  // ==========================================================================
  // A create that misses loads the line and waits on its own miss. The fill
  // result of that miss is its answer, because a failed fill leaves nothing
  // for the replay to find.
  wire tx_create = tx_st1_valid && tx_op == `DN_QPCOP_CREATE;

  assign alloc_create = tx_create && tx_alloc;

  always @(posedge clk) begin
    if (rst) begin
      create_loaded_reg <= 1'b0;
      create_failed_reg <= 1'b0;
    end else if (alloc_create) begin
      create_loaded_reg <= 1'b1;
      create_failed_reg <= 1'b0;
    end else if (tx_create && tx_respond) begin
      create_loaded_reg <= 1'b0;
    end else if (create_loaded_reg && fill_done && fill_mshr == create_mshr_reg) begin
      create_failed_reg <= fill_err;
    end
  end

  always @(posedge clk) begin
    if (alloc_create) begin
      create_mshr_reg <= alloc_mshr;
    end
  end

  // bitmap read-modify-write, only commands change it
  wire [127:0] tx_bit = {127'd0, 1'b1} << tx_qpn[6:0];
  assign bitmap_wr_en   = tx_bitmap_set || tx_bitmap_clear;
  assign bitmap_wr_addr = tx_qpn[13:7];
  assign bitmap_wr_data = tx_bitmap_set ? (tx_word | tx_bit) : (tx_word & ~tx_bit);

endmodule
