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
    output reg                    op_valid,
    input  wire                   op_ready,
    output reg  [  `DN_SOP_W-1:0] op_kind,
    output reg  [`DN_CSLOT_W-1:0] op_cslot,
    output reg  [`DN_WSLOT_W-1:0] op_wslot,
    output reg  [            7:0] op_gen,
    output reg  [           31:0] op_offset,
    output reg  [  `DN_PSN_W-1:0] op_psn,
    output reg                    op_done,
    output reg                    op_packet,
    output reg                    op_release,
    output reg                    op_set_error,
    output reg                    op_rd_inc,
    output reg  [            7:0] op_ack_count,
    output reg                    op_first_write,
    output reg                    op_front,
    output reg  [  `DN_PSN_W-1:0] op_last_psn,
    output reg  [`DN_SCONN_W-1:0] op_conn,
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
    output wire                    m_prd_valid,
    input  wire                    m_prd_ready,
    output wire [`DN_PRDREQ_W-1:0] m_prd_data,
    input  wire [ `DN_NUM_CLASS-1:0] prd_room,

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
    input  wire [            8:0] pt_avail,
    output wire                   pt_hold_valid,
    output wire [            2:0] pt_hold_class,
    output reg                    pt_unhold_valid,
    output reg  [            2:0] pt_unhold_class,
    output reg                    pt_drop_valid,
    output reg  [            2:0] pt_drop_class,
    output wire                   pt_return_valid,
    output wire [            2:0] pt_return_class,
    input  wire                   create_ready,
    input  wire [`DN_PT_ENTRY_W-1:0] create_entry,
    output wire                   create_valid,
    output wire [`DN_CSLOT_W-1:0] create_cslot,
    output wire [`DN_WSLOT_W-1:0] create_wslot,
    output wire [`DN_CLASS_W-1:0] create_class,
    output wire [  `DN_PSN_W-1:0] create_psn,
    output wire [           13:0] create_bytes,
    output wire [            5:0] create_reads,
    output wire [  `DN_PKT_W-1:0] create_desc,
    output wire                   create_discard,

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

  // ==========================================================================
  // Sizes and states
  // ==========================================================================
  localparam N = CONTEXTS;
  localparam CTX_W = 4;
  localparam PIECES = 4;
  localparam TRANS = 8;
  localparam FRAME_EXTRA = 64;
  localparam FRAME_MAX = 4096 + FRAME_EXTRA;
  localparam SPARE = 2;
  localparam LONG_WAIT = 24;
  localparam FLAG_BASE = 34;
  localparam PIECE_W = `DN_SPIECE_W;
  localparam TRANS_W = `DN_STRANS_W;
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
  // held by the cell return, the packet creation or the payload reads
  localparam [3:0] C_BUSY = 4'd15;

  integer i;
  integer c;
  integer p;
  integer r;

  // ==========================================================================
  // Context table
  // ==========================================================================
  reg [          3:0] state_reg    [0:N-1];
  reg [`DN_CSLOT_W-1:0] cslot_reg  [0:N-1];
  reg [          2:0] class_reg    [0:N-1];
  // Records keep every field, and each step reads only some.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [   `DN_SQ_W-1:0] qp_reg     [0:N-1];
  reg [   `DN_SP_W-1:0] first_reg  [0:N-1];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [   `DN_SW_W-1:0] info_reg   [0:N-1];
  reg [`DN_SCONN_W-1:0] conn_reg   [0:N-1];
  reg [  `DN_SOP_W-1:0] opk_reg    [0:N-1];
  reg [          N-1:0] release_reg;
  reg [          N-1:0] front_reg;
  reg [          N-1:0] wake_reg;
  reg [          N-1:0] stale_reg;
  reg [          1:0] kind_reg     [0:N-1];
  reg [          7:0] error_reg    [0:N-1];

  // plan
  reg [         31:0] total_reg    [0:N-1];
  reg [         12:0] pay_reg      [0:N-1];
  reg [          N-1:0] last_reg;
  reg [  `DN_PSN_W-1:0] span_reg   [0:N-1];
  reg [  `DN_PSN_W-1:0] wqe_span_reg [0:N-1];
  reg [         31:0] new_offset_reg [0:N-1];
  reg [          7:0] opcode_reg   [0:N-1];
  reg [          2:0] pieces_reg   [0:N-1];
  reg [         63:0] piece_va_reg  [0:N*PIECES-1];
  reg [         12:0] piece_len_reg [0:N*PIECES-1];
  reg [          5:0] piece_row_reg [0:N*PIECES-1];
  reg [         31:0] piece_key_reg [0:N*PIECES-1];
  reg [          4:0] cells_reg    [0:N-1];
  reg [         63:0] raddr_reg    [0:N-1];
  reg [         31:0] rkey_reg     [0:N-1];
  reg [         31:0] imm_reg      [0:N-1];
  reg [         63:0] cmp_reg      [0:N-1];
  reg [         63:0] swap_reg     [0:N-1];

  // key checks
  reg [          N-1:0] key_want_reg;
  reg [          N-1:0] key_wait_reg;
  reg [          N-1:0] key_done_reg;
  reg [          N-1:0] key_retry_reg;
  reg [          N-1:0] key_error_reg;
  reg [          N-1:0] park_after_reg;
  reg [          4:0] key_age_reg  [0:N-1];
  reg [          2:0] check_piece_reg [0:N-1];
  reg [         12:0] check_done_reg  [0:N-1];
  reg [          3:0] trans_count_reg [0:N-1];
  reg [          5:0] reads_reg    [0:N-1];

  // cells
  reg [    CELLS_W-1:0] grant_reg  [0:N-1];

  // per-state masks
  reg [N-1:0] free_mask;
  reg [N-1:0] op_mask;
  reg [N-1:0] conn_mask;
  reg [N-1:0] body_mask;
  reg [N-1:0] alloc_mask;
  reg [N-1:0] withdraw_mask;
  reg [N-1:0] dfree_mask;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      free_mask[i]     = (state_reg[i] == C_FREE);
      op_mask[i]       = (state_reg[i] == C_OP);
      conn_mask[i]     = (state_reg[i] == C_CONN);
      body_mask[i]     = (state_reg[i] == C_BODY);
      alloc_mask[i]    = (state_reg[i] == C_ALLOC);
      withdraw_mask[i] = (state_reg[i] == C_WITHDRAW);
      dfree_mask[i]    = (state_reg[i] == C_DFREE);
    end
  end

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

  // ==========================================================================
  // Record fields
  // ==========================================================================
  function is_fetch;
    input [3:0] wop;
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

  // ==========================================================================
  // Class selection
  // ==========================================================================
  wire refund_valid;
  wire [2:0] refund_class;
  wire [13:0] refund_bytes;
  wire return_valid;
  wire [2:0] return_class;
  wire new_ctx;
  wire [2:0] pick_class;
  wire [CTX_W:0] free_pick = pick_from(free_mask, {CTX_W{1'b0}});
  wire [CTX_W-1:0] new_index = free_pick[CTX_W-1:0];
  wire [`DN_CSLOT_W-1:0] new_cslot = ring_head[pick_class*`DN_CSLOT_W+:`DN_CSLOT_W];

  // The last SPARE free contexts are kept for QPs that have just woken, so
  // a QP with a new WQE is not held up by the streaming ones.
  reg [CTX_W:0] free_count;
  always @(*) begin
    free_count = {(CTX_W + 1) {1'b0}};
    for (c = 0; c < N; c = c + 1) begin
      free_count = free_count + {{CTX_W{1'b0}}, free_mask[c]};
    end
  end

  // contexts parked on a key miss
  reg [8*(CTX_W+1)-1:0] parked_count;
  always @(*) begin
    parked_count = {(8 * (CTX_W + 1)) {1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (state_reg[i] == C_PARKED) begin
        parked_count[class_reg[i]*(CTX_W+1)+:(CTX_W+1)] =
            parked_count[class_reg[i]*(CTX_W+1)+:(CTX_W+1)] + 1'b1;
      end
    end
  end

  // The pop and the pick are in the same cycle, so the head taken is the
  // head removed.
  dn_sched_class #(
      .PARK_W(CTX_W + 1)
  ) u_class (
      .clk         (clk),
      .rst         (rst),
      .weights     (cfg[`DN_CFG_WEIGHTS]),
      .limit       (cfg[`DN_CFG_STAGE_LIMIT]),
      .ring_valid  (ring_valid),
      .ring_wake   (ring_wake),
      .spare       (free_count > SPARE[CTX_W:0]),
      .room        (free_pick[CTX_W]),
      .pop         (new_ctx),
      .pop_class   (pick_class),
      .refund_valid(refund_valid),
      .refund_class(refund_class),
      .refund_bytes(refund_bytes),
      .return_valid(return_valid),
      .return_class(return_class),
      .sent_valid  (sent_valid),
      .sent_class  (sent_class),
      .sent_bytes  (sent_bytes),
      .parked      (parked_count)
  );

  assign ring_pop       = new_ctx;
  assign ring_pop_class = pick_class;

  // ==========================================================================
  // State operations
  // ==========================================================================
  // The operation port answers exactly two cycles after it takes an
  // operation, so the context of each answer is known from a short shift.
  reg  [  CTX_W-1:0] op_rr_reg;
  reg  [  CTX_W-1:0] op_ctx_reg;
  reg                track0_valid_reg;
  reg  [  CTX_W-1:0] track0_ctx_reg;
  reg  [`DN_SOP_W-1:0] track0_kind_reg;
  reg                track1_valid_reg;
  reg  [  CTX_W-1:0] track1_ctx_reg;
  reg  [`DN_SOP_W-1:0] track1_kind_reg;
  wire [    CTX_W:0] op_pick = pick_from(op_mask, op_rr_reg);
  wire               op_load = (!op_valid || op_ready) && op_pick[CTX_W];
  wire [  CTX_W-1:0] op_index = op_pick[CTX_W-1:0];
  wire               op_taken = op_valid && op_ready;
  wire               op_answer = (op_kind == `DN_SOP_LOAD_QP) || (op_kind == `DN_SOP_CONN) ||
                                 (op_kind == `DN_SOP_LOAD_WQE) || (op_kind == `DN_SOP_COMMIT);

  // fields of the picked context
  // Records keep every field, and each step reads only some.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   `DN_SQ_W-1:0] oq = qp_reg[op_index];
  wire [   `DN_SW_W-1:0] oinfo = info_reg[op_index];
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   ofirst = !first_reg[op_index][`DN_SP_VALID];
  wire                   ofetch = is_fetch(oinfo[`DN_SW_OP]);
  wire                   olast = last_reg[op_index];
  wire [            7:0] oack = oq[`DN_SQ_ACK_COUNT];
  wire                   oackreq = olast || ofetch || (oack + 1'b1 >= cfg[`DN_CFG_ACK_REQ_INTV]);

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
        op_valid       <= 1'b1;
        op_rr_reg      <= op_index + 1'b1;
        op_ctx_reg     <= op_index;
        op_kind        <= opk_reg[op_index];
        op_cslot       <= cslot_reg[op_index];
        // A load comes before the context holds its QP's record.
        op_wslot       <= (opk_reg[op_index] == `DN_SOP_LOAD_QP) ? {`DN_WSLOT_W{1'b0}} : oq[`DN_SQ_CUR];
        op_gen         <= oq[`DN_SQ_GEN];
        op_release     <= release_reg[op_index];
        op_front       <= front_reg[op_index] && ofirst;
        op_conn        <= conn_reg[op_index];
        op_offset      <= (opk_reg[op_index] == `DN_SOP_CREDIT_PARK) ? {27'd0, oq[`DN_SQ_RD_OUT]} : 32'd0;
        op_psn         <= oq[`DN_SQ_PSN];
        op_done        <= 1'b1;
        op_packet      <= 1'b0;
        op_set_error   <= (kind_reg[op_index] == `DN_SKIND_ERROR);
        op_rd_inc      <= 1'b0;
        op_ack_count   <= oack;
        op_first_write <= 1'b0;
        op_last_psn    <= oq[`DN_SQ_PSN];
        if (kind_reg[op_index] == `DN_SKIND_PACKET) begin
          op_offset      <= new_offset_reg[op_index];
          op_psn         <= oq[`DN_SQ_PSN] + span_reg[op_index];
          op_done        <= olast;
          op_packet      <= 1'b1;
          op_rd_inc      <= ofetch && ofirst;
          op_ack_count   <= oackreq ? 8'd0 : oack + 1'b1;
          op_first_write <= ofirst;
          op_last_psn    <= oq[`DN_SQ_PSN] + wqe_span_reg[op_index] - 1'b1;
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
  wire [  CTX_W:0] conn_pick = pick_from(conn_mask, conn_rr_reg);
  wire             conn_load = !sctx_valid_reg && conn_pick[CTX_W];
  wire [CTX_W-1:0] sctx_rsp_ctx = s_sctx_rsp_data[16+:CTX_W];
  // Only the fields kept per slot are read from the segment.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_QPC_CONN_W-1:0] conn = s_sctx_rsp_data[`DN_CTXRSP_CONN];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`DN_SCONN_W-1:0] conn_fields = {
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
    {(8 - CTX_W) {1'b0}}, sctx_ctx_reg, `DN_PIN_NONE, qp_reg[sctx_ctx_reg][`DN_SQ_QPN]
  };

  // ==========================================================================
  // WQE bodies
  // ==========================================================================
  // Bodies come back in order, so the contexts wait in a queue.
  reg              swrd_valid_reg;
  reg  [CTX_W-1:0] swrd_ctx_reg;
  reg  [CTX_W-1:0] body_rr_reg;
  wire [  CTX_W:0] body_pick = pick_from(body_mask, body_rr_reg);
  wire             body_load = !swrd_valid_reg && body_pick[CTX_W];
  wire             body_ctx_valid;
  wire [CTX_W-1:0] body_ctx;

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
  assign m_swrd_data  = qp_reg[swrd_ctx_reg][`DN_SQ_CUR];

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
  wire                      plan_valid;
  wire [         CTX_W-1:0] plan_ctx;
  wire [               1:0] plan_kind;
  wire [               7:0] plan_error;
  wire [              31:0] plan_total;
  wire [              12:0] plan_pay;
  wire                      plan_last;
  wire [     `DN_PSN_W-1:0] plan_span;
  wire [     `DN_PSN_W-1:0] plan_wqe_span;
  wire [              31:0] plan_new_offset;
  wire [               7:0] plan_opcode;
  wire [               2:0] plan_pieces;
  wire [PIECES*PIECE_W-1:0] plan_piece;
  wire [               4:0] plan_cells;
  // Records keep every field, and each step reads only some.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      `DN_SQ_W-1:0] body_qp = qp_reg[body_ctx];
  /* verilator lint_on UNUSEDSIGNAL */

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
      .in_op         (info_reg[body_ctx][`DN_SW_OP]),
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
      .out_cells     (plan_cells)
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
  wire [       CTX_W:0] key_pick = pick_from(key_want_reg, key_rr_reg);
  wire                  key_load = (!kpick_valid_reg || key_move) && key_pick[CTX_W];
  wire [     CTX_W-1:0] key_index = key_pick[CTX_W-1:0];
  // Records keep every field, and each step reads only some.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       CTX_W+1:0] key_at = {kpick_ctx_reg, check_piece_reg[kpick_ctx_reg][1:0]};
  wire [       PIECE_W-1:0] key_piece = {
    piece_key_reg[key_at], piece_row_reg[key_at], piece_len_reg[key_at], piece_va_reg[key_at]
  };
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          12:0] key_done = check_done_reg[kpick_ctx_reg];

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
      if (key_move) begin
        skey_valid_reg              <= 1'b1;
        skey_data_reg               <= {`DN_KREQ_W{1'b0}};
        skey_data_reg[`DN_KREQ_KEY] <= key_piece[`DN_SPIECE_KEY];
        skey_data_reg[`DN_KREQ_VA]  <= key_piece[`DN_SPIECE_VA] + {51'd0, key_done};
        skey_data_reg[`DN_KREQ_LEN] <= {19'd0, key_piece[`DN_SPIECE_LEN] - key_done};
        skey_data_reg[`DN_KREQ_PD]  <= qp_reg[kpick_ctx_reg][`DN_SQ_PD];
        skey_data_reg[`DN_KREQ_TAG] <= {9'd0, trans_count_reg[kpick_ctx_reg][2:0], kpick_ctx_reg};
      end
    end
  end

  assign m_skey_valid = skey_valid_reg;
  assign m_skey_data  = skey_data_reg;

  // Answers pass two register stages, the first selecting the context's
  // piece and the second cutting it at the page end, so neither stage holds
  // the whole chain of adders.
  reg                   kr1_valid_reg;
  // The context is the low part of the tag, and the rest is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [`DN_KRSP_W-1:0] kr1_data_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      kr1_valid_reg <= 1'b0;
    end else begin
      kr1_valid_reg <= s_skey_rsp_valid;
    end
    kr1_data_reg <= s_skey_rsp_data;
  end

  wire [   CTX_W-1:0] kr1_ctx = kr1_data_reg[89+:CTX_W];
  wire [         2:0] kr1_index = check_piece_reg[kr1_ctx];
  wire [ CTX_W+1:0]   kr1_at = {kr1_ctx, kr1_index[1:0]};
  wire [        12:0] kr1_done = check_done_reg[kr1_ctx];
  wire [        12:0] kr1_piece_len = piece_len_reg[kr1_at];
  wire [         6:0] kr1_va_low = piece_va_reg[kr1_at][6:0];
  // Only the row part of the reach is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        13:0] kr1_reach = {7'd0, kr1_va_low} + {1'b0, kr1_done};
  /* verilator lint_on UNUSEDSIGNAL */

  reg                 kr_valid_reg;
  reg  [   CTX_W-1:0] krsp_ctx;
  reg  [         2:0] krsp_status;
  reg  [        63:0] krsp_pa;
  reg  [        21:0] krsp_left;
  reg  [         2:0] kr_piece_index;
  reg  [        12:0] kr_done;
  reg  [        12:0] kr_piece_len;
  reg  [        12:0] kr_len;
  reg  [         6:0] kr_lead;
  reg  [         5:0] kr_row;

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
    kr_row         <= piece_row_reg[kr1_at] + kr1_reach[12:7];
  end

  wire [        12:0] kr_part = ((krsp_left != 22'd0) && (krsp_left < {9'd0, kr_len})) ?
                                krsp_left[12:0] : kr_len;
  // Only the row part of the reach is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        13:0] kr_rows = ({7'd0, kr_lead} + {1'd0, kr_part} + 14'd127) >> 7;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         2:0] kr_first_beats = 3'd4 - {1'b0, krsp_pa[8:7]};
  wire [         5:0] kr_reads = (kr_rows <= {11'd0, kr_first_beats}) ? 6'd1 :
                                 6'd1 + ((kr_rows[5:0] - {3'd0, kr_first_beats} + 6'd3) >> 2);
  wire                kr_piece_done = (kr_done + kr_part == kr_piece_len);
  wire [TRANS_W-1:0] kr_trans = {kr_row, kr_part, krsp_pa};

  // ==========================================================================
  // Cell requests and the packet table
  // ==========================================================================
  // A context holds a packet table entry from its cell request until its
  // packet is created, so the room seen by later requests is exact.
  reg                    alloc_valid_reg;
  reg  [`DN_ALLOC_W-1:0] alloc_data_reg;
  reg  [    CTX_W-1:0] alloc_rr_reg;
  wire [      CTX_W:0] withdraw_pick = pick_from(withdraw_mask, {CTX_W{1'b0}});
  // A context of a QP that has just woken asks first.
  wire [      CTX_W:0] alloc_wake_pick = pick_from(alloc_mask & wake_reg, alloc_rr_reg);
  wire [      CTX_W:0] alloc_pick = alloc_wake_pick[CTX_W] ? alloc_wake_pick :
                                    pick_from(alloc_mask, alloc_rr_reg);
  wire                 alloc_free = !alloc_valid_reg;
  wire                 withdraw_load = alloc_free && withdraw_pick[CTX_W];
  wire                 alloc_load = alloc_free && !withdraw_pick[CTX_W] && alloc_pick[CTX_W];
  wire [    CTX_W-1:0] alloc_index = alloc_pick[CTX_W-1:0];
  wire [    CTX_W-1:0] withdraw_index = withdraw_pick[CTX_W-1:0];
  wire                 alloc_room = pt_avail[{1'b0, class_reg[alloc_index]}];
  wire                 alloc_cells = (cells_reg[alloc_index] != 5'd0);
  wire                 grant_ctx_valid;
  wire [    CTX_W-1:0] grant_ctx;
  wire                 grant_ok = s_alloc_rsp_data[`DN_ALLOCRSP_GRANT];

  always @(posedge clk) begin
    if (rst) begin
      alloc_valid_reg <= 1'b0;
      alloc_rr_reg    <= {CTX_W{1'b0}};
    end else begin
      if (alloc_valid_reg && m_alloc_ready) begin
        alloc_valid_reg <= 1'b0;
      end
      if (withdraw_load) begin
        alloc_valid_reg                    <= 1'b1;
        alloc_data_reg                     <= {`DN_ALLOC_W{1'b0}};
        alloc_data_reg[`DN_ALLOC_WITHDRAW] <= 1'b1;
        alloc_data_reg[`DN_ALLOC_CLASS]    <= {1'b0, class_reg[withdraw_index]};
        alloc_data_reg[`DN_ALLOC_CSLOT]    <= cslot_reg[withdraw_index];
      end else if (alloc_load) begin
        alloc_rr_reg <= alloc_index + 1'b1;
        if (alloc_room && alloc_cells) begin
          alloc_valid_reg                 <= 1'b1;
          alloc_data_reg                  <= {`DN_ALLOC_W{1'b0}};
          alloc_data_reg[`DN_ALLOC_CELLS] <= cells_reg[alloc_index];
          alloc_data_reg[`DN_ALLOC_CLASS] <= {1'b0, class_reg[alloc_index]};
          alloc_data_reg[`DN_ALLOC_CSLOT] <= cslot_reg[alloc_index];
        end
      end
    end
  end

  assign m_alloc_valid = alloc_valid_reg;
  assign m_alloc_data  = alloc_data_reg;
  assign pt_hold_valid = alloc_load && alloc_room;
  assign pt_hold_class = class_reg[alloc_index];

  dn_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(N)
  ) u_grant_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(alloc_load && alloc_room && alloc_cells),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (alloc_index),
      .m_valid(grant_ctx_valid),
      .m_ready(s_alloc_rsp_valid),
      .m_data (grant_ctx),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // ==========================================================================
  // Cells returned after a lost commit
  // ==========================================================================
  reg              dfree_busy_reg;
  reg  [CTX_W-1:0] dfree_ctx_reg;
  reg  [      4:0] dfree_index_reg;
  wire [  CTX_W:0] dfree_pick = pick_from(dfree_mask, {CTX_W{1'b0}});
  wire             dfree_load = !dfree_busy_reg && dfree_pick[CTX_W];
  wire             dfree_last = dfree_busy_reg && m_dfree_ready &&
                                (dfree_index_reg + 1'b1 == cells_reg[dfree_ctx_reg]);
  wire [`DN_CELL_W-1:0] dfree_cell[0:31];

  genvar gc;

  // Cells are padded to every value of the index.
  generate
    for (gc = 0; gc < 32; gc = gc + 1) begin : g_cell
      if (gc < `DN_PKT_MAX_CELLS) begin : g_real
        assign dfree_cell[gc] = grant_reg[dfree_ctx_reg][gc*`DN_CELL_W+:`DN_CELL_W];
      end else begin : g_pad
        assign dfree_cell[gc] = {`DN_CELL_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      dfree_busy_reg  <= 1'b0;
      dfree_index_reg <= 5'd0;
    end else begin
      if (dfree_load) begin
        dfree_busy_reg  <= 1'b1;
        dfree_ctx_reg   <= dfree_pick[CTX_W-1:0];
        dfree_index_reg <= 5'd0;
      end else if (dfree_busy_reg && m_dfree_ready) begin
        dfree_index_reg <= dfree_index_reg + 1'b1;
        if (dfree_last) begin
          dfree_busy_reg <= 1'b0;
        end
      end
    end
  end

  assign m_dfree_valid   = dfree_busy_reg;
  assign pt_return_valid = dfree_last;
  assign pt_return_class = class_reg[dfree_ctx_reg];
  assign m_dfree_data  = dfree_cell[dfree_index_reg];

  // ==========================================================================
  // WQE PSN ranges
  // ==========================================================================
  // Committed steps finish in commit order, so the packets and the ranges of
  // one QP leave in PSN order whatever the contexts' numbers. A first
  // packet's range goes out when its packet is created, and a flushed or
  // failed WQE's range goes out on its own.
  wire                  wpsn_ready;
  wire [           1:0] wpsn_count;
  wire                  finish_valid;
  wire [     CTX_W-1:0] finish_ctx;
  reg                   fin_valid_reg;
  reg  [     CTX_W-1:0] fin_ctx_reg;
  wire                  fin_packet = (kind_reg[fin_ctx_reg] == `DN_SKIND_PACKET);
  wire                  fin_first = !first_reg[fin_ctx_reg][`DN_SP_VALID];
  wire                  fin_take = create_valid && create_ready;
  wire                  fin_range = fin_valid_reg && !fin_packet && wpsn_ready;
  wire                  fin_end = fin_take || fin_range;
  wire                  wpsn_push = (fin_take && fin_first) || fin_range;
  wire [  CTX_W-1:0]    wpsn_ctx = fin_ctx_reg;

  function [`DN_WPSN_W-1:0] wpsn_of;
    // Records keep every field, and a range reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input [`DN_SQ_W-1:0] qp;
    /* verilator lint_on UNUSEDSIGNAL */
    input [`DN_SW_W-1:0] info;
    input [`DN_CSLOT_W-1:0] cslot;
    input [1:0] kind;
    input [7:0] error;
    input [`DN_PSN_W-1:0] wqe_span;
    input [31:0] total;
    begin
      wpsn_of                     = {`DN_WPSN_W{1'b0}};
      wpsn_of[`DN_WPSN_QPN]       = qp[`DN_SQ_QPN];
      wpsn_of[`DN_WPSN_CSLOT]     = cslot;
      wpsn_of[`DN_WPSN_WSLOT]     = qp[`DN_SQ_CUR];
      wpsn_of[`DN_WPSN_INDEX]     = info[`DN_SW_INDEX];
      wpsn_of[`DN_WPSN_FIRST_PSN] = qp[`DN_SQ_PSN];
      wpsn_of[`DN_WPSN_LAST_PSN]  = (kind == `DN_SKIND_PACKET) ?
                                    qp[`DN_SQ_PSN] + wqe_span - 1'b1 : qp[`DN_SQ_PSN];
      wpsn_of[`DN_WPSN_OP]        = info[`DN_SW_OP];
      wpsn_of[`DN_WPSN_SIGNALED]  = info[FLAG_BASE+`DN_WQEF_SIGNALED];
      wpsn_of[`DN_WPSN_FLUSHED]   = (kind == `DN_SKIND_FLUSH);
      wpsn_of[`DN_WPSN_ERROR]     = error;
      wpsn_of[`DN_WPSN_RETRY_CNT] = qp[`DN_SQ_RETRY_CNT];
      wpsn_of[`DN_WPSN_RGEN]      = qp[`DN_SQ_RGEN];
      wpsn_of[`DN_WPSN_RNR_RETRY] = qp[`DN_SQ_RNR_RETRY];
      wpsn_of[`DN_WPSN_TIMEOUT]   = qp[`DN_SQ_TIMEOUT];
      wpsn_of[`DN_WPSN_SCQN]      = qp[`DN_SQ_SCQN];
      wpsn_of[`DN_WPSN_PMTU]      = pmtu_of(qp[`DN_SQ_PMTU]);
      wpsn_of[`DN_WPSN_PD]        = qp[`DN_SQ_PD];
      wpsn_of[`DN_WPSN_MSG_LEN]   = (kind == `DN_SKIND_PACKET) ? total : 32'd0;
    end
  endfunction

  dn_fifo #(
      .WIDTH(`DN_WPSN_W),
      .DEPTH(2)
  ) u_wpsn_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(wpsn_push),
      .s_ready(wpsn_ready),
      .s_data (wpsn_of(qp_reg[wpsn_ctx], info_reg[wpsn_ctx], cslot_reg[wpsn_ctx],
                       kind_reg[wpsn_ctx], error_reg[wpsn_ctx], wqe_span_reg[wpsn_ctx],
                       total_reg[wpsn_ctx])),
      .m_valid(m_wpsn_valid),
      .m_ready(m_wpsn_ready),
      .m_data (m_wpsn_data),
      .count  (wpsn_count)
  );

  // ==========================================================================
  // Packet creation
  // ==========================================================================
  // One context at a time offers its packet. The offer starts only when its
  // range and its read job have room, and both only grow while it waits.
  wire             fin_load = !fin_valid_reg && finish_valid;

  // A discard of the QP that meets a committed packet not yet in the table
  // marks it, and the packet is created already discarded, so a restart
  // never leaves a packet of the old generation behind.
  reg [N-1:0] disc_hit;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      disc_hit[i] = disc_valid && (cslot_reg[i] == disc_cslot) &&
                    ((disc_kind == `DN_DISC_ALL) || ($signed(qp_reg[i][`DN_SQ_PSN] - disc_psn) < 0));
    end
  end

  wire fin_stale = stale_reg[fin_ctx_reg] || disc_hit[fin_ctx_reg];
  wire             job_ready;
  wire             fin_reads = (trans_count_reg[fin_ctx_reg] != 4'd0) && !fin_stale;
  wire             fin_go = (!fin_first || wpsn_ready) && (!fin_reads || job_ready);

  always @(posedge clk) begin
    if (rst) begin
      fin_valid_reg <= 1'b0;
    end else begin
      if (fin_load) begin
        fin_valid_reg <= 1'b1;
        fin_ctx_reg   <= finish_ctx;
      end
      if (fin_end) begin
        fin_valid_reg <= 1'b0;
      end
    end
  end

  // descriptor
  // Records keep every field, and each step reads only some.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      `DN_SQ_W-1:0] fq = qp_reg[fin_ctx_reg];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      `DN_SW_W-1:0] finfo = info_reg[fin_ctx_reg];
  wire [               3:0] fop = finfo[`DN_SW_OP];
  wire                      fsend = (fop == `DN_WOP_SEND) || (fop == `DN_WOP_SEND_IMM);
  wire                      flast = last_reg[fin_ctx_reg];
  wire [              31:0] foffset = fq[`DN_SQ_OFFSET];
  reg  [     `DN_PKT_W-1:0] desc;
  reg  [`DN_PKT_PIECE_W-1:0] piece;
  reg  [PIECES*`DN_PKT_PIECE_W-1:0] pieces;

  always @(*) begin
    desc                      = {`DN_PKT_W{1'b0}};
    desc[`DN_PKT_CSLOT]       = cslot_reg[fin_ctx_reg];
    desc[`DN_PKT_QPN]         = fq[`DN_SQ_QPN];
    desc[`DN_PKT_OPCODE]      = opcode_reg[fin_ctx_reg];
    desc[`DN_PKT_PSN]         = fq[`DN_SQ_PSN];
    desc[`DN_PKT_ACKREQ]      = flast || is_fetch(fop) ||
                                (fq[`DN_SQ_ACK_COUNT] + 1'b1 >= cfg[`DN_CFG_ACK_REQ_INTV]);
    desc[`DN_PKT_SOLICITED]   = fsend && flast && finfo[FLAG_BASE+`DN_WQEF_SOLICITED];
    desc[`DN_PKT_PAYLOAD_LEN] = pay_reg[fin_ctx_reg];
    desc[`DN_PKT_CLASS]       = {1'b0, class_reg[fin_ctx_reg]};
    desc[`DN_PKT_RADDR]       = raddr_reg[fin_ctx_reg] + {32'd0, foffset};
    desc[`DN_PKT_RKEY]        = rkey_reg[fin_ctx_reg];
    desc[`DN_PKT_DMALEN]      = (fop == `DN_WOP_READ) ? total_reg[fin_ctx_reg] - foffset :
                                total_reg[fin_ctx_reg];
    desc[`DN_PKT_IMM]         = imm_reg[fin_ctx_reg];
    desc[`DN_PKT_ATOMIC_CMP]  = cmp_reg[fin_ctx_reg];
    desc[`DN_PKT_ATOMIC_SWAP] = swap_reg[fin_ctx_reg];
    desc[`DN_PKT_NUM_PIECES]  = pieces_reg[fin_ctx_reg];
    pieces                    = {(PIECES * `DN_PKT_PIECE_W) {1'b0}};
    for (p = 0; p < PIECES; p = p + 1) begin
      piece                   = {`DN_PKT_PIECE_W{1'b0}};
      piece[`DN_PIECE_ROW]    = piece_row_reg[{fin_ctx_reg, p[1:0]}];
      piece[`DN_PIECE_OFFSET] = piece_va_reg[{fin_ctx_reg, p[1:0]}][6:0];
      piece[`DN_PIECE_LEN]    = piece_len_reg[{fin_ctx_reg, p[1:0]}];
      if (p < pieces_reg[fin_ctx_reg]) begin
        pieces[p*`DN_PKT_PIECE_W+:`DN_PKT_PIECE_W] = piece;
      end
    end
    desc[`DN_PKT_PIECES]    = pieces;
    desc[`DN_PKT_CELLS]     = grant_reg[fin_ctx_reg];
    desc[`DN_PKT_NUM_CELLS] = cells_reg[fin_ctx_reg];
    desc[`DN_PKT_GEN]       = fq[`DN_SQ_GEN];
  end

  assign create_valid = fin_valid_reg && fin_packet && fin_go;
  assign create_cslot = cslot_reg[fin_ctx_reg];
  assign create_wslot = fq[`DN_SQ_CUR];
  assign create_class = {1'b0, class_reg[fin_ctx_reg]};
  assign create_psn   = fq[`DN_SQ_PSN];
  assign create_bytes = {1'b0, pay_reg[fin_ctx_reg]} + FRAME_EXTRA[13:0];
  assign create_reads   = fin_stale ? 6'd0 : reads_reg[fin_ctx_reg];
  assign create_discard = fin_stale;
  assign create_desc  = desc;

  // ==========================================================================
  // Payload reads
  // ==========================================================================
  wire [`DN_SREAD_W-1:0] job;

  assign job[`DN_SREAD_CTX]        = fin_ctx_reg;
  assign job[`DN_SREAD_CELLS]      = grant_reg[fin_ctx_reg];
  assign job[`DN_SREAD_COUNT]      = trans_count_reg[fin_ctx_reg];
  assign job[`DN_SREAD_ENTRY]      = create_entry;
  assign job[`DN_SREAD_QPN]        = fq[`DN_SQ_QPN];
  assign job[`DN_SREAD_CLASS]      = class_reg[fin_ctx_reg];
  assign job[`DN_SREAD_AFTER_WPSN] = fin_first;

  wire             read_done_valid;
  wire [CTX_W-1:0] read_done_ctx;

  dn_sched_read #(
      .CONTEXTS(N)
  ) u_read (
      .clk          (clk),
      .rst          (rst),
      .trans_wr_en  (kr_valid_reg && (krsp_status == `DN_KS_OK) &&
                     (trans_count_reg[krsp_ctx] != TRANS[3:0])),
      .trans_wr_addr({krsp_ctx, trans_count_reg[krsp_ctx][2:0]}),
      .trans_wr_data(kr_trans),
      .done_valid   (read_done_valid),
      .done_ctx     (read_done_ctx),
      .s_job_valid(fin_take && fin_reads),
      .s_job_ready(job_ready),
      .s_job_data (job),
      .wpsn_busy  (wpsn_count != 2'd0),
      .prd_room   (prd_room),
      .m_prd_valid(m_prd_valid),
      .m_prd_ready(m_prd_ready),
      .m_prd_data (m_prd_data)
  );

  // ==========================================================================
  // Commit answers
  // ==========================================================================
  wire                answer = rsp_valid && track1_valid_reg;
  wire                commit_answer = answer && (track1_kind_reg == `DN_SOP_COMMIT);
  wire [   CTX_W-1:0] answer_ctx = track1_ctx_reg;
  wire                commit_packet = (kind_reg[answer_ctx] == `DN_SKIND_PACKET);

  dn_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(N)
  ) u_finish_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(commit_answer && rsp_ok && (kind_reg[answer_ctx] != `DN_SKIND_SKIP)),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (answer_ctx),
      .m_valid(finish_valid),
      .m_ready(fin_load),
      .m_data (finish_ctx),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  assign refund_valid = commit_answer && rsp_ok;
  assign refund_class = class_reg[answer_ctx];
  assign refund_bytes = commit_packet ? FRAME_MAX[13:0] - {1'b0, pay_reg[answer_ctx]} - FRAME_EXTRA[13:0] :
                        FRAME_MAX[13:0];
  assign return_valid = op_taken && !op_answer;
  assign return_class = class_reg[op_ctx_reg];

  assign charge_valid  = commit_answer && rsp_ok && commit_packet;
  assign charge_cslot  = cslot_reg[answer_ctx];
  assign charge_pay    = pay_reg[answer_ctx];
  assign charge_opcode = opcode_reg[answer_ctx];

  // ==========================================================================
  // Context steps
  // ==========================================================================
  // Records keep every field, and each step reads only some.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_SQ_W-1:0] aq = qp_reg[answer_ctx];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] rsp_op = rsp_info[`DN_SW_OP];
  wire rsp_first_time = !rsp_first[`DN_SP_VALID];
  wire [4:0] aq_max_rd = (aq[`DN_SQ_MAX_RD] == 4'd0) ? 5'd1 : {1'b0, aq[`DN_SQ_MAX_RD]};
  wire credit_wait = rsp_first_time &&
                     ((rsp_info[FLAG_BASE+`DN_WQEF_FENCE] && (aq[`DN_SQ_RD_OUT] != 5'd0)) ||
                      (is_fetch(rsp_op) && (aq[`DN_SQ_RD_OUT] >= aq_max_rd)));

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
        state_reg[op_ctx_reg] <= C_FREE;
      end

      // operation answers
      if (answer) begin
        case (track1_kind_reg)
          `DN_SOP_LOAD_QP, `DN_SOP_CONN: begin
            qp_reg[answer_ctx] <= rsp_qp;
            // A packet of a refetched QP below the una it was refetched at
            // is created discarded, so only its range goes out.
            stale_reg[answer_ctx] <= rsp_qp[`DN_SQ_SKIP] &&
                                     ($signed(rsp_qp[`DN_SQ_PSN] - rsp_qp[`DN_SQ_FLOOR]) < 0);
            if (!rsp_qp[`DN_SQ_CUR_VALID] || (rsp_qp[`DN_SQ_PAUSED] && !rsp_qp[`DN_SQ_ERROR])) begin
              // A parked QP gives up any claim it holds on its class's cells.
              state_reg[answer_ctx] <= C_WITHDRAW;
            end else if (!rsp_qp[`DN_SQ_CONN_VALID] && !rsp_qp[`DN_SQ_ERROR]) begin
              state_reg[answer_ctx] <= C_CONN;
            end else begin
              go_op(answer_ctx, `DN_SOP_LOAD_WQE, 1'b0);
            end
          end

          `DN_SOP_LOAD_WQE: begin
            info_reg[answer_ctx]  <= rsp_info;
            first_reg[answer_ctx] <= rsp_first;
            // A WQE whose range reliability already holds is completed from
            // that range, so it is passed over without a second one.
            if (aq[`DN_SQ_ERROR] || rsp_info[`DN_SW_FLUSHED]) begin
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
        kind_reg[plan_ctx]        <= plan_kind;
        error_reg[plan_ctx]       <= plan_error;
        total_reg[plan_ctx]       <= plan_total;
        pay_reg[plan_ctx]         <= plan_pay;
        last_reg[plan_ctx]        <= plan_last;
        span_reg[plan_ctx]        <= plan_span;
        wqe_span_reg[plan_ctx]    <= plan_wqe_span;
        new_offset_reg[plan_ctx]  <= plan_new_offset;
        opcode_reg[plan_ctx]      <= plan_opcode;
        pieces_reg[plan_ctx]      <= plan_pieces;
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
      if (key_load) begin
        key_want_reg[key_index] <= 1'b0;
        key_wait_reg[key_index] <= 1'b1;
        key_age_reg[key_index]  <= 5'd0;
      end
      if (kr_valid_reg) begin
        key_wait_reg[krsp_ctx] <= 1'b0;
        if (krsp_status == `DN_KS_RETRY) begin
          key_retry_reg[krsp_ctx] <= 1'b1;
        end else if (krsp_status != `DN_KS_OK || trans_count_reg[krsp_ctx] == TRANS[3:0]) begin
          key_error_reg[krsp_ctx] <= 1'b1;
          kind_reg[krsp_ctx]      <= `DN_SKIND_ERROR;
          error_reg[krsp_ctx]     <= (krsp_status == `DN_KS_HOST_ERR) ? `DN_CQS_LOC_ACCESS_ERR :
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
              key_want_reg[krsp_ctx] <= 1'b1;
            end
          end else begin
            check_done_reg[krsp_ctx] <= kr_done + kr_part;
            key_want_reg[krsp_ctx]   <= 1'b1;
          end
        end
      end

      // Contexts that hold cells or were refused them wait here for their
      // checks. A check still out after LONG_WAIT cycles missed in the key
      // cache, so its cells go back and are asked for again when it is
      // answered, to avoid holding them for a host round trip.
      for (r = 0; r < N; r = r + 1) begin
        case (state_reg[r])
          C_CELLS: begin
            if (key_done_reg[r]) begin
              go_op(r[CTX_W-1:0], `DN_SOP_COMMIT, 1'b0);
            end else if ((key_retry_reg[r] || key_error_reg[r]) && !key_wait_reg[r]) begin
              state_reg[r]      <= C_DFREE;
              opk_reg[r]        <= key_error_reg[r] ? `DN_SOP_COMMIT : `DN_SOP_REQUEUE;
              release_reg[r]    <= !key_error_reg[r];
              park_after_reg[r] <= 1'b0;
              key_want_reg[r]   <= 1'b0;
            end else if (key_wait_reg[r] && (key_age_reg[r] >= LONG_WAIT[4:0])) begin
              state_reg[r]      <= C_DFREE;
              park_after_reg[r] <= 1'b1;
            end
          end
          C_PARKED: begin
            if (key_done_reg[r]) begin
              state_reg[r] <= C_ALLOC;
            end else if ((key_retry_reg[r] || key_error_reg[r]) && !key_wait_reg[r]) begin
              key_want_reg[r] <= 1'b0;
              go_op(r[CTX_W-1:0], key_error_reg[r] ? `DN_SOP_COMMIT : `DN_SOP_REQUEUE,
                    !key_error_reg[r]);
            end
          end
          C_SETTLE: begin
            if (!key_wait_reg[r]) begin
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
        end
      end
      if (dfree_load) begin
        state_reg[dfree_pick[CTX_W-1:0]] <= C_BUSY;
      end
      if (dfree_last) begin
        state_reg[dfree_ctx_reg] <= park_after_reg[dfree_ctx_reg] ? C_PARKED : C_OP;
      end

      // packets and ranges
      for (r = 0; r < N; r = r + 1) begin
        if (disc_hit[r] && ((state_reg[r] == C_DONE) ||
                            ((state_reg[r] == C_OP_WAIT) && (opk_reg[r] == `DN_SOP_COMMIT)) ||
                            (fin_valid_reg && (fin_ctx_reg == r[CTX_W-1:0])))) begin
          stale_reg[r] <= 1'b1;
        end
      end
      if (fin_load) begin
        state_reg[finish_ctx] <= C_BUSY;
      end
      // A context with payload reads keeps its translations until its last
      // read has gone out.
      if (fin_end) begin
        state_reg[fin_ctx_reg] <= (fin_take && fin_reads) ? C_BUSY : C_FREE;
      end
      if (read_done_valid) begin
        state_reg[read_done_ctx] <= C_FREE;
      end
    end
  end

endmodule
