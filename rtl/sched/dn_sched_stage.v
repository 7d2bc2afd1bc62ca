// ----------------------------------------------------------------------------
// dn_sched_stage.v
// Request staging contexts, many QPs in flight
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_stage #(
    parameter CONTEXTS = 16
) (
    input wire                 clk,
    input wire                 rst,
    // Only the weights, the staging limit and the acknowledge interval are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // staging rings
    input  wire [                          7:0] ring_valid,
    input  wire [`DN_NUM_CLASS*`DN_CSLOT_W-1:0] ring_head,
    input  wire [                          7:0] ring_wake,
    output wire                                 ring_pop,
    output wire [                          2:0] ring_pop_class,

    // state operations
    output wire                   op_valid,
    input  wire                   op_ready,
    output wire [  `DN_SOP_W-1:0] op_kind,
    output wire [`DN_CSLOT_W-1:0] op_cslot,
    output wire [`DN_WSLOT_W-1:0] op_wslot,
    output wire [            7:0] op_gen,
    output wire [           31:0] op_offset,
    output wire [  `DN_PSN_W-1:0] op_psn,
    output wire                   op_done,
    output wire                   op_packet,
    output wire                   op_release,
    output wire                   op_set_error,
    output wire                   op_rd_inc,
    output wire [            7:0] op_ack_count,
    output wire                   op_first_write,
    output wire                   op_front,
    output wire [  `DN_PSN_W-1:0] op_last_psn,
    output wire [`DN_SCONN_W-1:0] op_conn,
    input  wire                   rsp_valid,
    input  wire                   rsp_ok,
    input  wire [   `DN_SQ_W-1:0] rsp_qp,
    input  wire [   `DN_SW_W-1:0] rsp_info,
    input  wire [   `DN_SP_W-1:0] rsp_first,

    // connection segment
    output wire                    m_sctx_valid,
    input  wire                    m_sctx_ready,
    output wire [`DN_CTXREQ_W-1:0] m_sctx_data,
    input  wire                    s_sctx_rsp_valid,
    // Only the status, the tag and the connection segment are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_CTXRSP_W-1:0] s_sctx_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // WQE body
    output wire                   m_swrd_valid,
    input  wire                   m_swrd_ready,
    output wire [`DN_WSLOT_W-1:0] m_swrd_data,
    input  wire                   s_swrd_rsp_valid,
    input  wire [  `DN_WQE_W-1:0] s_swrd_rsp_data,

    // key checks and translation
    output wire                  m_skey_valid,
    input  wire                  m_skey_ready,
    output wire [`DN_KREQ_W-1:0] m_skey_data,
    input  wire                  s_skey_rsp_valid,
    // The context is the low part of the tag, and the rest is not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_KRSP_W-1:0] s_skey_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // cells
    output wire                      m_alloc_valid,
    input  wire                      m_alloc_ready,
    output wire [   `DN_ALLOC_W-1:0] m_alloc_data,
    input  wire                      s_alloc_rsp_valid,
    // The grant bit and the cells are read, the echoed request is not.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_ALLOCRSP_W-1:0] s_alloc_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                      m_dfree_valid,
    input  wire                      m_dfree_ready,
    output wire [    `DN_CELL_W-1:0] m_dfree_data,

    // payload reads
    output wire                     m_prd_valid,
    input  wire                     m_prd_ready,
    output wire [ `DN_PRDREQ_W-1:0] m_prd_data,
    input  wire [`DN_NUM_CLASS-1:0] prd_room,

    // WQE PSN ranges
    output wire                  m_wpsn_valid,
    input  wire                  m_wpsn_ready,
    output wire [`DN_WPSN_W-1:0] m_wpsn_data,

    // discards of staged packets
    input wire                   disc_valid,
    input wire [`DN_CSLOT_W-1:0] disc_cslot,
    input wire                   disc_kind,
    input wire [  `DN_PSN_W-1:0] disc_psn,

    // packet table
    input  wire [               8:0] pt_avail,
    output wire                      pt_hold_valid,
    output wire [               2:0] pt_hold_class,
    output wire                      pt_unhold_valid,
    output wire [               2:0] pt_unhold_class,
    output wire                      pt_drop_valid,
    output wire [               2:0] pt_drop_class,
    output wire                      pt_return_valid,
    output wire [               2:0] pt_return_class,
    input  wire                      create_ready,
    input  wire [`DN_PT_ENTRY_W-1:0] create_entry,
    output wire                      create_valid,
    output wire [   `DN_CSLOT_W-1:0] create_cslot,
    output wire [   `DN_WSLOT_W-1:0] create_wslot,
    output wire [   `DN_CLASS_W-1:0] create_class,
    output wire [     `DN_PSN_W-1:0] create_psn,
    output wire [              13:0] create_bytes,
    output wire [               5:0] create_reads,
    output wire [     `DN_PKT_W-1:0] create_desc,
    output wire                      create_discard,

    // packets committed, for the rate limiters
    output wire                   charge_valid,
    output wire [`DN_CSLOT_W-1:0] charge_cslot,
    output wire [           12:0] charge_pay,
    output wire [            7:0] charge_opcode,

    // request packets that left the packet table
    input wire        sent_valid,
    input wire [ 2:0] sent_class,
    input wire [13:0] sent_bytes
);

  localparam N = CONTEXTS;
  localparam CTX_W = 4;
  localparam PIECES = 4;
  localparam PIECE_W = `DN_SPIECE_W;
  localparam TRANS_W = `DN_STRANS_W;
  localparam CELLS_W = `DN_PKT_MAX_CELLS * `DN_CELL_W;

  // connections between the stages
  wire                       alloc_cells;
  wire [          CTX_W-1:0] alloc_index;
  wire                       alloc_load;
  wire [              N-1:0] alloc_mask;
  wire                       alloc_room;
  wire                       answer;
  wire [          CTX_W-1:0] answer_ctx;
  wire [          CTX_W-1:0] body_ctx;
  wire                       body_load;
  wire [              N-1:0] body_mask;
  wire [            CTX_W:0] body_pick;
  wire [            N*5-1:0] cells_table;
  wire [           N*13-1:0] check_done_table;
  wire [            N*3-1:0] check_piece_table;
  wire [            N*3-1:0] class_table;
  wire [           N*64-1:0] cmp_table;
  wire                       commit_packet;
  wire [    `DN_SCONN_W-1:0] conn_fields;
  wire                       conn_load;
  wire [              N-1:0] conn_mask;
  wire [            CTX_W:0] conn_pick;
  wire [  N*`DN_SCONN_W-1:0] conn_table;
  wire [  N*`DN_CSLOT_W-1:0] cslot_table;
  wire [          CTX_W-1:0] dfree_ctx;
  wire                       dfree_last;
  wire                       dfree_load;
  wire [              N-1:0] dfree_mask;
  wire [            CTX_W:0] dfree_pick;
  wire [              N-1:0] disc_hit;
  wire [            N*8-1:0] error_table;
  wire [          CTX_W-1:0] fin_ctx;
  wire                       fin_end;
  wire                       fin_load;
  wire                       fin_reads;
  wire                       fin_take;
  wire                       fin_valid;
  wire [          CTX_W-1:0] finish_ctx;
  wire                       finish_valid;
  wire [     N*`DN_SP_W-1:0] first_table;
  wire [              N-1:0] free_mask;
  wire [              N-1:0] front;
  wire [          CTX_W-1:0] grant_ctx;
  wire                       grant_ctx_valid;
  wire                       grant_ok;
  wire [      N*CELLS_W-1:0] grant_table;
  wire [           N*32-1:0] imm_table;
  wire [     N*`DN_SW_W-1:0] info_table;
  wire [          CTX_W-1:0] key_index;
  wire                       key_load;
  wire [              N-1:0] key_want;
  wire [            N*2-1:0] kind_table;
  wire [               12:0] kr_done;
  wire [               12:0] kr_part;
  wire                       kr_piece_done;
  wire [                2:0] kr_piece_index;
  wire [                5:0] kr_reads;
  wire [        TRANS_W-1:0] kr_trans;
  wire                       kr_valid;
  wire [          CTX_W-1:0] krsp_ctx;
  wire [                2:0] krsp_status;
  wire [              N-1:0] last;
  wire [    `DN_CSLOT_W-1:0] new_cslot;
  wire                       new_ctx;
  wire [          CTX_W-1:0] new_index;
  wire [           N*32-1:0] new_offset_table;
  wire                       op_answer;
  wire [          CTX_W-1:0] op_ctx;
  wire [          CTX_W-1:0] op_index;
  wire                       op_load;
  wire [              N-1:0] op_mask;
  wire [              N-1:0] op_release_flags;
  wire                       op_taken;
  wire [            N*8-1:0] opcode_table;
  wire [    N*`DN_SOP_W-1:0] opk_table;
  wire [           N*13-1:0] pay_table;
  wire [                2:0] pick_class;
  wire [(N * PIECES)*32-1:0] piece_key_table;
  wire [(N * PIECES)*13-1:0] piece_len_table;
  wire [ (N * PIECES)*6-1:0] piece_row_table;
  wire [(N * PIECES)*64-1:0] piece_va_table;
  wire [            N*3-1:0] pieces_table;
  wire [                4:0] plan_cells;
  wire [          CTX_W-1:0] plan_ctx;
  wire [                7:0] plan_error;
  wire [                1:0] plan_kind;
  wire                       plan_last;
  wire [               31:0] plan_new_offset;
  wire [                7:0] plan_opcode;
  wire [               12:0] plan_pay;
  wire [ PIECES*PIECE_W-1:0] plan_piece;
  wire [                2:0] plan_pieces;
  wire [      `DN_PSN_W-1:0] plan_span;
  wire [               31:0] plan_total;
  wire                       plan_valid;
  wire [      `DN_PSN_W-1:0] plan_wqe_span;
  wire [     N*`DN_SQ_W-1:0] qp_table;
  wire [           N*64-1:0] raddr_table;
  wire [          CTX_W-1:0] read_done_ctx;
  wire                       read_done_valid;
  wire [            N*6-1:0] reads_table;
  wire [           N*32-1:0] rkey_table;
  wire [          CTX_W-1:0] sctx_rsp_ctx;
  wire [    N*`DN_PSN_W-1:0] span_table;
  wire [              N-1:0] stale;
  wire [            N*4-1:0] state_table;
  wire [           N*64-1:0] swap_table;
  wire [           N*32-1:0] total_table;
  wire [          CTX_W-1:0] track1_ctx;
  wire [      `DN_SOP_W-1:0] track1_kind;
  wire                       track1_valid;
  wire [            N*4-1:0] trans_count_table;
  wire [              N-1:0] wake;
  wire [          CTX_W-1:0] withdraw_index;
  wire                       withdraw_load;
  wire [              N-1:0] withdraw_mask;
  wire [    N*`DN_PSN_W-1:0] wqe_span_table;
  wire [              N-1:0] wqe_key_done;
  wire [            N*8-1:0] wqe_key_error_table;
  wire [              N-1:0] wqe_key_busy;
  wire [              N-1:0] wqe_key_late;

  dn_sched_stage_ctx #(
      .CONTEXTS(CONTEXTS),
      .CTX_W(CTX_W),
      .PIECES(PIECES)
  ) u_ctx (
      .clk(clk),
      .rst(rst),
      .ring_wake(ring_wake),
      .rsp_ok(rsp_ok),
      .rsp_qp(rsp_qp),
      .rsp_info(rsp_info),
      .rsp_first(rsp_first),
      .s_sctx_rsp_valid(s_sctx_rsp_valid),
      .s_sctx_rsp_data(s_sctx_rsp_data),
      .s_swrd_rsp_valid(s_swrd_rsp_valid),
      .s_swrd_rsp_data(s_swrd_rsp_data),
      .s_alloc_rsp_valid(s_alloc_rsp_valid),
      .s_alloc_rsp_data(s_alloc_rsp_data),
      .pt_unhold_valid(pt_unhold_valid),
      .pt_unhold_class(pt_unhold_class),
      .pt_drop_valid(pt_drop_valid),
      .pt_drop_class(pt_drop_class),
      .alloc_cells(alloc_cells),
      .alloc_index(alloc_index),
      .alloc_load(alloc_load),
      .alloc_room(alloc_room),
      .answer(answer),
      .answer_ctx(answer_ctx),
      .body_ctx(body_ctx),
      .body_load(body_load),
      .body_pick(body_pick),
      .commit_packet(commit_packet),
      .conn_fields(conn_fields),
      .conn_load(conn_load),
      .conn_pick(conn_pick),
      .dfree_ctx(dfree_ctx),
      .dfree_last(dfree_last),
      .dfree_load(dfree_load),
      .dfree_pick(dfree_pick),
      .disc_hit(disc_hit),
      .fin_ctx(fin_ctx),
      .fin_end(fin_end),
      .fin_load(fin_load),
      .fin_reads(fin_reads),
      .fin_take(fin_take),
      .fin_valid(fin_valid),
      .finish_ctx(finish_ctx),
      .grant_ctx(grant_ctx),
      .grant_ctx_valid(grant_ctx_valid),
      .grant_ok(grant_ok),
      .key_index(key_index),
      .key_load(key_load),
      .kr_done(kr_done),
      .kr_part(kr_part),
      .kr_piece_done(kr_piece_done),
      .kr_piece_index(kr_piece_index),
      .kr_reads(kr_reads),
      .kr_valid(kr_valid),
      .krsp_ctx(krsp_ctx),
      .krsp_status(krsp_status),
      .new_cslot(new_cslot),
      .new_ctx(new_ctx),
      .new_index(new_index),
      .op_answer(op_answer),
      .op_ctx(op_ctx),
      .op_index(op_index),
      .op_load(op_load),
      .op_taken(op_taken),
      .pick_class(pick_class),
      .plan_cells(plan_cells),
      .plan_ctx(plan_ctx),
      .plan_error(plan_error),
      .plan_kind(plan_kind),
      .plan_last(plan_last),
      .plan_new_offset(plan_new_offset),
      .plan_opcode(plan_opcode),
      .plan_pay(plan_pay),
      .plan_piece(plan_piece),
      .plan_pieces(plan_pieces),
      .plan_span(plan_span),
      .plan_total(plan_total),
      .plan_valid(plan_valid),
      .plan_wqe_span(plan_wqe_span),
      .read_done_ctx(read_done_ctx),
      .read_done_valid(read_done_valid),
      .sctx_rsp_ctx(sctx_rsp_ctx),
      .track1_kind(track1_kind),
      .withdraw_index(withdraw_index),
      .withdraw_load(withdraw_load),
      .wqe_key_done(wqe_key_done),
      .wqe_key_error_table(wqe_key_error_table),
      .wqe_key_busy(wqe_key_busy),
      .wqe_key_late(wqe_key_late),
      .alloc_mask(alloc_mask),
      .body_mask(body_mask),
      .cells_table(cells_table),
      .check_done_table(check_done_table),
      .check_piece_table(check_piece_table),
      .class_table(class_table),
      .cmp_table(cmp_table),
      .conn_mask(conn_mask),
      .conn_table(conn_table),
      .cslot_table(cslot_table),
      .dfree_mask(dfree_mask),
      .error_table(error_table),
      .first_table(first_table),
      .free_mask(free_mask),
      .front(front),
      .grant_table(grant_table),
      .imm_table(imm_table),
      .info_table(info_table),
      .key_want(key_want),
      .kind_table(kind_table),
      .last(last),
      .new_offset_table(new_offset_table),
      .op_mask(op_mask),
      .opcode_table(opcode_table),
      .opk_table(opk_table),
      .pay_table(pay_table),
      .piece_key_table(piece_key_table),
      .piece_len_table(piece_len_table),
      .piece_row_table(piece_row_table),
      .piece_va_table(piece_va_table),
      .pieces_table(pieces_table),
      .qp_table(qp_table),
      .raddr_table(raddr_table),
      .reads_table(reads_table),
      .op_release_flags(op_release_flags),
      .rkey_table(rkey_table),
      .span_table(span_table),
      .stale(stale),
      .state_table(state_table),
      .swap_table(swap_table),
      .total_table(total_table),
      .trans_count_table(trans_count_table),
      .wake(wake),
      .withdraw_mask(withdraw_mask),
      .wqe_span_table(wqe_span_table)
  );

  dn_sched_stage_cells #(
      .CONTEXTS(CONTEXTS),
      .CTX_W(CTX_W)
  ) u_cells (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .ring_valid(ring_valid),
      .ring_head(ring_head),
      .ring_wake(ring_wake),
      .ring_pop(ring_pop),
      .ring_pop_class(ring_pop_class),
      .rsp_valid(rsp_valid),
      .rsp_ok(rsp_ok),
      .m_alloc_valid(m_alloc_valid),
      .m_alloc_ready(m_alloc_ready),
      .m_alloc_data(m_alloc_data),
      .s_alloc_rsp_valid(s_alloc_rsp_valid),
      .s_alloc_rsp_data(s_alloc_rsp_data),
      .m_dfree_valid(m_dfree_valid),
      .m_dfree_ready(m_dfree_ready),
      .m_dfree_data(m_dfree_data),
      .pt_avail(pt_avail),
      .pt_hold_valid(pt_hold_valid),
      .pt_hold_class(pt_hold_class),
      .pt_return_valid(pt_return_valid),
      .pt_return_class(pt_return_class),
      .charge_valid(charge_valid),
      .charge_cslot(charge_cslot),
      .charge_pay(charge_pay),
      .charge_opcode(charge_opcode),
      .sent_valid(sent_valid),
      .sent_class(sent_class),
      .sent_bytes(sent_bytes),
      .alloc_mask(alloc_mask),
      .cells_table(cells_table),
      .class_table(class_table),
      .cslot_table(cslot_table),
      .dfree_mask(dfree_mask),
      .fin_load(fin_load),
      .free_mask(free_mask),
      .grant_table(grant_table),
      .kind_table(kind_table),
      .op_answer(op_answer),
      .op_ctx(op_ctx),
      .op_taken(op_taken),
      .opcode_table(opcode_table),
      .pay_table(pay_table),
      .state_table(state_table),
      .track1_ctx(track1_ctx),
      .track1_kind(track1_kind),
      .track1_valid(track1_valid),
      .wake(wake),
      .withdraw_mask(withdraw_mask),
      .alloc_cells(alloc_cells),
      .alloc_index(alloc_index),
      .alloc_load(alloc_load),
      .alloc_room(alloc_room),
      .answer(answer),
      .answer_ctx(answer_ctx),
      .commit_packet(commit_packet),
      .dfree_ctx(dfree_ctx),
      .dfree_last(dfree_last),
      .dfree_load(dfree_load),
      .dfree_pick(dfree_pick),
      .finish_ctx(finish_ctx),
      .finish_valid(finish_valid),
      .grant_ctx(grant_ctx),
      .grant_ctx_valid(grant_ctx_valid),
      .grant_ok(grant_ok),
      .new_cslot(new_cslot),
      .new_ctx(new_ctx),
      .new_index(new_index),
      .pick_class(pick_class),
      .withdraw_index(withdraw_index),
      .withdraw_load(withdraw_load)
  );

  dn_sched_stage_issue #(
      .CONTEXTS(CONTEXTS),
      .CTX_W(CTX_W),
      .PIECES(PIECES)
  ) u_issue (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .op_valid(op_valid),
      .op_ready(op_ready),
      .op_kind(op_kind),
      .op_cslot(op_cslot),
      .op_wslot(op_wslot),
      .op_gen(op_gen),
      .op_offset(op_offset),
      .op_psn(op_psn),
      .op_done(op_done),
      .op_packet(op_packet),
      .op_release(op_release),
      .op_set_error(op_set_error),
      .op_rd_inc(op_rd_inc),
      .op_ack_count(op_ack_count),
      .op_first_write(op_first_write),
      .op_front(op_front),
      .op_last_psn(op_last_psn),
      .op_conn(op_conn),
      .m_sctx_valid(m_sctx_valid),
      .m_sctx_ready(m_sctx_ready),
      .m_sctx_data(m_sctx_data),
      .s_sctx_rsp_data(s_sctx_rsp_data),
      .m_swrd_valid(m_swrd_valid),
      .m_swrd_ready(m_swrd_ready),
      .m_swrd_data(m_swrd_data),
      .s_swrd_rsp_valid(s_swrd_rsp_valid),
      .s_swrd_rsp_data(s_swrd_rsp_data),
      .m_skey_valid(m_skey_valid),
      .m_skey_ready(m_skey_ready),
      .m_skey_data(m_skey_data),
      .s_skey_rsp_valid(s_skey_rsp_valid),
      .s_skey_rsp_data(s_skey_rsp_data),
      .body_mask(body_mask),
      .check_done_table(check_done_table),
      .check_piece_table(check_piece_table),
      .conn_mask(conn_mask),
      .conn_table(conn_table),
      .cslot_table(cslot_table),
      .first_table(first_table),
      .front(front),
      .info_table(info_table),
      .key_want(key_want),
      .kind_table(kind_table),
      .last(last),
      .new_offset_table(new_offset_table),
      .op_mask(op_mask),
      .op_release_flags(op_release_flags),
      .opk_table(opk_table),
      .piece_key_table(piece_key_table),
      .piece_len_table(piece_len_table),
      .piece_row_table(piece_row_table),
      .piece_va_table(piece_va_table),
      .qp_table(qp_table),
      .span_table(span_table),
      .trans_count_table(trans_count_table),
      .wqe_span_table(wqe_span_table),
      .body_ctx(body_ctx),
      .body_load(body_load),
      .body_pick(body_pick),
      .conn_fields(conn_fields),
      .conn_load(conn_load),
      .conn_pick(conn_pick),
      .key_index(key_index),
      .key_load(key_load),
      .kr_done(kr_done),
      .kr_part(kr_part),
      .kr_piece_done(kr_piece_done),
      .kr_piece_index(kr_piece_index),
      .kr_reads(kr_reads),
      .kr_trans(kr_trans),
      .kr_valid(kr_valid),
      .krsp_ctx(krsp_ctx),
      .krsp_status(krsp_status),
      .op_answer(op_answer),
      .op_ctx(op_ctx),
      .op_index(op_index),
      .op_load(op_load),
      .op_taken(op_taken),
      .plan_cells(plan_cells),
      .plan_ctx(plan_ctx),
      .plan_error(plan_error),
      .plan_kind(plan_kind),
      .plan_last(plan_last),
      .plan_new_offset(plan_new_offset),
      .plan_opcode(plan_opcode),
      .plan_pay(plan_pay),
      .plan_piece(plan_piece),
      .plan_pieces(plan_pieces),
      .plan_span(plan_span),
      .plan_total(plan_total),
      .plan_valid(plan_valid),
      .plan_wqe_span(plan_wqe_span),
      .sctx_rsp_ctx(sctx_rsp_ctx),
      .track1_ctx(track1_ctx),
      .track1_kind(track1_kind),
      .track1_valid(track1_valid),
      .wqe_key_busy(wqe_key_busy),
      .wqe_key_late(wqe_key_late),
      .wqe_key_done(wqe_key_done),
      .wqe_key_error_table(wqe_key_error_table)
  );

  dn_sched_stage_finish #(
      .CONTEXTS(CONTEXTS),
      .CTX_W(CTX_W),
      .PIECES(PIECES)
  ) u_finish (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .m_prd_valid(m_prd_valid),
      .m_prd_ready(m_prd_ready),
      .m_prd_data(m_prd_data),
      .prd_room(prd_room),
      .m_wpsn_valid(m_wpsn_valid),
      .m_wpsn_ready(m_wpsn_ready),
      .m_wpsn_data(m_wpsn_data),
      .disc_valid(disc_valid),
      .disc_cslot(disc_cslot),
      .disc_kind(disc_kind),
      .disc_psn(disc_psn),
      .create_ready(create_ready),
      .create_entry(create_entry),
      .create_valid(create_valid),
      .create_cslot(create_cslot),
      .create_wslot(create_wslot),
      .create_class(create_class),
      .create_psn(create_psn),
      .create_bytes(create_bytes),
      .create_reads(create_reads),
      .create_desc(create_desc),
      .create_discard(create_discard),
      .cells_table(cells_table),
      .class_table(class_table),
      .cmp_table(cmp_table),
      .cslot_table(cslot_table),
      .error_table(error_table),
      .finish_ctx(finish_ctx),
      .finish_valid(finish_valid),
      .first_table(first_table),
      .grant_table(grant_table),
      .imm_table(imm_table),
      .info_table(info_table),
      .kind_table(kind_table),
      .kr_trans(kr_trans),
      .kr_valid(kr_valid),
      .krsp_ctx(krsp_ctx),
      .krsp_status(krsp_status),
      .last(last),
      .opcode_table(opcode_table),
      .pay_table(pay_table),
      .piece_len_table(piece_len_table),
      .piece_row_table(piece_row_table),
      .piece_va_table(piece_va_table),
      .pieces_table(pieces_table),
      .qp_table(qp_table),
      .raddr_table(raddr_table),
      .reads_table(reads_table),
      .rkey_table(rkey_table),
      .stale(stale),
      .swap_table(swap_table),
      .total_table(total_table),
      .trans_count_table(trans_count_table),
      .wqe_span_table(wqe_span_table),
      .disc_hit(disc_hit),
      .fin_ctx(fin_ctx),
      .fin_end(fin_end),
      .fin_load(fin_load),
      .fin_reads(fin_reads),
      .fin_take(fin_take),
      .fin_valid(fin_valid),
      .read_done_ctx(read_done_ctx),
      .read_done_valid(read_done_valid)
  );

endmodule
