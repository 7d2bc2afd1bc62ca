// ----------------------------------------------------------------------------
// dn_sched_stage_finish.v
// Staged packet creation, ranges and reads
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_stage_finish #(
    parameter CONTEXTS = 16,
    parameter CTX_W    = 4,
    parameter PIECES   = 4
) (
    input  wire                                                 clk,
    input  wire                                                 rst,
    // Only part of this port is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                `DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                                 m_prd_valid,
    input  wire                                                 m_prd_ready,
    output wire [                             `DN_PRDREQ_W-1:0] m_prd_data,
    input  wire [                            `DN_NUM_CLASS-1:0] prd_room,
    output wire                                                 m_wpsn_valid,
    input  wire                                                 m_wpsn_ready,
    output wire [                               `DN_WPSN_W-1:0] m_wpsn_data,
    input  wire                                                 disc_valid,
    input  wire [                              `DN_CSLOT_W-1:0] disc_cslot,
    input  wire                                                 disc_kind,
    input  wire [                                `DN_PSN_W-1:0] disc_psn,
    input  wire                                                 create_ready,
    // Only part of this port is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                           `DN_PT_ENTRY_W-1:0] create_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                                 create_valid,
    output wire [                              `DN_CSLOT_W-1:0] create_cslot,
    output wire [                              `DN_WSLOT_W-1:0] create_wslot,
    output wire [                              `DN_CLASS_W-1:0] create_class,
    output wire [                                `DN_PSN_W-1:0] create_psn,
    output wire [                                         13:0] create_bytes,
    output wire [                                          5:0] create_reads,
    output wire [                                `DN_PKT_W-1:0] create_desc,
    output wire                                                 create_discard,
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                               CONTEXTS*5-1:0] cells_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                               CONTEXTS*3-1:0] class_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                              CONTEXTS*64-1:0] cmp_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                     CONTEXTS*`DN_CSLOT_W-1:0] cslot_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                               CONTEXTS*8-1:0] error_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                                    CTX_W-1:0] finish_ctx,
    input  wire                                                 finish_valid,
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                        CONTEXTS*`DN_SP_W-1:0] first_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [CONTEXTS*(`DN_PKT_MAX_CELLS * `DN_CELL_W)-1:0] grant_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                              CONTEXTS*32-1:0] imm_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                        CONTEXTS*`DN_SW_W-1:0] info_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                               CONTEXTS*2-1:0] kind_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                             `DN_STRANS_W-1:0] kr_trans,
    input  wire                                                 kr_valid,
    input  wire [                                    CTX_W-1:0] krsp_ctx,
    input  wire [                                          2:0] krsp_status,
    input  wire [                                 CONTEXTS-1:0] last,
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                               CONTEXTS*8-1:0] opcode_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                              CONTEXTS*13-1:0] pay_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   (CONTEXTS * PIECES)*13-1:0] piece_len_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                    (CONTEXTS * PIECES)*6-1:0] piece_row_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   (CONTEXTS * PIECES)*64-1:0] piece_va_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                               CONTEXTS*3-1:0] pieces_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                        CONTEXTS*`DN_SQ_W-1:0] qp_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                              CONTEXTS*64-1:0] raddr_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                               CONTEXTS*6-1:0] reads_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                              CONTEXTS*32-1:0] rkey_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                                 CONTEXTS-1:0] stale,
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                              CONTEXTS*64-1:0] swap_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                              CONTEXTS*32-1:0] total_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                               CONTEXTS*4-1:0] trans_count_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                       CONTEXTS*`DN_PSN_W-1:0] wqe_span_table,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [                                 CONTEXTS-1:0] disc_hit,
    output wire [                                    CTX_W-1:0] fin_ctx,
    output wire                                                 fin_end,
    output wire                                                 fin_load,
    output wire                                                 fin_reads,
    output wire                                                 fin_take,
    output wire                                                 fin_valid,
    output wire [                                    CTX_W-1:0] read_done_ctx,
    output wire                                                 read_done_valid
);

  localparam N = CONTEXTS;
  localparam TRANS = 8;
  localparam FRAME_EXTRA = 64;
  localparam FLAG_BASE = `DN_SW_FLAGS_LOW;
  localparam CELLS_W = `DN_PKT_MAX_CELLS * `DN_CELL_W;

  integer i;
  integer p;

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
  wire [    CELLS_W-1:0] grant_at      [       0:N-1];
  wire [   `DN_SW_W-1:0] info_at       [       0:N-1];
  wire [            2:0] pieces_at     [       0:N-1];
  wire [           31:0] imm_at        [       0:N-1];
  wire [           63:0] piece_va_at   [0:N*PIECES-1];
  wire [            5:0] reads_at      [       0:N-1];
  wire [           31:0] rkey_at       [       0:N-1];
  wire [  `DN_PSN_W-1:0] wqe_span_at   [       0:N-1];
  wire [           63:0] swap_at       [       0:N-1];
  wire [            7:0] error_at      [       0:N-1];
  wire [            5:0] piece_row_at  [0:N*PIECES-1];
  wire [            7:0] opcode_at     [       0:N-1];
  wire [            4:0] cells_at      [       0:N-1];
  wire [           63:0] raddr_at      [       0:N-1];
  wire [            2:0] class_at      [       0:N-1];
  wire [   `DN_SQ_W-1:0] qp_at         [       0:N-1];
  wire [           63:0] cmp_at        [       0:N-1];
  wire [           31:0] total_at      [       0:N-1];
  wire [`DN_CSLOT_W-1:0] cslot_at      [       0:N-1];
  wire [            1:0] kind_at       [       0:N-1];
  wire [           12:0] pay_at        [       0:N-1];
  /* verilator lint_on UNUSEDSIGNAL */

  genvar entry;

  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_record
      assign first_at[entry] = first_table[entry*`DN_SP_W+:`DN_SP_W];
      assign trans_count_at[entry] = trans_count_table[entry*4+:4];
      assign grant_at[entry] = grant_table[entry*CELLS_W+:CELLS_W];
      assign info_at[entry] = info_table[entry*`DN_SW_W+:`DN_SW_W];
      assign pieces_at[entry] = pieces_table[entry*3+:3];
      assign imm_at[entry] = imm_table[entry*32+:32];
      assign reads_at[entry] = reads_table[entry*6+:6];
      assign rkey_at[entry] = rkey_table[entry*32+:32];
      assign wqe_span_at[entry] = wqe_span_table[entry*`DN_PSN_W+:`DN_PSN_W];
      assign swap_at[entry] = swap_table[entry*64+:64];
      assign error_at[entry] = error_table[entry*8+:8];
      assign opcode_at[entry] = opcode_table[entry*8+:8];
      assign cells_at[entry] = cells_table[entry*5+:5];
      assign raddr_at[entry] = raddr_table[entry*64+:64];
      assign class_at[entry] = class_table[entry*3+:3];
      assign qp_at[entry] = qp_table[entry*`DN_SQ_W+:`DN_SQ_W];
      assign cmp_at[entry] = cmp_table[entry*64+:64];
      assign total_at[entry] = total_table[entry*32+:32];
      assign cslot_at[entry] = cslot_table[entry*`DN_CSLOT_W+:`DN_CSLOT_W];
      assign kind_at[entry] = kind_table[entry*2+:2];
      assign pay_at[entry] = pay_table[entry*13+:13];
    end
    for (entry = 0; entry < N * PIECES; entry = entry + 1) begin : g_piece
      assign piece_len_at[entry] = piece_len_table[entry*13+:13];
      assign piece_va_at[entry]  = piece_va_table[entry*64+:64];
      assign piece_row_at[entry] = piece_row_table[entry*6+:6];
    end
  endgenerate

  // ==========================================================================
  // WQE PSN ranges
  // ==========================================================================
  // Committed steps finish in commit order, so the packets and the ranges of
  // one QP leave in PSN order whatever the contexts' numbers. A first
  // packet's range goes out when its packet is created, and a flushed or
  // failed WQE's range goes out on its own.
  wire             wpsn_ready;
  wire [      1:0] wpsn_count;
  reg              fin_valid_reg;
  reg  [CTX_W-1:0] fin_ctx_reg;
  wire             fin_packet = (kind_at[fin_ctx_reg] == `DN_SKIND_PACKET);
  wire             fin_first = !first_at[fin_ctx_reg][`DN_SP_VALID];
  assign fin_take = create_valid && create_ready;
  wire fin_range = fin_valid_reg && !fin_packet && wpsn_ready;
  assign fin_end = fin_take || fin_range;
  wire             wpsn_push = (fin_take && fin_first) || fin_range;
  wire [CTX_W-1:0] wpsn_ctx = fin_ctx_reg;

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
      wpsn_of = {`DN_WPSN_W{1'b0}};
      wpsn_of[`DN_WPSN_QPN] = qp[`DN_SQ_QPN];
      wpsn_of[`DN_WPSN_CSLOT] = cslot;
      wpsn_of[`DN_WPSN_WSLOT] = qp[`DN_SQ_CUR];
      wpsn_of[`DN_WPSN_INDEX] = info[`DN_SW_INDEX];
      wpsn_of[`DN_WPSN_FIRST_PSN] = qp[`DN_SQ_PSN];
      wpsn_of[`DN_WPSN_LAST_PSN]  = (kind == `DN_SKIND_PACKET) ?
                                    qp[`DN_SQ_PSN] + wqe_span - 1'b1 : qp[`DN_SQ_PSN];
      wpsn_of[`DN_WPSN_OP] = info[`DN_SW_OP];
      wpsn_of[`DN_WPSN_SIGNALED] = info[FLAG_BASE+`DN_WQEF_SIGNALED];
      wpsn_of[`DN_WPSN_FLUSHED] = (kind == `DN_SKIND_FLUSH);
      wpsn_of[`DN_WPSN_ERROR] = error;
      wpsn_of[`DN_WPSN_RETRY_CNT] = qp[`DN_SQ_RETRY_CNT];
      wpsn_of[`DN_WPSN_RGEN] = qp[`DN_SQ_RGEN];
      wpsn_of[`DN_WPSN_RNR_RETRY] = qp[`DN_SQ_RNR_RETRY];
      wpsn_of[`DN_WPSN_TIMEOUT] = qp[`DN_SQ_TIMEOUT];
      wpsn_of[`DN_WPSN_SCQN] = qp[`DN_SQ_SCQN];
      wpsn_of[`DN_WPSN_PMTU] = pmtu_of(qp[`DN_SQ_PMTU]);
      wpsn_of[`DN_WPSN_PD] = qp[`DN_SQ_PD];
      wpsn_of[`DN_WPSN_MSG_LEN] = (kind == `DN_SKIND_PACKET) ? total : 32'd0;
    end
  endfunction

  dn_fifo #(
      .WIDTH(`DN_WPSN_W),
      .DEPTH(2)
  ) u_wpsn_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(wpsn_push),
      .s_ready(wpsn_ready),
      .s_data(wpsn_of(
          qp_at[wpsn_ctx],
          info_at[wpsn_ctx],
          cslot_at[wpsn_ctx],
          kind_at[wpsn_ctx],
          error_at[wpsn_ctx],
          wqe_span_at[wpsn_ctx],
          total_at[wpsn_ctx]
      )),
      .m_valid(m_wpsn_valid),
      .m_ready(m_wpsn_ready),
      .m_data(m_wpsn_data),
      .count(wpsn_count)
  );

  // ==========================================================================
  // Packet creation
  // ==========================================================================
  // One context at a time offers its packet. The offer starts only when its
  // range and its read job have room, and both only grow while it waits.
  assign fin_load = !fin_valid_reg && finish_valid;

  // A discard of the QP that meets a committed packet not yet in the table
  // marks it, and the packet is created already discarded, so a restart
  // never leaves a packet of the old generation behind.
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      disc_hit[i] = disc_valid && (cslot_at[i] == disc_cslot) &&
                    ((disc_kind == `DN_DISC_ALL) || ($signed(qp_at[i][`DN_SQ_PSN] - disc_psn) < 0));
    end
  end

  wire fin_stale = stale[fin_ctx_reg] || disc_hit[fin_ctx_reg];
  wire job_ready;
  assign fin_reads = (trans_count_at[fin_ctx_reg] != 4'd0) && !fin_stale;
  wire fin_go = (!fin_first || wpsn_ready) && (!fin_reads || job_ready);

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
  wire [              `DN_SQ_W-1:0] fq = qp_at[fin_ctx_reg];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [              `DN_SW_W-1:0] finfo = info_at[fin_ctx_reg];
  wire [             `DN_WOP_W-1:0] fop = finfo[`DN_SW_OP];
  wire                              fsend = (fop == `DN_WOP_SEND) || (fop == `DN_WOP_SEND_IMM);
  wire                              flast = last[fin_ctx_reg];
  wire [                      31:0] foffset = fq[`DN_SQ_OFFSET];
  reg  [             `DN_PKT_W-1:0] desc;
  reg  [       `DN_PKT_PIECE_W-1:0] piece;
  reg  [PIECES*`DN_PKT_PIECE_W-1:0] pieces;

  always @(*) begin
    desc = {`DN_PKT_W{1'b0}};
    desc[`DN_PKT_CSLOT] = cslot_at[fin_ctx_reg];
    desc[`DN_PKT_QPN] = fq[`DN_SQ_QPN];
    desc[`DN_PKT_OPCODE] = opcode_at[fin_ctx_reg];
    desc[`DN_PKT_PSN] = fq[`DN_SQ_PSN];
    desc[`DN_PKT_ACKREQ] = flast || is_fetch(fop) ||
        (fq[`DN_SQ_ACK_COUNT] + 1'b1 >= cfg[`DN_CFG_ACK_REQ_INTV]);
    desc[`DN_PKT_SOLICITED] = fsend && flast && finfo[FLAG_BASE+`DN_WQEF_SOLICITED];
    desc[`DN_PKT_PAYLOAD_LEN] = pay_at[fin_ctx_reg];
    desc[`DN_PKT_CLASS] = {1'b0, class_at[fin_ctx_reg]};
    desc[`DN_PKT_RADDR] = raddr_at[fin_ctx_reg] + {32'd0, foffset};
    desc[`DN_PKT_RKEY] = rkey_at[fin_ctx_reg];
    desc[`DN_PKT_DMALEN]      = (fop == `DN_WOP_READ) ? total_at[fin_ctx_reg] - foffset :
                                total_at[fin_ctx_reg];
    desc[`DN_PKT_IMM] = imm_at[fin_ctx_reg];
    desc[`DN_PKT_ATOMIC_CMP] = cmp_at[fin_ctx_reg];
    desc[`DN_PKT_ATOMIC_SWAP] = swap_at[fin_ctx_reg];
    desc[`DN_PKT_NUM_PIECES] = pieces_at[fin_ctx_reg];
    pieces = {(PIECES * `DN_PKT_PIECE_W) {1'b0}};
    for (p = 0; p < PIECES; p = p + 1) begin
      piece                   = {`DN_PKT_PIECE_W{1'b0}};
      piece[`DN_PIECE_ROW]    = piece_row_at[{fin_ctx_reg, p[1:0]}];
      piece[`DN_PIECE_OFFSET] = piece_va_at[{fin_ctx_reg, p[1:0]}][6:0];
      piece[`DN_PIECE_LEN]    = piece_len_at[{fin_ctx_reg, p[1:0]}];
      if (p < pieces_at[fin_ctx_reg]) begin
        pieces[p*`DN_PKT_PIECE_W+:`DN_PKT_PIECE_W] = piece;
      end
    end
    desc[`DN_PKT_PIECES]    = pieces;
    desc[`DN_PKT_CELLS]     = grant_at[fin_ctx_reg];
    desc[`DN_PKT_NUM_CELLS] = cells_at[fin_ctx_reg];
    desc[`DN_PKT_GEN]       = fq[`DN_SQ_GEN];
  end

  assign create_valid = fin_valid_reg && fin_packet && fin_go;
  assign create_cslot = cslot_at[fin_ctx_reg];
  assign create_wslot = fq[`DN_SQ_CUR];
  assign create_class = {1'b0, class_at[fin_ctx_reg]};
  assign create_psn = fq[`DN_SQ_PSN];
  assign create_bytes = {1'b0, pay_at[fin_ctx_reg]} + FRAME_EXTRA[13:0];
  assign create_reads = fin_stale ? 6'd0 : reads_at[fin_ctx_reg];
  assign create_discard = fin_stale;
  assign create_desc = desc;

  // ==========================================================================
  // Payload reads
  // ==========================================================================
  wire [`DN_SREAD_W-1:0] job;

  assign job[`DN_SREAD_CTX]        = fin_ctx_reg;
  assign job[`DN_SREAD_CELLS]      = grant_at[fin_ctx_reg];
  assign job[`DN_SREAD_COUNT]      = trans_count_at[fin_ctx_reg];
  assign job[`DN_SREAD_ENTRY]      = create_entry;
  assign job[`DN_SREAD_QPN]        = fq[`DN_SQ_QPN];
  assign job[`DN_SREAD_CLASS]      = class_at[fin_ctx_reg];
  assign job[`DN_SREAD_AFTER_WPSN] = fin_first;

  dn_sched_read #(
      .CONTEXTS(N)
  ) u_read (
      .clk(clk),
      .rst(rst),
      .trans_wr_en  (kr_valid && (krsp_status == `DN_KS_OK) &&
                     (trans_count_at[krsp_ctx] != TRANS[3:0])),
      .trans_wr_addr({krsp_ctx, trans_count_at[krsp_ctx][2:0]}),
      .trans_wr_data(kr_trans),
      .done_valid(read_done_valid),
      .done_ctx(read_done_ctx),
      .s_job_valid(fin_take && fin_reads),
      .s_job_ready(job_ready),
      .s_job_data(job),
      .wpsn_busy(wpsn_count != 2'd0),
      .prd_room(prd_room),
      .m_prd_valid(m_prd_valid),
      .m_prd_ready(m_prd_ready),
      .m_prd_data(m_prd_data)
  );

  assign fin_ctx   = fin_ctx_reg;
  assign fin_valid = fin_valid_reg;

endmodule
