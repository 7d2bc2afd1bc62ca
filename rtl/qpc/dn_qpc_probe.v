// ----------------------------------------------------------------------------
// dn_qpc_probe.v
// Context cache tag check and placement decision
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc_probe #(
    parameter MSHRS = 8,
    parameter WBS   = 8
) (
    // request
    input  wire                       req_valid,
    input  wire                       req_create,
    input  wire                       req_destroy,
    input  wire                       req_state,
    input  wire [                1:0] req_pin,
    input  wire [      `DN_QPN_W-1:0] req_qpn,
    input  wire                       valid_bit,
    // create whose own load has landed
    input  wire                       create_loaded,
    input  wire                       create_failed,
    // ways of the set
    input  wire [                3:0] way_valid,
    input  wire [                3:0] way_reserved,
    input  wire [                3:0] way_pinned,
    input  wire [                3:0] way_long,
    input  wire [                3:0] way_recent,
    input  wire [                3:0] way_exclude,
    input  wire [               23:0] way_tags,
    // overflow entries
    input  wire [               15:0] ovf_valid,
    input  wire [               15:0] ovf_reserved,
    input  wire [               15:0] ovf_pinned,
    input  wire [               15:0] ovf_exclude,
    input  wire [   16*`DN_QPN_W-1:0] ovf_qpns,
    input  wire [               15:0] ovf_long,
    input  wire [                4:0] ovf_long_count,
    // misses and write-backs
    input  wire [          MSHRS-1:0] mshr_valid,
    input  wire [MSHRS*`DN_QPN_W-1:0] mshr_qpns,
    input  wire                       mshr_free,
    input  wire [            WBS-1:0] wb_live,
    input  wire [  WBS*`DN_QPN_W-1:0] wb_qpns,
    input  wire [            WBS-1:0] wb_failed,
    input  wire                       wb_free,
    input  wire                       wb_spare,
    // contended set
    input  wire                       contended,
    input  wire [                5:0] contended_tag,
    // allocation grant
    input  wire                       grant,
    // decisions
    output wire                       hit,
    output wire [    `DN_CSLOT_W-1:0] hit_slot,
    output wire                       want_alloc,
    output reg                        respond,
    output reg  [                1:0] status,
    output reg                        pin,
    output reg                        merge,
    output wire [                2:0] merge_mshr,
    output reg                        park,
    output reg                        alloc,
    output wire [    `DN_CSLOT_W-1:0] alloc_slot,
    output wire                       alloc_set_way,
    output wire [                3:0] alloc_ovf,
    output reg                        evict,
    output wire [    `DN_CSLOT_W-1:0] evict_slot,
    output wire [      `DN_QPN_W-1:0] evict_qpn,
    output wire                       wb_hit,
    output wire [                2:0] wb_index,
    output reg                        wb_drop,
    output reg                        state_write,
    output reg                        mark_recent,
    output wire [                1:0] mark_way,
    output reg                        set_contended,
    output reg                        clear_contended,
    output reg                        bitmap_set,
    output reg                        bitmap_clear
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam LONG_WAYS_MAX = 3;
  // Three overflow entries are never held long, so a crowded set's long
  // holds can't take every entry that its short holds could load into.
  localparam LONG_OVF_MAX = 13;

  // ==========================================================================
  // Encoders
  // ==========================================================================
  function [1:0] first4;
    input [3:0] vector;
    integer i;
    begin
      first4 = 2'd0;
      for (i = 3; i >= 0; i = i - 1) begin
        if (vector[i]) first4 = i[1:0];
      end
    end
  endfunction

  function [3:0] first16;
    input [15:0] vector;
    integer i;
    begin
      first16 = 4'd0;
      for (i = 15; i >= 0; i = i - 1) begin
        if (vector[i]) first16 = i[3:0];
      end
    end
  endfunction

  function [2:0] first8;
    input [7:0] vector;
    integer i;
    begin
      first8 = 3'd0;
      for (i = 7; i >= 0; i = i - 1) begin
        if (vector[i]) first8 = i[2:0];
      end
    end
  endfunction

  // ==========================================================================
  // Tag compare
  // ==========================================================================
  wire [      5:0] qpn_tag = req_qpn[13:8];
  wire [      7:0] qpn_set = req_qpn[7:0];
  wire [      3:0] way_hit;
  wire [     15:0] ovf_hit;
  wire [MSHRS-1:0] mshr_match;
  wire [  WBS-1:0] wb_match;

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_way
      assign way_hit[g] = way_valid[g] && (way_tags[6*g+:6] == qpn_tag);
    end
    for (g = 0; g < 16; g = g + 1) begin : g_ovf
      assign ovf_hit[g] = ovf_valid[g] && (ovf_qpns[`DN_QPN_W*g+:`DN_QPN_W] == req_qpn);
    end
    for (g = 0; g < MSHRS; g = g + 1) begin : g_mshr
      assign mshr_match[g] = mshr_valid[g] && (mshr_qpns[`DN_QPN_W*g+:`DN_QPN_W] == req_qpn);
    end
    for (g = 0; g < WBS; g = g + 1) begin : g_wb
      assign wb_match[g] = wb_live[g] && (wb_qpns[`DN_QPN_W*g+:`DN_QPN_W] == req_qpn);
    end
  endgenerate

  wire       set_hit = |way_hit;
  wire       ovf_any = |ovf_hit;
  wire [1:0] hit_way = first4(way_hit);
  wire [3:0] hit_ovf = first16(ovf_hit);
  wire       mshr_hit = |mshr_match;

  assign hit        = req_valid && (set_hit || ovf_any);
  assign hit_slot   = set_hit ? {1'b0, qpn_set, hit_way} : {7'b1000000, hit_ovf};
  assign merge_mshr = first8(mshr_match);
  assign wb_hit     = |wb_match;
  assign wb_index   = first8(wb_match);

  wire wb_hit_failed = |(wb_match & wb_failed);

  // The last free write-back entry is kept for the victims of misses that
  // load a kept line. Every eviction could otherwise stop once all entries
  // hold failed writes, since only such a miss frees one.
  wire wb_room = wb_hit_failed ? wb_free : wb_spare;

  wire hit_pinned = set_hit ? |(way_hit & (way_pinned | way_exclude)) :
                              |(ovf_hit & (ovf_pinned | ovf_exclude));
  wire hit_long = set_hit ? |(way_hit & way_long) : 1'b1;

  // ==========================================================================
  // Long pin quota and contention
  // ==========================================================================
  wire [3:0] long_ways = way_valid & way_long;
  wire [2:0] long_count = {2'b00, long_ways[0]} + {2'b00, long_ways[1]} +
                          {2'b00, long_ways[2]} + {2'b00, long_ways[3]};
  wire quota_full = long_count >= LONG_WAYS_MAX;
  wire is_long = req_pin == `DN_PIN_LONG;
  wire own_waiter = contended && (contended_tag == qpn_tag);
  wire contended_block = is_long && contended && !own_waiter;

  // The count includes the hit entry only when it is held long already, and
  // such a hit is never refused.
  wire ovf_quota_full = ovf_long_count >= LONG_OVF_MAX;
  wire ovf_refused = is_long && !set_hit && ovf_any && !(|(ovf_hit & ovf_long)) && ovf_quota_full;

  // ==========================================================================
  // Placement
  // ==========================================================================
  wire [3:0] set_cand = ~way_reserved & ~(way_valid & way_pinned) & ~way_exclude;
  wire [3:0] set_empty = set_cand & ~way_valid;
  wire [3:0] set_old = set_cand & way_valid & ~way_recent;
  wire [1:0] set_pick = |set_empty ? first4(
      set_empty
  ) : |set_old ? first4(
      set_old
  ) : first4(
      set_cand
  );
  wire [15:0] ovf_cand = ~ovf_reserved & ~(ovf_valid & ovf_pinned) & ~ovf_exclude;
  wire [15:0] ovf_empty = ovf_cand & ~ovf_valid;
  wire [3:0] ovf_pick = |ovf_empty ? first16(ovf_empty) : first16(ovf_cand);
  wire use_set = |set_cand && !(is_long && quota_full);
  wire way_room = |set_cand && !quota_full;
  wire use_ovf = !use_set && |ovf_cand && !(is_long && ovf_quota_full);
  wire placed = use_set || use_ovf;
  wire victim_valid = use_set ? way_valid[set_pick] : ovf_valid[ovf_pick];
  wire [`DN_QPN_W-1:0] victim_qpn = use_set ? {way_tags[6*set_pick+:6], qpn_set} :
                                              ovf_qpns[`DN_QPN_W*ovf_pick+:`DN_QPN_W];

  assign alloc_set_way = use_set;
  assign alloc_ovf     = ovf_pick;
  assign alloc_slot    = use_set ? {1'b0, qpn_set, set_pick} : {7'b1000000, ovf_pick};

  // ==========================================================================
  // Eviction target
  // ==========================================================================
  // A hit evicts only on destroy or on a refused long pin, otherwise the
  // victim of a placement is evicted.
  wire evict_hit = hit;
  assign evict_slot = evict_hit ? hit_slot : alloc_slot;
  assign evict_qpn  = evict_hit ? req_qpn : victim_qpn;

  wire long_refused = is_long && set_hit && !hit_long && quota_full;
  wire miss = req_valid && !set_hit && !ovf_any;

  // A create loads only a QP that is nowhere in the engine, and is answered
  // on its replay after that load.
  wire create_answer = req_create && create_loaded;
  wire create_exists = req_create && !create_loaded &&
                       (valid_bit || set_hit || ovf_any || mshr_hit || wb_hit);
  wire may_load = req_create ? !create_answer && !create_exists : valid_bit;

  assign want_alloc = (hit && req_destroy && !hit_pinned) ||
                      (hit && !req_destroy && !contended_block && long_refused && !hit_pinned) ||
                      (hit && !req_destroy && !contended_block && ovf_refused && !hit_pinned &&
                       way_room) ||
                      (miss && !mshr_hit && !req_destroy && may_load && !contended_block && placed);

  assign mark_way = evict_hit ? hit_way : set_pick;

  // ==========================================================================
  // Decision
  // ==========================================================================
  always @(*) begin
    respond         = 1'b0;
    status          = `DN_CTXS_OK;
    pin             = 1'b0;
    merge           = 1'b0;
    park            = 1'b0;
    alloc           = 1'b0;
    evict           = 1'b0;
    state_write     = 1'b0;
    mark_recent     = 1'b0;
    set_contended   = 1'b0;
    clear_contended = 1'b0;
    bitmap_set      = 1'b0;
    bitmap_clear    = 1'b0;
    wb_drop         = 1'b0;

    if (req_valid) begin
      if (create_answer) begin
        respond    = 1'b1;
        status     = create_failed ? `DN_CTXS_HOST_ERR : `DN_CTXS_OK;
        bitmap_set = !create_failed;
      end else if (create_exists) begin
        respond = 1'b1;
        status  = `DN_CTXS_NO_QP;
      end else if (req_destroy) begin
        if (hit) begin
          if (hit_pinned) begin
            respond = 1'b1;
            status  = `DN_CTXS_RETRY;
          end else if (grant && wb_free) begin
            evict = 1'b1;
            park  = 1'b1;
          end else begin
            park = 1'b1;
          end
        end else if (mshr_hit) begin
          respond = 1'b1;
          status  = `DN_CTXS_RETRY;
        end else if (wb_hit && !wb_hit_failed) begin
          park = 1'b1;
        end else if (!valid_bit) begin
          respond = 1'b1;
          status  = `DN_CTXS_NO_QP;
        end else begin
          // the kept line of a failed write-back goes with the QP
          respond         = 1'b1;
          bitmap_clear    = 1'b1;
          clear_contended = own_waiter;
          wb_drop         = wb_hit_failed;
        end
      end else if (hit) begin
        if (contended_block) begin
          respond = 1'b1;
          status  = `DN_CTXS_RETRY;
        end else if (long_refused) begin
          respond = 1'b1;
          status  = `DN_CTXS_RETRY;
          evict   = grant && wb_spare && !hit_pinned;
        end else if (ovf_refused) begin
          // An unpinned entry is evicted when a way can take the long pin, so
          // the reload lands there. Otherwise the QP waits its turn.
          respond       = 1'b1;
          status        = `DN_CTXS_RETRY;
          evict         = grant && wb_spare && !hit_pinned && way_room;
          set_contended = !contended && !way_room;
        end else begin
          respond         = 1'b1;
          pin             = req_pin != `DN_PIN_NONE;
          state_write     = req_state;
          mark_recent     = set_hit;
          clear_contended = is_long && own_waiter;
        end
      end else if (mshr_hit) begin
        merge = 1'b1;
      end else if (!may_load) begin
        respond = 1'b1;
        status  = `DN_CTXS_NO_QP;
      end else if (contended_block) begin
        respond = 1'b1;
        status  = `DN_CTXS_RETRY;
      end else if (!placed) begin
        respond       = 1'b1;
        status        = `DN_CTXS_RETRY;
        set_contended = is_long && !contended;
      end else if (grant && mshr_free && (!victim_valid || wb_room)) begin
        alloc       = 1'b1;
        evict       = victim_valid;
        park        = 1'b1;
        mark_recent = use_set;
      end else begin
        park = 1'b1;
      end
    end
  end

endmodule
