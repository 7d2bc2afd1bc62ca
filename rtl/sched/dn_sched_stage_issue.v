// ----------------------------------------------------------------------------
// dn_sched_stage_issue.v
// Staging requests, plans and key checks
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_stage_issue #(
    parameter CONTEXTS = 16,
    parameter CTX_W    = 4,
    parameter PIECES   = 4
) (
    input  wire                              clk,
    input  wire                              rst,
    // Only part of this port is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             `DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                               op_valid,
    input  wire                              op_ready,
    output reg  [             `DN_SOP_W-1:0] op_kind,
    output reg  [           `DN_CSLOT_W-1:0] op_cslot,
    output reg  [           `DN_WSLOT_W-1:0] op_wslot,
    output reg  [                       7:0] op_gen,
    output reg  [                      31:0] op_offset,
    output reg  [             `DN_PSN_W-1:0] op_psn,
    output reg                               op_done,
    output reg                               op_packet,
    output reg                               op_release,
    output reg                               op_set_error,
    output reg                               op_rd_inc,
    output reg  [                       7:0] op_ack_count,
    output reg                               op_first_write,
    output reg                               op_front,
    output reg  [             `DN_PSN_W-1:0] op_last_psn,
    output reg  [           `DN_SCONN_W-1:0] op_conn,
    output wire                              m_sctx_valid,
    input  wire                              m_sctx_ready,
    output wire [          `DN_CTXREQ_W-1:0] m_sctx_data,
    // Only part of this port is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `DN_CTXRSP_W-1:0] s_sctx_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                              m_swrd_valid,
    input  wire                              m_swrd_ready,
    output wire [           `DN_WSLOT_W-1:0] m_swrd_data,
    input  wire                              s_swrd_rsp_valid,
    // Only part of this port is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             `DN_WQE_W-1:0] s_swrd_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                              m_skey_valid,
    input  wire                              m_skey_ready,
    output wire [            `DN_KREQ_W-1:0] m_skey_data,
    input  wire                              s_skey_rsp_valid,
    // Only part of this port is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            `DN_KRSP_W-1:0] s_skey_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              CONTEXTS-1:0] body_mask,
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           CONTEXTS*13-1:0] check_done_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            CONTEXTS*3-1:0] check_piece_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              CONTEXTS-1:0] conn_mask,
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  CONTEXTS*`DN_SCONN_W-1:0] conn_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  CONTEXTS*`DN_CSLOT_W-1:0] cslot_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     CONTEXTS*`DN_SP_W-1:0] first_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              CONTEXTS-1:0] front,
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     CONTEXTS*`DN_SW_W-1:0] info_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              CONTEXTS-1:0] key_want,
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            CONTEXTS*2-1:0] kind_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              CONTEXTS-1:0] last,
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           CONTEXTS*32-1:0] new_offset_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              CONTEXTS-1:0] op_mask,
    input  wire [              CONTEXTS-1:0] op_release_flags,
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    CONTEXTS*`DN_SOP_W-1:0] opk_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [(CONTEXTS * PIECES)*32-1:0] piece_key_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [(CONTEXTS * PIECES)*13-1:0] piece_len_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ (CONTEXTS * PIECES)*6-1:0] piece_row_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [(CONTEXTS * PIECES)*64-1:0] piece_va_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     CONTEXTS*`DN_SQ_W-1:0] qp_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    CONTEXTS*`DN_PSN_W-1:0] span_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            CONTEXTS*4-1:0] trans_count_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    CONTEXTS*`DN_PSN_W-1:0] wqe_span_table,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                 CTX_W-1:0] body_ctx,
    output wire                              body_load,
    output wire [                   CTX_W:0] body_pick,
    output wire [           `DN_SCONN_W-1:0] conn_fields,
    output wire                              conn_load,
    output wire [                   CTX_W:0] conn_pick,
    output wire [                 CTX_W-1:0] key_index,
    output wire                              key_load,
    output reg  [                      12:0] kr_done,
    output wire [                      12:0] kr_part,
    output wire                              kr_piece_done,
    output reg  [                       2:0] kr_piece_index,
    output wire [                       5:0] kr_reads,
    output wire [          `DN_STRANS_W-1:0] kr_trans,
    output wire                              kr_valid,
    output reg  [                 CTX_W-1:0] krsp_ctx,
    output reg  [                       2:0] krsp_status,
    output wire                              op_answer,
    output wire [                 CTX_W-1:0] op_ctx,
    output wire [                 CTX_W-1:0] op_index,
    output wire                              op_load,
    output wire                              op_taken,
    output wire [                       4:0] plan_cells,
    output wire [                 CTX_W-1:0] plan_ctx,
    output wire [                       7:0] plan_error,
    output wire [                       1:0] plan_kind,
    output wire                              plan_last,
    output wire [                      31:0] plan_new_offset,
    output wire [                       7:0] plan_opcode,
    output wire [                      12:0] plan_pay,
    output wire [   PIECES*`DN_SPIECE_W-1:0] plan_piece,
    output wire [                       2:0] plan_pieces,
    output wire [             `DN_PSN_W-1:0] plan_span,
    output wire [                      31:0] plan_total,
    output wire                              plan_valid,
    output wire [             `DN_PSN_W-1:0] plan_wqe_span,
    output wire [                 CTX_W-1:0] sctx_rsp_ctx,
    output wire [                 CTX_W-1:0] track1_ctx,
    output wire [             `DN_SOP_W-1:0] track1_kind,
    output wire                              track1_valid,
    output wire [              CONTEXTS-1:0] wqe_key_busy,
    output wire [              CONTEXTS-1:0] wqe_key_late,
    output wire [              CONTEXTS-1:0] wqe_key_done,
    output wire [            CONTEXTS*8-1:0] wqe_key_error_table
);

  localparam N = CONTEXTS;
  localparam PIECE_W = `DN_SPIECE_W;

  // Round robin from a pointer, returned as {found, index}.
  function [CTX_W:0] pick_from;
    input [N-1:0] mask;
    input [CTX_W-1:0] start;
    integer n;
    reg [CTX_W-1:0] index;
    begin
      pick_from = {(CTX_W + 1) {1'b0}};
      for (n = N - 1; n >= 0; n = n - 1) begin
        index = start + n[CTX_W-1:0];
        if (mask[index]) begin
          pick_from = {1'b1, index};
        end
      end
    end
  endfunction

  function is_fetch;
    input [`DN_WOP_W-1:0] wop;
    begin
      is_fetch = (wop == `DN_WOP_READ) || (wop == `DN_WOP_CMP_SWAP) || (wop == `DN_WOP_FETCH_ADD);
    end
  endfunction

  function [2:0] pmtu_of;
    input [2:0] code;
    begin
      pmtu_of = (code < `DN_PMTU_1024) ? `DN_PMTU_1024 : (code > `DN_PMTU_4096) ? `DN_PMTU_4096 : code;
    end
  endfunction

  // context records
  // Records keep every field, and each step reads only some.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           12:0] piece_len_at  [0:N*PIECES-1];
  wire [   `DN_SP_W-1:0] first_at      [       0:N-1];
  wire [            3:0] trans_count_at[       0:N-1];
  wire [   `DN_SW_W-1:0] info_at       [       0:N-1];
  wire [           63:0] piece_va_at   [0:N*PIECES-1];
  wire [  `DN_PSN_W-1:0] span_at       [       0:N-1];
  wire [           12:0] check_done_at [       0:N-1];
  wire [`DN_SCONN_W-1:0] conn_at       [       0:N-1];
  wire [  `DN_PSN_W-1:0] wqe_span_at   [       0:N-1];
  wire [            1:0] kind_at       [       0:N-1];
  wire [            5:0] piece_row_at  [0:N*PIECES-1];
  wire [           31:0] piece_key_at  [0:N*PIECES-1];
  wire [           31:0] new_offset_at [       0:N-1];
  wire [  `DN_SOP_W-1:0] opk_at        [       0:N-1];
  wire [            2:0] check_piece_at[       0:N-1];
  wire [   `DN_SQ_W-1:0] qp_at         [       0:N-1];
  wire [`DN_CSLOT_W-1:0] cslot_at      [       0:N-1];
  /* verilator lint_on UNUSEDSIGNAL */

  genvar entry;

  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_record
      assign first_at[entry] = first_table[entry*`DN_SP_W+:`DN_SP_W];
      assign trans_count_at[entry] = trans_count_table[entry*4+:4];
      assign info_at[entry] = info_table[entry*`DN_SW_W+:`DN_SW_W];
      assign span_at[entry] = span_table[entry*`DN_PSN_W+:`DN_PSN_W];
      assign check_done_at[entry] = check_done_table[entry*13+:13];
      assign conn_at[entry] = conn_table[entry*`DN_SCONN_W+:`DN_SCONN_W];
      assign wqe_span_at[entry] = wqe_span_table[entry*`DN_PSN_W+:`DN_PSN_W];
      assign kind_at[entry] = kind_table[entry*2+:2];
      assign new_offset_at[entry] = new_offset_table[entry*32+:32];
      assign opk_at[entry] = opk_table[entry*`DN_SOP_W+:`DN_SOP_W];
      assign check_piece_at[entry] = check_piece_table[entry*3+:3];
      assign qp_at[entry] = qp_table[entry*`DN_SQ_W+:`DN_SQ_W];
      assign cslot_at[entry] = cslot_table[entry*`DN_CSLOT_W+:`DN_CSLOT_W];
    end
    for (entry = 0; entry < N * PIECES; entry = entry + 1) begin : g_piece
      assign piece_len_at[entry] = piece_len_table[entry*13+:13];
      assign piece_va_at[entry]  = piece_va_table[entry*64+:64];
      assign piece_row_at[entry] = piece_row_table[entry*6+:6];
      assign piece_key_at[entry] = piece_key_table[entry*32+:32];
    end
  endgenerate

  // ==========================================================================
  // State operations
  // ==========================================================================
  // The operation port answers exactly two cycles after it takes an
  // operation, so the context of each answer is known from a short shift.
  reg  [    CTX_W-1:0] op_rr_reg;
  reg  [    CTX_W-1:0] op_ctx_reg;
  reg                  track0_valid_reg;
  reg  [    CTX_W-1:0] track0_ctx_reg;
  reg  [`DN_SOP_W-1:0] track0_kind_reg;
  reg                  track1_valid_reg;
  reg  [    CTX_W-1:0] track1_ctx_reg;
  reg  [`DN_SOP_W-1:0] track1_kind_reg;
  wire [      CTX_W:0] op_pick = pick_from(op_mask, op_rr_reg);
  assign op_load = (!op_valid || op_ready) && op_pick[CTX_W];
  assign op_index = op_pick[CTX_W-1:0];
  assign op_taken = op_valid && op_ready;
  assign op_answer = (op_kind == `DN_SOP_LOAD_QP) || (op_kind == `DN_SOP_CONN) ||
                                 (op_kind == `DN_SOP_LOAD_WQE) || (op_kind == `DN_SOP_COMMIT);

  // fields of the picked context
  // Records keep every field, and each step reads only some.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_SQ_W-1:0] oq = qp_at[op_index];
  wire [`DN_SW_W-1:0] oinfo = info_at[op_index];
  /* verilator lint_on UNUSEDSIGNAL */
  wire                ofirst = !first_at[op_index][`DN_SP_VALID];
  wire                ofetch = is_fetch(oinfo[`DN_SW_OP]);
  wire                olast = last[op_index];
  wire [         7:0] oack = oq[`DN_SQ_ACK_COUNT];
  wire                oackreq = olast || ofetch || (oack + 1'b1 >= cfg[`DN_CFG_ACK_REQ_INTV]);

  always @(posedge clk) begin
    if (rst) begin
      op_valid         <= 1'b0;
      op_rr_reg        <= {CTX_W{1'b0}};
      op_kind          <= `DN_SOP_LOAD_QP;
      op_wslot         <= {`DN_WSLOT_W{1'b0}};
      op_front         <= 1'b0;
      track0_valid_reg <= 1'b0;
      track1_valid_reg <= 1'b0;
    end else begin
      track0_valid_reg <= op_taken && op_answer;
      track0_ctx_reg   <= op_ctx_reg;
      track0_kind_reg  <= op_kind;
      track1_valid_reg <= track0_valid_reg;
      track1_ctx_reg   <= track0_ctx_reg;
      track1_kind_reg  <= track0_kind_reg;
      if (op_taken) begin
        op_valid <= 1'b0;
      end
      if (op_load) begin
        op_valid <= 1'b1;
        op_rr_reg <= op_index + 1'b1;
        op_ctx_reg <= op_index;
        op_kind <= opk_at[op_index];
        op_cslot <= cslot_at[op_index];
        // A load comes before the context holds its QP's record.
        op_wslot <= (opk_at[op_index] == `DN_SOP_LOAD_QP) ? {`DN_WSLOT_W{1'b0}} : oq[`DN_SQ_CUR];
        op_gen <= oq[`DN_SQ_GEN];
        op_release <= op_release_flags[op_index];
        op_front <= front[op_index] && ofirst;
        op_conn <= conn_at[op_index];
        op_offset <= (opk_at[op_index] == `DN_SOP_CREDIT_PARK) ? {27'd0, oq[`DN_SQ_RD_OUT]} : 32'd0;
        op_psn <= oq[`DN_SQ_PSN];
        op_done <= 1'b1;
        op_packet <= 1'b0;
        op_set_error <= (kind_at[op_index] == `DN_SKIND_ERROR);
        op_rd_inc <= 1'b0;
        op_ack_count <= oack;
        op_first_write <= 1'b0;
        op_last_psn <= oq[`DN_SQ_PSN];
        // A failed or flushed WQE records its range as holding no PSN, so a
        // rewind that walks it again sends no second range.
        if ((opk_at[op_index] == `DN_SOP_COMMIT) && ((kind_at[op_index] == `DN_SKIND_ERROR) ||
                                                    (kind_at[op_index] == `DN_SKIND_FLUSH))) begin
          op_first_write <= ofirst;
          op_last_psn    <= oq[`DN_SQ_PSN] - 1'b1;
        end
        // The kind is left from the context's last plan, so only a commit
        // reads it.
        if ((opk_at[op_index] == `DN_SOP_COMMIT) && (kind_at[op_index] == `DN_SKIND_PACKET)) begin
          op_offset      <= new_offset_at[op_index];
          op_psn         <= oq[`DN_SQ_PSN] + span_at[op_index];
          op_done        <= olast;
          op_packet      <= 1'b1;
          op_rd_inc      <= ofetch && ofirst;
          op_ack_count   <= oackreq ? 8'd0 : oack + 1'b1;
          op_first_write <= ofirst;
          op_last_psn    <= oq[`DN_SQ_PSN] + wqe_span_at[op_index] - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Connection segments
  // ==========================================================================
  reg             sctx_valid_reg;
  reg [CTX_W-1:0] sctx_ctx_reg;
  reg [CTX_W-1:0] conn_rr_reg;
  assign conn_pick = pick_from(conn_mask, conn_rr_reg);
  assign conn_load = !sctx_valid_reg && conn_pick[CTX_W];
  assign sctx_rsp_ctx = s_sctx_rsp_data[16+:CTX_W];
  // Only the fields kept per slot are read from the segment.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_QPC_CONN_W-1:0] conn = s_sctx_rsp_data[`DN_CTXRSP_CONN];
  /* verilator lint_on UNUSEDSIGNAL */
  assign conn_fields = {
    conn[`DN_QPC_SCQN],
    conn[`DN_QPC_TIMEOUT],
    conn[`DN_QPC_RNR_RETRY],
    conn[`DN_QPC_RETRY_CNT],
    conn[`DN_QPC_MAX_RD_ATOM],
    conn[`DN_QPC_PD],
    conn[`DN_QPC_PMTU]
  };

  always @(posedge clk) begin
    if (rst) begin
      sctx_valid_reg <= 1'b0;
      conn_rr_reg    <= {CTX_W{1'b0}};
    end else begin
      if (sctx_valid_reg && m_sctx_ready) begin
        sctx_valid_reg <= 1'b0;
      end
      if (conn_load) begin
        sctx_valid_reg <= 1'b1;
        sctx_ctx_reg   <= conn_pick[CTX_W-1:0];
        conn_rr_reg    <= conn_pick[CTX_W-1:0] + 1'b1;
      end
    end
  end

  assign m_sctx_valid = sctx_valid_reg;
  assign m_sctx_data = {
    {(8 - CTX_W) {1'b0}}, sctx_ctx_reg, `DN_PIN_NONE, qp_at[sctx_ctx_reg][`DN_SQ_QPN]
  };

  // ==========================================================================
  // WQE bodies
  // ==========================================================================
  // Bodies come back in order, so the contexts wait in a queue.
  reg             swrd_valid_reg;
  reg [CTX_W-1:0] swrd_ctx_reg;
  reg [CTX_W-1:0] body_rr_reg;
  assign body_pick = pick_from(body_mask, body_rr_reg);
  assign body_load = !swrd_valid_reg && body_pick[CTX_W];
  wire body_ctx_valid;

  always @(posedge clk) begin
    if (rst) begin
      swrd_valid_reg <= 1'b0;
      body_rr_reg    <= {CTX_W{1'b0}};
    end else begin
      if (swrd_valid_reg && m_swrd_ready) begin
        swrd_valid_reg <= 1'b0;
      end
      if (body_load) begin
        swrd_valid_reg <= 1'b1;
        swrd_ctx_reg   <= body_pick[CTX_W-1:0];
        body_rr_reg    <= body_pick[CTX_W-1:0] + 1'b1;
      end
    end
  end

  assign m_swrd_valid = swrd_valid_reg;
  assign m_swrd_data  = qp_at[swrd_ctx_reg][`DN_SQ_CUR];

  dn_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(N)
  ) u_body_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(swrd_valid_reg && m_swrd_ready),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (swrd_ctx_reg),
      .m_valid(body_ctx_valid),
      .m_ready(s_swrd_rsp_valid),
      .m_data (body_ctx),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // ==========================================================================
  // Packet plan
  // ==========================================================================
  // Records keep every field, and each step reads only some.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_SQ_W-1:0] body_qp = qp_at[body_ctx];
  /* verilator lint_on UNUSEDSIGNAL */

  wire [                3:0] plan_check;
  wire                       plan_check_write;
  wire [`DN_WQE_SGE_W*4-1:0] plan_check_sge;

  dn_sched_plan #(
      .CTX_W(CTX_W)
  ) u_plan (
      .clk           (clk),
      .rst           (rst),
      .in_valid      (s_swrd_rsp_valid && body_ctx_valid),
      .in_ctx        (body_ctx),
      .in_body       (s_swrd_rsp_data),
      .in_offset     (body_qp[`DN_SQ_OFFSET]),
      .in_pmtu       (pmtu_of(body_qp[`DN_SQ_PMTU])),
      .out_valid     (plan_valid),
      .out_ctx       (plan_ctx),
      .out_kind      (plan_kind),
      .out_error     (plan_error),
      .out_total     (plan_total),
      .out_pay       (plan_pay),
      .out_last      (plan_last),
      .out_span      (plan_span),
      .out_wqe_span  (plan_wqe_span),
      .out_new_offset(plan_new_offset),
      .out_opcode    (plan_opcode),
      .out_pieces    (plan_pieces),
      .out_piece     (plan_piece),
      .out_cells     (plan_cells),
      .out_check     (plan_check),
      .out_check_write(plan_check_write),
      .out_check_sge (plan_check_sge)
  );

  // ==========================================================================
  // Whole-WQE key checks
  // ==========================================================================
  wire                       wqe_key_valid;
  wire                       wqe_key_take;
  wire [     `DN_KREQ_W-1:0] wqe_key_data;
  wire                       wqe_key_answer = s_skey_rsp_valid &&
                                              s_skey_rsp_data[`DN_KRSP_TAG_WQE];

  dn_sched_wqe_keys #(
      .CONTEXTS(CONTEXTS),
      .CTX_W   (CTX_W)
  ) u_wqe_keys (
      .clk        (clk),
      .rst        (rst),
      .plan_valid (plan_valid),
      .plan_ctx   (plan_ctx),
      .plan_check (plan_check),
      .plan_write (plan_check_write),
      .plan_sge   (plan_check_sge),
      .plan_pd    (qp_at[plan_ctx][`DN_SQ_PD]),
      .req_valid  (wqe_key_valid),
      .req_take   (wqe_key_take),
      .req_data   (wqe_key_data),
      .rsp_valid  (wqe_key_answer),
      .rsp_data   (s_skey_rsp_data),
      .busy       (wqe_key_busy),
      .late       (wqe_key_late),
      .done       (wqe_key_done),
      .error_table(wqe_key_error_table)
  );

  // ==========================================================================
  // Key checks
  // ==========================================================================
  // Each context has one check out at a time, and checks of different
  // contexts are answered in any order. The tag is the context and the
  // check's number within its packet. The pick is registered before the
  // request is formed, to keep the round robin and the piece select apart.
  reg                   skey_valid_reg;
  reg  [`DN_KREQ_W-1:0] skey_data_reg;
  reg  [     CTX_W-1:0] key_rr_reg;
  reg                   kpick_valid_reg;
  reg  [     CTX_W-1:0] kpick_ctx_reg;
  wire                  key_move = kpick_valid_reg && (!skey_valid_reg || m_skey_ready);
  // Piece checks go first, because their contexts hold cells.
  assign wqe_key_take = wqe_key_valid && !kpick_valid_reg && (!skey_valid_reg || m_skey_ready);
  wire [       CTX_W:0] key_pick = pick_from(key_want, key_rr_reg);
  assign key_load  = (!kpick_valid_reg || key_move) && key_pick[CTX_W];
  assign key_index = key_pick[CTX_W-1:0];
  // Records keep every field, and each step reads only some.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CTX_W+1:0] key_at = {kpick_ctx_reg, check_piece_at[kpick_ctx_reg][1:0]};
  wire [PIECE_W-1:0] key_piece = {
    piece_key_at[key_at], piece_row_at[key_at], piece_len_at[key_at], piece_va_at[key_at]
  };
  /* verilator lint_on UNUSEDSIGNAL */
  wire [12:0] key_done = check_done_at[kpick_ctx_reg];

  always @(posedge clk) begin
    if (rst) begin
      skey_valid_reg  <= 1'b0;
      kpick_valid_reg <= 1'b0;
      kpick_ctx_reg   <= {CTX_W{1'b0}};
      key_rr_reg      <= {CTX_W{1'b0}};
    end else begin
      if (skey_valid_reg && m_skey_ready) begin
        skey_valid_reg <= 1'b0;
      end
      if (key_move) begin
        kpick_valid_reg <= 1'b0;
      end
      if (key_load) begin
        kpick_valid_reg <= 1'b1;
        kpick_ctx_reg   <= key_index;
        key_rr_reg      <= key_index + 1'b1;
      end
      if (wqe_key_take) begin
        skey_valid_reg <= 1'b1;
        skey_data_reg  <= wqe_key_data;
      end
      if (key_move) begin
        skey_valid_reg              <= 1'b1;
        skey_data_reg               <= {`DN_KREQ_W{1'b0}};
        skey_data_reg[`DN_KREQ_KEY] <= key_piece[`DN_SPIECE_KEY];
        skey_data_reg[`DN_KREQ_VA]  <= key_piece[`DN_SPIECE_VA] + {51'd0, key_done};
        skey_data_reg[`DN_KREQ_LEN] <= {19'd0, key_piece[`DN_SPIECE_LEN] - key_done};
        skey_data_reg[`DN_KREQ_PD]  <= qp_at[kpick_ctx_reg][`DN_SQ_PD];
        skey_data_reg[`DN_KREQ_TAG] <= {9'd0, trans_count_at[kpick_ctx_reg][2:0], kpick_ctx_reg};
      end
    end
  end

  assign m_skey_valid = skey_valid_reg;
  assign m_skey_data  = skey_data_reg;

  // Answers pass two register stages, the first selecting the context's
  // piece and the second cutting it at the page end, so neither stage holds
  // the whole chain of adders.
  reg                  kr1_valid_reg;
  // The context is the low part of the tag, and the rest is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_KRSP_W-1:0] kr1_data_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      kr1_valid_reg <= 1'b0;
    end else begin
      kr1_valid_reg <= s_skey_rsp_valid && !s_skey_rsp_data[`DN_KRSP_TAG_WQE];
    end
    kr1_data_reg <= s_skey_rsp_data;
  end

  wire [CTX_W-1:0] kr1_ctx = kr1_data_reg[89+:CTX_W];
  wire [      2:0] kr1_index = check_piece_at[kr1_ctx];
  wire [CTX_W+1:0] kr1_at = {kr1_ctx, kr1_index[1:0]};
  wire [     12:0] kr1_done = check_done_at[kr1_ctx];
  wire [     12:0] kr1_piece_len = piece_len_at[kr1_at];
  wire [      6:0] kr1_va_low = piece_va_at[kr1_at][6:0];
  // Only the row part of the reach is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     13:0] kr1_reach = {7'd0, kr1_va_low} + {1'b0, kr1_done};
  /* verilator lint_on UNUSEDSIGNAL */

  reg              kr_valid_reg;
  reg  [     63:0] krsp_pa;
  reg  [     21:0] krsp_left;
  reg  [     12:0] kr_piece_len;
  reg  [     12:0] kr_len;
  reg  [      6:0] kr_lead;
  reg  [      5:0] kr_row;

  always @(posedge clk) begin
    if (rst) begin
      kr_valid_reg <= 1'b0;
    end else begin
      kr_valid_reg <= kr1_valid_reg;
    end
    krsp_ctx       <= kr1_ctx;
    krsp_status    <= kr1_data_reg[`DN_KRSP_STATUS];
    krsp_pa        <= kr1_data_reg[`DN_KRSP_PA];
    krsp_left      <= kr1_data_reg[`DN_KRSP_PAGE_LEFT];
    kr_piece_index <= kr1_index;
    kr_done        <= kr1_done;
    kr_piece_len   <= kr1_piece_len;
    kr_len         <= kr1_piece_len - kr1_done;
    kr_lead        <= kr1_reach[6:0];
    kr_row         <= piece_row_at[kr1_at] + kr1_reach[12:7];
  end

  assign kr_part = ((krsp_left != 22'd0) && (krsp_left < {9'd0, kr_len})) ?
                                krsp_left[12:0] : kr_len;
  // Only the row part of the reach is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] kr_rows = ({7'd0, kr_lead} + {1'd0, kr_part} + 14'd127) >> 7;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 2:0] kr_first_beats = 3'd4 - {1'b0, krsp_pa[8:7]};
  assign kr_reads = (kr_rows <= {11'd0, kr_first_beats}) ? 6'd1 :
                                 6'd1 + ((kr_rows[5:0] - {3'd0, kr_first_beats} + 6'd3) >> 2);
  assign kr_piece_done = (kr_done + kr_part == kr_piece_len);
  assign kr_trans = {kr_row, kr_part, krsp_pa};

  assign kr_valid = kr_valid_reg;
  assign op_ctx = op_ctx_reg;
  assign track1_ctx = track1_ctx_reg;
  assign track1_kind = track1_kind_reg;
  assign track1_valid = track1_valid_reg;

endmodule
