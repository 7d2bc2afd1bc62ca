// ----------------------------------------------------------------------------
// dn_sched_stage_ctx.v
// Staging context table and its steps
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_stage_ctx #(
    parameter CONTEXTS = 16,
    parameter CTX_W    = 4,
    parameter PIECES   = 4
) (
    input  wire                                                 clk,
    input  wire                                                 rst,
    input  wire [                                          7:0] ring_wake,
    input  wire                                                 rsp_ok,
    // Only part of this port is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                 `DN_SQ_W-1:0] rsp_qp,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only part of this port is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                 `DN_SW_W-1:0] rsp_info,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only part of this port is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                 `DN_SP_W-1:0] rsp_first,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                                 s_sctx_rsp_valid,
    // Only part of this port is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                             `DN_CTXRSP_W-1:0] s_sctx_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                                 s_swrd_rsp_valid,
    // Only part of this port is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                `DN_WQE_W-1:0] s_swrd_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                                 s_alloc_rsp_valid,
    // Only part of this port is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                           `DN_ALLOCRSP_W-1:0] s_alloc_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                                                  pt_unhold_valid,
    output reg  [                                          2:0] pt_unhold_class,
    output reg                                                  pt_drop_valid,
    output reg  [                                          2:0] pt_drop_class,
    input  wire                                                 alloc_cells,
    input  wire [                                    CTX_W-1:0] alloc_index,
    input  wire                                                 alloc_load,
    input  wire                                                 alloc_room,
    input  wire                                                 answer,
    input  wire [                                    CTX_W-1:0] answer_ctx,
    input  wire [                                    CTX_W-1:0] body_ctx,
    input  wire                                                 body_load,
    // Only the index of the pick is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                      CTX_W:0] body_pick,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                                 commit_packet,
    input  wire [                              `DN_SCONN_W-1:0] conn_fields,
    input  wire                                                 conn_load,
    // Only the index of the pick is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                      CTX_W:0] conn_pick,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                                    CTX_W-1:0] dfree_ctx,
    input  wire                                                 dfree_last,
    input  wire                                                 dfree_load,
    // Only the index of the pick is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                      CTX_W:0] dfree_pick,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                                 CONTEXTS-1:0] disc_hit,
    input  wire [                                    CTX_W-1:0] fin_ctx,
    input  wire                                                 fin_end,
    input  wire                                                 fin_load,
    input  wire                                                 fin_reads,
    input  wire                                                 fin_take,
    input  wire                                                 fin_valid,
    input  wire [                                    CTX_W-1:0] finish_ctx,
    input  wire [                                    CTX_W-1:0] grant_ctx,
    input  wire                                                 grant_ctx_valid,
    input  wire                                                 grant_ok,
    input  wire [                                    CTX_W-1:0] key_index,
    input  wire                                                 key_load,
    input  wire [                                         12:0] kr_done,
    input  wire [                                         12:0] kr_part,
    input  wire                                                 kr_piece_done,
    input  wire [                                          2:0] kr_piece_index,
    input  wire [                                          5:0] kr_reads,
    input  wire                                                 kr_valid,
    input  wire [                                    CTX_W-1:0] krsp_ctx,
    input  wire [                                          2:0] krsp_status,
    input  wire [                              `DN_CSLOT_W-1:0] new_cslot,
    input  wire                                                 new_ctx,
    input  wire [                                    CTX_W-1:0] new_index,
    input  wire                                                 op_answer,
    input  wire [                                    CTX_W-1:0] op_ctx,
    input  wire [                                    CTX_W-1:0] op_index,
    input  wire                                                 op_load,
    input  wire                                                 op_taken,
    input  wire [                                          2:0] pick_class,
    input  wire [                                          4:0] plan_cells,
    input  wire [                                    CTX_W-1:0] plan_ctx,
    input  wire [                                          7:0] plan_error,
    input  wire [                                          1:0] plan_kind,
    input  wire                                                 plan_last,
    input  wire [                                         31:0] plan_new_offset,
    input  wire [                                          7:0] plan_opcode,
    input  wire [                                         12:0] plan_pay,
    input  wire [                      PIECES*`DN_SPIECE_W-1:0] plan_piece,
    input  wire [                                          2:0] plan_pieces,
    input  wire [                                `DN_PSN_W-1:0] plan_span,
    input  wire [                                         31:0] plan_total,
    input  wire                                                 plan_valid,
    input  wire [                                `DN_PSN_W-1:0] plan_wqe_span,
    input  wire [                                    CTX_W-1:0] read_done_ctx,
    input  wire                                                 read_done_valid,
    input  wire [                                    CTX_W-1:0] sctx_rsp_ctx,
    input  wire [                                `DN_SOP_W-1:0] track1_kind,
    input  wire [                                    CTX_W-1:0] withdraw_index,
    input  wire                                                 withdraw_load,
    input  wire [                                 CONTEXTS-1:0] wqe_key_done,
    input  wire [                               CONTEXTS*8-1:0] wqe_key_error_table,
    input  wire [                                 CONTEXTS-1:0] wqe_key_busy,
    input  wire [                                 CONTEXTS-1:0] wqe_key_late,
    output reg  [                                 CONTEXTS-1:0] alloc_mask,
    output reg  [                                 CONTEXTS-1:0] body_mask,
    output wire [                               CONTEXTS*5-1:0] cells_table,
    output wire [                              CONTEXTS*13-1:0] check_done_table,
    output wire [                               CONTEXTS*3-1:0] check_piece_table,
    output wire [                               CONTEXTS*3-1:0] class_table,
    output wire [                              CONTEXTS*64-1:0] cmp_table,
    output reg  [                                 CONTEXTS-1:0] conn_mask,
    output wire [                     CONTEXTS*`DN_SCONN_W-1:0] conn_table,
    output wire [                     CONTEXTS*`DN_CSLOT_W-1:0] cslot_table,
    output reg  [                                 CONTEXTS-1:0] dfree_mask,
    output wire [                               CONTEXTS*8-1:0] error_table,
    output wire [                        CONTEXTS*`DN_SP_W-1:0] first_table,
    output reg  [                                 CONTEXTS-1:0] free_mask,
    output wire [                                 CONTEXTS-1:0] front,
    output wire [CONTEXTS*(`DN_PKT_MAX_CELLS * `DN_CELL_W)-1:0] grant_table,
    output wire [                              CONTEXTS*32-1:0] imm_table,
    output wire [                        CONTEXTS*`DN_SW_W-1:0] info_table,
    output wire [                                 CONTEXTS-1:0] key_want,
    output wire [                               CONTEXTS*2-1:0] kind_table,
    output wire [                                 CONTEXTS-1:0] last,
    output wire [                              CONTEXTS*32-1:0] new_offset_table,
    output reg  [                                 CONTEXTS-1:0] op_mask,
    output wire [                               CONTEXTS*8-1:0] opcode_table,
    output wire [                       CONTEXTS*`DN_SOP_W-1:0] opk_table,
    output wire [                              CONTEXTS*13-1:0] pay_table,
    output wire [                   (CONTEXTS * PIECES)*32-1:0] piece_key_table,
    output wire [                   (CONTEXTS * PIECES)*13-1:0] piece_len_table,
    output wire [                    (CONTEXTS * PIECES)*6-1:0] piece_row_table,
    output wire [                   (CONTEXTS * PIECES)*64-1:0] piece_va_table,
    output wire [                               CONTEXTS*3-1:0] pieces_table,
    output wire [                        CONTEXTS*`DN_SQ_W-1:0] qp_table,
    output wire [                              CONTEXTS*64-1:0] raddr_table,
    output wire [                               CONTEXTS*6-1:0] reads_table,
    output wire [                                 CONTEXTS-1:0] op_release_flags,
    output wire [                              CONTEXTS*32-1:0] rkey_table,
    output wire [                       CONTEXTS*`DN_PSN_W-1:0] span_table,
    output wire [                                 CONTEXTS-1:0] stale,
    output wire [                               CONTEXTS*4-1:0] state_table,
    output wire [                              CONTEXTS*64-1:0] swap_table,
    output wire [                              CONTEXTS*32-1:0] total_table,
    output wire [                               CONTEXTS*4-1:0] trans_count_table,
    output wire [                                 CONTEXTS-1:0] wake,
    output reg  [                                 CONTEXTS-1:0] withdraw_mask,
    output wire [                       CONTEXTS*`DN_PSN_W-1:0] wqe_span_table
);

  localparam N = CONTEXTS;
  localparam TRANS = 8;
  localparam LONG_WAIT = 24;
  localparam [5:0] AGAIN = 6'd63;
  localparam FLAG_BASE = `DN_SW_FLAGS_LOW;
  localparam PIECE_W = `DN_SPIECE_W;
  localparam CELLS_W = `DN_PKT_MAX_CELLS * `DN_CELL_W;
  localparam [3:0] C_FREE = 4'd0;
  localparam [3:0] C_OP = 4'd1;
  localparam [3:0] C_OP_WAIT = 4'd2;
  localparam [3:0] C_CONN = 4'd3;
  localparam [3:0] C_CONN_WAIT = 4'd4;
  localparam [3:0] C_BODY = 4'd5;
  localparam [3:0] C_BODY_WAIT = 4'd6;
  localparam [3:0] C_CELLS = 4'd7;
  localparam [3:0] C_PARKED = 4'd8;
  localparam [3:0] C_ALLOC = 4'd9;
  localparam [3:0] C_ALLOC_WAIT = 4'd10;
  localparam [3:0] C_DFREE = 4'd11;
  localparam [3:0] C_DONE = 4'd12;
  localparam [3:0] C_SETTLE = 4'd13;
  localparam [3:0] C_WITHDRAW = 4'd14;
  localparam [3:0] C_BUSY = 4'd15;

  integer i;
  integer r;

  function is_fetch;
    input [`DN_WOP_W-1:0] wop;
    begin
      is_fetch = (wop == `DN_WOP_READ) || (wop == `DN_WOP_CMP_SWAP) || (wop == `DN_WOP_FETCH_ADD);
    end
  endfunction

  // ==========================================================================
  // Context table
  // ==========================================================================
  reg [            3:0] state_reg      [       0:N-1];
  reg [`DN_CSLOT_W-1:0] cslot_reg      [       0:N-1];
  reg [            2:0] class_reg      [       0:N-1];
  // Records keep every field, and each step reads only some.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [   `DN_SQ_W-1:0] qp_reg         [       0:N-1];
  reg [   `DN_SP_W-1:0] first_reg      [       0:N-1];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [   `DN_SW_W-1:0] info_reg       [       0:N-1];
  reg [`DN_SCONN_W-1:0] conn_reg       [       0:N-1];
  reg [  `DN_SOP_W-1:0] opk_reg        [       0:N-1];
  reg [          N-1:0] release_reg;
  reg [          N-1:0] front_reg;
  reg [          N-1:0] wake_reg;
  reg [          N-1:0] stale_reg;
  reg [            1:0] kind_reg       [       0:N-1];
  reg [            7:0] error_reg      [       0:N-1];

  // plan
  reg [           31:0] total_reg      [       0:N-1];
  reg [           12:0] pay_reg        [       0:N-1];
  reg [          N-1:0] last_reg;
  reg [  `DN_PSN_W-1:0] span_reg       [       0:N-1];
  reg [  `DN_PSN_W-1:0] wqe_span_reg   [       0:N-1];
  reg [           31:0] new_offset_reg [       0:N-1];
  reg [            7:0] opcode_reg     [       0:N-1];
  reg [            2:0] pieces_reg     [       0:N-1];
  reg [           63:0] piece_va_reg   [0:N*PIECES-1];
  reg [           12:0] piece_len_reg  [0:N*PIECES-1];
  reg [            5:0] piece_row_reg  [0:N*PIECES-1];
  reg [           31:0] piece_key_reg  [0:N*PIECES-1];
  reg [            4:0] cells_reg      [       0:N-1];
  reg [           63:0] raddr_reg      [       0:N-1];
  reg [           31:0] rkey_reg       [       0:N-1];
  reg [           31:0] imm_reg        [       0:N-1];
  reg [           63:0] cmp_reg        [       0:N-1];
  reg [           63:0] swap_reg       [       0:N-1];

  // key checks
  reg [          N-1:0] key_want_reg;
  reg [          N-1:0] key_wait_reg;
  reg [          N-1:0] key_done_reg;
  reg [          N-1:0] key_retry_reg;
  reg [          N-1:0] key_error_reg;
  reg [          N-1:0] park_after_reg;
  reg [            4:0] key_age_reg    [       0:N-1];
  // packet whose WQE was walked whole, and its wait before it tries again
  reg [          N-1:0] whole_reg;
  reg [            5:0] again_reg      [       0:N-1];
  reg [            2:0] check_piece_reg[       0:N-1];
  reg [           12:0] check_done_reg [       0:N-1];
  reg [            3:0] trans_count_reg[       0:N-1];
  reg [            5:0] reads_reg      [       0:N-1];

  // cells
  reg [    CELLS_W-1:0] grant_reg      [       0:N-1];

  // per-state masks
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      free_mask[i]     = (state_reg[i] == C_FREE);
      op_mask[i]       = (state_reg[i] == C_OP);
      conn_mask[i]     = (state_reg[i] == C_CONN);
      body_mask[i]     = (state_reg[i] == C_BODY);
      // A step without cells (a READ or atomic) asks only once its whole
      // checks have passed, because it could not give back a table entry.
      alloc_mask[i]    = (state_reg[i] == C_ALLOC) && !key_error_reg[i] && !key_retry_reg[i] &&
                         !wqe_key_done[i] && !(wqe_key_busy[i] && (cells_reg[i] == 5'd0));
      withdraw_mask[i] = (state_reg[i] == C_WITHDRAW);
      dfree_mask[i]    = (state_reg[i] == C_DFREE);
    end
  end

  // whole-WQE checks out, or answered and not yet taken in
  wire [N-1:0] whole_open;

  genvar slot;

  generate
    for (slot = 0; slot < N; slot = slot + 1) begin : g_whole
      assign whole_open[slot] = wqe_key_busy[slot] ||
                                (wqe_key_done[slot] && !key_error_reg[slot] && !key_retry_reg[slot]);
    end
  endgenerate

  // ==========================================================================
  // Context steps
  // ==========================================================================
  // Records keep every field, and each step reads only some.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_SQ_W-1:0] aq = qp_reg[answer_ctx];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`DN_WOP_W-1:0] rsp_op = rsp_info[`DN_SW_OP];
  wire rsp_first_time = !rsp_first[`DN_SP_VALID];
  wire rsp_first_empty = (rsp_first[`DN_SP_LAST] + 1'b1 == rsp_first[`DN_SP_PSN]);
  wire [4:0] aq_max_rd = (aq[`DN_SQ_MAX_RD] == 4'd0) ? 5'd1 : {1'b0, aq[`DN_SQ_MAX_RD]};
  wire credit_wait = rsp_first_time &&
                     ((rsp_info[FLAG_BASE+`DN_WQEF_FENCE] && (aq[`DN_SQ_RD_OUT] != 5'd0)) ||
                      (is_fetch(
      rsp_op
  ) && (aq[`DN_SQ_RD_OUT] >= aq_max_rd)));

  task automatic go_op;
    input [CTX_W-1:0] index;
    input [`DN_SOP_W-1:0] kind;
    input give_back;
    begin
      state_reg[index]   <= C_OP;
      opk_reg[index]     <= kind;
      release_reg[index] <= give_back;
      front_reg[index]   <= 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst) begin
      for (r = 0; r < N; r = r + 1) begin
        state_reg[r] <= C_FREE;
      end
      key_want_reg    <= {N{1'b0}};
      key_wait_reg    <= {N{1'b0}};
      whole_reg       <= {N{1'b0}};
      pt_unhold_valid <= 1'b0;
      pt_drop_valid   <= 1'b0;
    end else begin
      pt_unhold_valid <= 1'b0;
      pt_drop_valid   <= 1'b0;

      // a QP taken from its ring
      if (new_ctx) begin
        cslot_reg[new_index] <= new_cslot;
        class_reg[new_index] <= pick_class;
        kind_reg[new_index]  <= `DN_SKIND_PACKET;
        error_reg[new_index] <= 8'd0;
        cells_reg[new_index] <= 5'd0;
        wake_reg[new_index]  <= ring_wake[pick_class];
        stale_reg[new_index] <= 1'b0;
        go_op(new_index, `DN_SOP_LOAD_QP, 1'b0);
      end

      // operations handed over
      if (op_load) begin
        state_reg[op_index] <= C_OP_WAIT;
      end
      if (op_taken && !op_answer) begin
        state_reg[op_ctx] <= C_FREE;
      end

      // operation answers
      if (answer) begin
        case (track1_kind)
          `DN_SOP_LOAD_QP, `DN_SOP_CONN: begin
            qp_reg[answer_ctx] <= rsp_qp;
            // A packet of a refetched QP below the una it was refetched at
            // is created discarded, so only its range goes out.
            stale_reg[answer_ctx] <= rsp_qp[`DN_SQ_SKIP] && ($signed(
                rsp_qp[`DN_SQ_PSN] - rsp_qp[`DN_SQ_FLOOR]
            ) < 0);
            if (!rsp_qp[`DN_SQ_CUR_VALID] || (rsp_qp[`DN_SQ_PAUSED] && !rsp_qp[`DN_SQ_ERROR])) begin
              // A parked QP gives up any claim it holds on its class's cells.
              state_reg[answer_ctx] <= C_WITHDRAW;
            end else if (!rsp_qp[`DN_SQ_CONN_VALID]) begin
              state_reg[answer_ctx] <= C_CONN;
            end else begin
              go_op(answer_ctx, `DN_SOP_LOAD_WQE, 1'b0);
            end
          end

          `DN_SOP_LOAD_WQE: begin
            info_reg[answer_ctx]  <= rsp_info;
            first_reg[answer_ctx] <= rsp_first;
            // A WQE whose range reliability already holds is completed from
            // that range, so it is passed over without a second one. After a
            // WQE of the QP failed here, a rewind sends the earlier WQEs
            // again, and passes over the failed one and the flushed ones,
            // whose ranges hold no PSN.
            if (aq[`DN_SQ_ERROR] || rsp_info[`DN_SW_FLUSHED] ||
                (aq[`DN_SQ_FAILED] && (rsp_first_time || rsp_first_empty))) begin
              kind_reg[answer_ctx] <= rsp_first_time ? `DN_SKIND_FLUSH : `DN_SKIND_SKIP;
              go_op(answer_ctx, `DN_SOP_COMMIT, 1'b0);
            end else if (credit_wait) begin
              go_op(answer_ctx, `DN_SOP_CREDIT_PARK, 1'b1);
            end else begin
              state_reg[answer_ctx] <= C_BODY;
            end
          end

          default: begin
            if (rsp_ok) begin
              if (kind_reg[answer_ctx] == `DN_SKIND_SKIP) begin
                state_reg[answer_ctx] <= C_FREE;
              end else begin
                state_reg[answer_ctx] <= C_DONE;
              end
            end else if (commit_packet && (cells_reg[answer_ctx] != 5'd0)) begin
              // A step that lost to a rewind returns its cells first.
              state_reg[answer_ctx]      <= C_DFREE;
              opk_reg[answer_ctx]        <= `DN_SOP_REQUEUE;
              release_reg[answer_ctx]    <= 1'b0;
              park_after_reg[answer_ctx] <= 1'b0;
            end else begin
              if (commit_packet) begin
                pt_unhold_valid <= 1'b1;
                pt_unhold_class <= class_reg[answer_ctx];
              end
              go_op(answer_ctx, `DN_SOP_REQUEUE, 1'b0);
            end
          end
        endcase
      end

      // connection segments
      if (conn_load) begin
        state_reg[conn_pick[CTX_W-1:0]] <= C_CONN_WAIT;
      end
      if (s_sctx_rsp_valid) begin
        conn_reg[sctx_rsp_ctx] <= conn_fields;
        if (s_sctx_rsp_data[`DN_CTXRSP_STATUS] == `DN_CTXS_OK) begin
          go_op(sctx_rsp_ctx, `DN_SOP_CONN, 1'b0);
        end else begin
          go_op(sctx_rsp_ctx, `DN_SOP_REQUEUE, 1'b0);
        end
      end

      // bodies
      if (body_load) begin
        state_reg[body_pick[CTX_W-1:0]] <= C_BODY_WAIT;
      end
      if (s_swrd_rsp_valid) begin
        raddr_reg[body_ctx] <= s_swrd_rsp_data[`DN_WQE_RADDR];
        rkey_reg[body_ctx]  <= s_swrd_rsp_data[`DN_WQE_RKEY];
        imm_reg[body_ctx]   <= s_swrd_rsp_data[`DN_WQE_IMM];
        cmp_reg[body_ctx]   <= s_swrd_rsp_data[`DN_WQE_CMP];
        swap_reg[body_ctx]  <= s_swrd_rsp_data[`DN_WQE_SWAP_ADD];
      end

      // plans
      if (plan_valid) begin
        kind_reg[plan_ctx]       <= plan_kind;
        error_reg[plan_ctx]      <= plan_error;
        total_reg[plan_ctx]      <= plan_total;
        pay_reg[plan_ctx]        <= plan_pay;
        last_reg[plan_ctx]       <= plan_last;
        span_reg[plan_ctx]       <= plan_span;
        wqe_span_reg[plan_ctx]   <= plan_wqe_span;
        new_offset_reg[plan_ctx] <= plan_new_offset;
        opcode_reg[plan_ctx]     <= plan_opcode;
        pieces_reg[plan_ctx]     <= plan_pieces;
        for (r = 0; r < PIECES; r = r + 1) begin
          piece_va_reg[{plan_ctx, r[1:0]}]  <= plan_piece[r*PIECE_W+:64];
          piece_len_reg[{plan_ctx, r[1:0]}] <= plan_piece[r*PIECE_W+64+:13];
          piece_row_reg[{plan_ctx, r[1:0]}] <= plan_piece[r*PIECE_W+77+:6];
          piece_key_reg[{plan_ctx, r[1:0]}] <= plan_piece[r*PIECE_W+83+:32];
        end
        cells_reg[plan_ctx]       <= plan_cells;
        check_piece_reg[plan_ctx] <= 3'd0;
        check_done_reg[plan_ctx]  <= 13'd0;
        trans_count_reg[plan_ctx] <= 4'd0;
        reads_reg[plan_ctx]       <= 6'd0;
        key_want_reg[plan_ctx]    <= 1'b0;
        key_wait_reg[plan_ctx]    <= 1'b0;
        key_done_reg[plan_ctx]    <= (plan_pieces == 3'd0);
        key_retry_reg[plan_ctx]   <= 1'b0;
        key_error_reg[plan_ctx]   <= 1'b0;
        whole_reg[plan_ctx]       <= 1'b0;
        again_reg[plan_ctx]       <= 6'd0;
        if (plan_kind != `DN_SKIND_PACKET) begin
          cells_reg[plan_ctx] <= 5'd0;
          go_op(plan_ctx, `DN_SOP_COMMIT, 1'b0);
        end else begin
          state_reg[plan_ctx] <= C_ALLOC;
        end
      end

      // key checks
      for (r = 0; r < N; r = r + 1) begin
        if (key_wait_reg[r] && (key_age_reg[r] != 5'd31)) begin
          key_age_reg[r] <= key_age_reg[r] + 1'b1;
        end
      end

      // A packet whose WQE was walked whole keeps its context when a piece
      // check is retried or its cells are refused, and tries again after
      // AGAIN cycles, because a requeued QP would walk its WQE again.
      for (r = 0; r < N; r = r + 1) begin
        if (wqe_key_busy[r]) begin
          whole_reg[r] <= 1'b1;
        end
        if (again_reg[r] != 6'd0) begin
          again_reg[r] <= again_reg[r] - 1'b1;
        end
        if (whole_reg[r] && key_retry_reg[r] && !key_wait_reg[r] && (again_reg[r] == 6'd0) &&
            ((state_reg[r] == C_PARKED) || (state_reg[r] == C_ALLOC) ||
             (state_reg[r] == C_SETTLE))) begin
          key_retry_reg[r] <= 1'b0;
          key_want_reg[r]  <= (state_reg[r] == C_PARKED) && !key_error_reg[r];
        end
      end
      if (key_load) begin
        key_want_reg[key_index] <= 1'b0;
        key_wait_reg[key_index] <= 1'b1;
        key_age_reg[key_index]  <= 5'd0;
      end
      if (kr_valid) begin
        key_wait_reg[krsp_ctx] <= 1'b0;
        if (krsp_status == `DN_KS_RETRY) begin
          key_retry_reg[krsp_ctx] <= 1'b1;
          again_reg[krsp_ctx]     <= AGAIN;
        end else if (krsp_status != `DN_KS_OK || trans_count_reg[krsp_ctx] == TRANS[3:0]) begin
          key_error_reg[krsp_ctx] <= 1'b1;
          kind_reg[krsp_ctx] <= `DN_SKIND_ERROR;
          error_reg[krsp_ctx]     <= (krsp_status == `DN_KS_HOST_ERR) ? `DN_CQS_FATAL_ERR :
                                     `DN_CQS_LOC_PROT_ERR;
        end else begin
          trans_count_reg[krsp_ctx] <= trans_count_reg[krsp_ctx] + 1'b1;
          reads_reg[krsp_ctx]       <= reads_reg[krsp_ctx] + kr_reads;
          if (kr_piece_done) begin
            check_done_reg[krsp_ctx]  <= 13'd0;
            check_piece_reg[krsp_ctx] <= kr_piece_index + 1'b1;
            if (kr_piece_index + 1'b1 == pieces_reg[krsp_ctx]) begin
              key_done_reg[krsp_ctx] <= 1'b1;
            end else begin
              key_want_reg[krsp_ctx] <= !key_error_reg[krsp_ctx] && !key_retry_reg[krsp_ctx];
            end
          end else begin
            check_done_reg[krsp_ctx] <= kr_done + kr_part;
            key_want_reg[krsp_ctx]   <= !key_error_reg[krsp_ctx] && !key_retry_reg[krsp_ctx];
          end
        end
      end

      // Contexts that hold cells or were refused them wait here for their
      // checks. A check still out after LONG_WAIT cycles missed in the key
      // cache, so its cells go back and are asked for again when it is
      // answered, to avoid holding them for a host round trip.
      //
      // The whole-WQE checks of a first packet run beside the piece checks.
      // Their outcome joins the piece checks' once all of them are answered,
      // and no step leaves staging while one is out.
      for (r = 0; r < N; r = r + 1) begin
        if (wqe_key_done[r] && ((state_reg[r] == C_ALLOC) || (state_reg[r] == C_ALLOC_WAIT) ||
                                (state_reg[r] == C_CELLS) || (state_reg[r] == C_PARKED) ||
                                (state_reg[r] == C_SETTLE))) begin
          key_want_reg[r] <= 1'b0;
          whole_reg[r]    <= 1'b0;
          if (wqe_key_error_table[r*8+:8] != 8'd0) begin
            key_error_reg[r] <= 1'b1;
            kind_reg[r]      <= `DN_SKIND_ERROR;
            error_reg[r]     <= wqe_key_error_table[r*8+:8];
          end else begin
            key_retry_reg[r] <= 1'b1;
          end
        end
        case (state_reg[r])
          C_CELLS: begin
            if (key_done_reg[r] && !wqe_key_busy[r] && !wqe_key_done[r]) begin
              go_op(r[CTX_W-1:0], `DN_SOP_COMMIT, 1'b0);
            end else if (((key_retry_reg[r] && !whole_reg[r]) || key_error_reg[r]) &&
                         !key_wait_reg[r] && !key_want_reg[r] && !whole_open[r]) begin
              state_reg[r]      <= C_DFREE;
              opk_reg[r]        <= key_error_reg[r] ? `DN_SOP_COMMIT : `DN_SOP_REQUEUE;
              release_reg[r]    <= !key_error_reg[r];
              park_after_reg[r] <= 1'b0;
              key_want_reg[r]   <= 1'b0;
            end else if ((key_wait_reg[r] && (key_age_reg[r] >= LONG_WAIT[4:0])) ||
                         wqe_key_late[r] || (key_retry_reg[r] && whole_reg[r])) begin
              state_reg[r]      <= C_DFREE;
              park_after_reg[r] <= 1'b1;
            end
          end
          C_PARKED: begin
            if (key_done_reg[r] && !wqe_key_busy[r] && !wqe_key_done[r]) begin
              state_reg[r] <= C_ALLOC;
            end else if (((key_retry_reg[r] && !whole_reg[r]) || key_error_reg[r]) &&
                         !key_wait_reg[r] && !key_want_reg[r] && !whole_open[r]) begin
              key_want_reg[r] <= 1'b0;
              go_op(r[CTX_W-1:0], key_error_reg[r] ? `DN_SOP_COMMIT : `DN_SOP_REQUEUE,
                    !key_error_reg[r]);
            end
          end
          // A whole-WQE check that fails before cells are asked for
          C_ALLOC: begin
            if (key_error_reg[r]) begin
              cells_reg[r] <= 5'd0;
              go_op(r[CTX_W-1:0], `DN_SOP_COMMIT, 1'b0);
            end else if (key_retry_reg[r] && !whole_reg[r]) begin
              go_op(r[CTX_W-1:0], `DN_SOP_REQUEUE, 1'b1);
            end
          end
          C_SETTLE: begin
            if (whole_reg[r] && !key_error_reg[r]) begin
              if (!key_wait_reg[r] && !key_want_reg[r] && !key_retry_reg[r] && !whole_open[r] &&
                  (again_reg[r] == 6'd0)) begin
                state_reg[r] <= C_ALLOC;
              end
            end else if (!key_wait_reg[r] && !key_want_reg[r] && !whole_open[r]) begin
              key_want_reg[r] <= 1'b0;
              go_op(r[CTX_W-1:0], key_error_reg[r] ? `DN_SOP_COMMIT : `DN_SOP_REQUEUE,
                    !key_error_reg[r]);
              front_reg[r] <= !key_error_reg[r];
            end
          end
          default: begin
          end
        endcase
      end

      // cells and table room
      if (withdraw_load) begin
        go_op(withdraw_index, `DN_SOP_PARK, 1'b0);
      end else if (alloc_load) begin
        if (!alloc_room) begin
          state_reg[alloc_index] <= C_SETTLE;
          again_reg[alloc_index] <= AGAIN;
        end else if (alloc_cells) begin
          state_reg[alloc_index] <= C_ALLOC_WAIT;
        end else begin
          state_reg[alloc_index] <= C_CELLS;
        end
      end
      if (s_alloc_rsp_valid && grant_ctx_valid) begin
        grant_reg[grant_ctx] <= s_alloc_rsp_data[`DN_ALLOCRSP_CELLS];
        // The checks start once the cells are granted, so a refused step
        // costs no checks.
        if (grant_ok) begin
          state_reg[grant_ctx]    <= C_CELLS;
          key_want_reg[grant_ctx] <= !key_done_reg[grant_ctx];
        end else begin
          pt_drop_valid        <= 1'b1;
          pt_drop_class        <= class_reg[grant_ctx];
          state_reg[grant_ctx] <= C_SETTLE;
          again_reg[grant_ctx] <= AGAIN;
        end
      end
      if (dfree_load) begin
        state_reg[dfree_pick[CTX_W-1:0]] <= C_BUSY;
      end
      if (dfree_last) begin
        state_reg[dfree_ctx] <= park_after_reg[dfree_ctx] ? C_PARKED : C_OP;
      end

      // packets and ranges
      for (r = 0; r < N; r = r + 1) begin
        if (disc_hit[r] && ((state_reg[r] == C_DONE) ||
                            ((state_reg[r] == C_OP_WAIT) && (opk_reg[r] == `DN_SOP_COMMIT)) ||
                            (fin_valid && (fin_ctx == r[CTX_W-1:0])))) begin
          stale_reg[r] <= 1'b1;
        end
      end
      if (fin_load) begin
        state_reg[finish_ctx] <= C_BUSY;
      end
      // A context with payload reads keeps its translations until its last
      // read has gone out.
      if (fin_end) begin
        state_reg[fin_ctx] <= (fin_take && fin_reads) ? C_BUSY : C_FREE;
      end
      if (read_done_valid) begin
        state_reg[read_done_ctx] <= C_FREE;
      end
    end
  end

  assign front = front_reg;
  assign key_want = key_want_reg;
  assign last = last_reg;
  assign op_release_flags = release_reg;
  assign stale = stale_reg;
  assign wake = wake_reg;

  // ==========================================================================
  // Records for the other steps
  // ==========================================================================
  genvar entry;

  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_record
      assign cells_table[entry*5+:5] = cells_reg[entry];
      assign check_done_table[entry*13+:13] = check_done_reg[entry];
      assign check_piece_table[entry*3+:3] = check_piece_reg[entry];
      assign class_table[entry*3+:3] = class_reg[entry];
      assign cmp_table[entry*64+:64] = cmp_reg[entry];
      assign conn_table[entry*`DN_SCONN_W+:`DN_SCONN_W] = conn_reg[entry];
      assign cslot_table[entry*`DN_CSLOT_W+:`DN_CSLOT_W] = cslot_reg[entry];
      assign error_table[entry*8+:8] = error_reg[entry];
      assign first_table[entry*`DN_SP_W+:`DN_SP_W] = first_reg[entry];
      assign grant_table[entry*CELLS_W+:CELLS_W] = grant_reg[entry];
      assign imm_table[entry*32+:32] = imm_reg[entry];
      assign info_table[entry*`DN_SW_W+:`DN_SW_W] = info_reg[entry];
      assign kind_table[entry*2+:2] = kind_reg[entry];
      assign new_offset_table[entry*32+:32] = new_offset_reg[entry];
      assign opcode_table[entry*8+:8] = opcode_reg[entry];
      assign opk_table[entry*`DN_SOP_W+:`DN_SOP_W] = opk_reg[entry];
      assign pay_table[entry*13+:13] = pay_reg[entry];
      assign pieces_table[entry*3+:3] = pieces_reg[entry];
      assign qp_table[entry*`DN_SQ_W+:`DN_SQ_W] = qp_reg[entry];
      assign raddr_table[entry*64+:64] = raddr_reg[entry];
      assign reads_table[entry*6+:6] = reads_reg[entry];
      assign rkey_table[entry*32+:32] = rkey_reg[entry];
      assign span_table[entry*`DN_PSN_W+:`DN_PSN_W] = span_reg[entry];
      assign state_table[entry*4+:4] = state_reg[entry];
      assign swap_table[entry*64+:64] = swap_reg[entry];
      assign total_table[entry*32+:32] = total_reg[entry];
      assign trans_count_table[entry*4+:4] = trans_count_reg[entry];
      assign wqe_span_table[entry*`DN_PSN_W+:`DN_PSN_W] = wqe_span_reg[entry];
    end
    for (entry = 0; entry < N * PIECES; entry = entry + 1) begin : g_piece
      assign piece_key_table[entry*32+:32] = piece_key_reg[entry];
      assign piece_len_table[entry*13+:13] = piece_len_reg[entry];
      assign piece_row_table[entry*6+:6]   = piece_row_reg[entry];
      assign piece_va_table[entry*64+:64]  = piece_va_reg[entry];
    end
  endgenerate

endmodule
