// ----------------------------------------------------------------------------
// dn_sched_stage.v
// Request staging engine, readiness through payload reads
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_stage (
    input wire                 clk,
    input wire                 rst,
    // Only the weights and the acknowledge interval are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // staging rings
    input  wire [                          7:0] ring_valid,
    input  wire [`DN_NUM_CLASS*`DN_CSLOT_W-1:0] ring_head,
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
    // Only the status and the connection segment are read.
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
    // One check is outstanding at a time, so the tag is not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_KRSP_W-1:0] s_skey_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // cells
    output wire                      m_alloc_valid,
    input  wire                      m_alloc_ready,
    output wire [   `DN_ALLOC_W-1:0] m_alloc_data,
    input  wire                      s_alloc_rsp_valid,
    input  wire [`DN_ALLOCRSP_W-1:0] s_alloc_rsp_data,
    output wire                      m_dfree_valid,
    input  wire                      m_dfree_ready,
    output wire [    `DN_CELL_W-1:0] m_dfree_data,

    // payload reads
    output wire                    m_prd_valid,
    input  wire                    m_prd_ready,
    output wire [`DN_PRDREQ_W-1:0] m_prd_data,

    // WQE PSN ranges
    output wire                  m_wpsn_valid,
    input  wire                  m_wpsn_ready,
    output wire [`DN_WPSN_W-1:0] m_wpsn_data,

    // packet table
    input  wire [            8:0] pt_avail,
    input  wire                   create_ready,
    input  wire [            5:0] create_entry,
    output wire                   create_valid,
    output wire [`DN_CSLOT_W-1:0] create_cslot,
    output wire [`DN_WSLOT_W-1:0] create_wslot,
    output wire [`DN_CLASS_W-1:0] create_class,
    output wire [  `DN_PSN_W-1:0] create_psn,
    output wire [           13:0] create_bytes,
    output wire [            5:0] create_reads,
    output wire [  `DN_PKT_W-1:0] create_desc
);

  // ==========================================================================
  // Sizes and states
  // ==========================================================================
  localparam PIECES = 4;
  localparam TRANS = 8;
  localparam CREDIT_W = 20;
  localparam FRAME_EXTRA = 64;
  localparam MAX_CELLS = `DN_PKT_MAX_CELLS;

  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_OP = 5'd1;
  localparam [4:0] S_OP_WAIT = 5'd2;
  localparam [4:0] S_GOT_QP = 5'd3;
  localparam [4:0] S_CONN = 5'd4;
  localparam [4:0] S_CONN_WAIT = 5'd5;
  localparam [4:0] S_GOT_WQE = 5'd6;
  localparam [4:0] S_BODY = 5'd7;
  localparam [4:0] S_BODY_WAIT = 5'd8;
  localparam [4:0] S_PLAN = 5'd9;
  localparam [4:0] S_PIECE = 5'd10;
  localparam [4:0] S_KEY = 5'd11;
  localparam [4:0] S_KEY_WAIT = 5'd12;
  localparam [4:0] S_ALLOC = 5'd13;
  localparam [4:0] S_COMMITTED = 5'd15;
  localparam [4:0] S_CREATE = 5'd16;
  localparam [4:0] S_WPSN = 5'd17;
  localparam [4:0] S_READ = 5'd18;
  localparam [4:0] S_DFREE = 5'd19;
  localparam [4:0] S_REPLENISH = 5'd20;
  localparam [4:0] S_SETTLE = 5'd21;

  // what follows a committed operation
  localparam [2:0] AFTER_NONE = 3'd0;
  localparam [2:0] AFTER_QP = 3'd1;
  localparam [2:0] AFTER_WQE = 3'd2;
  localparam [2:0] AFTER_COMMIT = 3'd3;
  localparam [2:0] AFTER_RELOAD = 3'd4;

  // what follows returned cells
  localparam [1:0] THEN_RETRY = 2'd0;
  localparam [1:0] THEN_RELEASE = 2'd1;
  localparam [1:0] THEN_ERROR = 2'd2;

  // what a committed step still has to send
  localparam [1:0] KIND_PACKET = 2'd0;
  localparam [1:0] KIND_FLUSH = 2'd1;
  localparam [1:0] KIND_ERROR = 2'd2;
  localparam [1:0] KIND_SKIP = 2'd3;

  reg        [         4:0] state_reg;
  reg        [         2:0] after_reg;
  reg        [         2:0] last_class_reg;

  // ==========================================================================
  // Class selection for staging
  // ==========================================================================
  // Each backlogged class earns its weight in bytes whenever none has credit
  // left, and pays for the bytes it stages.
  reg signed [CREDIT_W-1:0] credit_reg     [0:7];
  reg        [         2:0] rr_reg;
  reg        [         7:0] eligible;
  reg                       pick_valid;
  reg        [         2:0] pick_class;
  integer                   c;
  integer                   d;

  always @(*) begin
    for (c = 0; c < 8; c = c + 1) begin
      eligible[c] = ring_valid[c] && (credit_reg[c] > 0);
    end
    pick_valid = 1'b0;
    pick_class = 3'd0;
    for (d = 7; d >= 0; d = d - 1) begin
      if (eligible[(rr_reg+d[2:0])&3'd7]) begin
        pick_valid = 1'b1;
        pick_class = rr_reg + d[2:0];
      end
    end
  end

  // The pop and the pick are in the same cycle, so the head taken is the
  // head removed.
  assign ring_pop       = (state_reg == S_IDLE) && pick_valid;
  assign ring_pop_class = pick_class;

  function [CREDIT_W-1:0] weight_of;
    input [2:0] cls;
    reg [15:0] value;
    begin
      value     = cfg[624+cls*16+:16];
      weight_of = {{(CREDIT_W - 16) {1'b0}}, (value == 16'd0) ? 16'd1 : value};
    end
  endfunction

  // ==========================================================================
  // Attempt registers
  // ==========================================================================
  reg  [   `DN_CSLOT_W-1:0] cslot_reg;
  // Records keep every field, and each step reads only some.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [      `DN_SQ_W-1:0] qp_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [      `DN_SW_W-1:0] info_reg;
  // Only the valid bit of the PSN range matters here.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [      `DN_SP_W-1:0] first_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [     `DN_WQE_W-1:0] body_reg;
  reg  [               1:0] kind_reg;
  reg  [               7:0] error_reg;

  wire [   `DN_WSLOT_W-1:0] cur_wslot = qp_reg[`DN_SQ_CUR];
  // Only the fields kept per slot are read from the segment.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_QPC_CONN_W-1:0] conn = s_sctx_rsp_data[`DN_CTXRSP_CONN];
  /* verilator lint_on UNUSEDSIGNAL */
  localparam FLAG_BASE = 34;
  wire [3:0] wop = info_reg[`DN_SW_OP];
  wire is_send = (wop == `DN_WOP_SEND) || (wop == `DN_WOP_SEND_IMM);
  wire is_write = (wop == `DN_WOP_WRITE) || (wop == `DN_WOP_WRITE_IMM);
  wire is_read = (wop == `DN_WOP_READ);
  wire is_atomic = (wop == `DN_WOP_CMP_SWAP) || (wop == `DN_WOP_FETCH_ADD);
  wire has_imm = (wop == `DN_WOP_SEND_IMM) || (wop == `DN_WOP_WRITE_IMM);
  wire first_time = !first_reg[`DN_SP_VALID];
  wire [4:0] max_rd = (qp_reg[`DN_SQ_MAX_RD] == 4'd0) ? 5'd1 : {1'b0, qp_reg[`DN_SQ_MAX_RD]};
  wire [            2:0]  pmtu_code = (qp_reg[`DN_SQ_PMTU] < `DN_PMTU_1024) ? `DN_PMTU_1024 :
                                      (qp_reg[`DN_SQ_PMTU] > `DN_PMTU_4096) ? `DN_PMTU_4096 :
                                      qp_reg[`DN_SQ_PMTU];
  wire [3:0] pmtu_shift = {1'b0, pmtu_code} + 4'd7;
  wire [31:0] pmtu_bytes = 32'd1 << pmtu_shift;

  // ==========================================================================
  // Plan
  // ==========================================================================
  reg [63:0] sge_addr[0:PIECES-1];
  reg [31:0] sge_len[0:PIECES-1];
  reg [31:0] sge_key[0:PIECES-1];
  reg [31:0] total;
  reg [2:0] num_sge;
  integer s;

  always @(*) begin
    num_sge = (body_reg[`DN_WQE_NUM_SGE] > 8'd4) ? 3'd4 : body_reg[18:16];
    total   = 32'd0;
    for (s = 0; s < PIECES; s = s + 1) begin
      sge_addr[s] = body_reg[`DN_WQE_SGE_BASE+s*`DN_WQE_SGE_W+:64];
      sge_len[s]  = body_reg[`DN_WQE_SGE_BASE+s*`DN_WQE_SGE_W+64+:32];
      sge_key[s]  = body_reg[`DN_WQE_SGE_BASE+s*`DN_WQE_SGE_W+96+:32];
      if (s < num_sge) begin
        total = total + sge_len[s];
      end
    end
  end

  reg [31:0] total_reg;
  reg [12:0] pay_reg;
  reg last_pkt_reg;
  // PSN spans wrap at 24 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] span_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  // PSN spans wrap at 24 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] wqe_span_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [31:0] new_offset_reg;
  reg ackreq;
  reg [7:0] opcode_reg;

  wire [31:0] offset = qp_reg[`DN_SQ_OFFSET];
  wire [31:0] remaining = total - offset;
  wire [31:0] pay_full = (remaining > pmtu_bytes) ? pmtu_bytes : remaining;
  wire last_full = (remaining <= pmtu_bytes);
  wire [31:0] span_total = ((total + pmtu_bytes - 1'b1) >> pmtu_shift);
  wire [31:0] span_left = ((remaining + pmtu_bytes - 1'b1) >> pmtu_shift);
  wire [7:0] ack_interval = cfg[`DN_CFG_ACK_REQ_INTV];

  // ==========================================================================
  // Pieces
  // ==========================================================================
  reg [2:0] piece_count_reg;
  reg [63:0] piece_va_reg[0:PIECES-1];
  reg [12:0] piece_len_reg[0:PIECES-1];
  reg [5:0] piece_row_reg[0:PIECES-1];
  reg [31:0] piece_key_reg[0:PIECES-1];
  reg [1:0] walk_sge_reg;
  reg [31:0] walk_off_reg;
  reg [12:0] left_reg;
  reg [5:0] row_pos_reg;

  wire [63:0] walk_va = sge_addr[walk_sge_reg] + {32'd0, walk_off_reg};
  wire [6:0] walk_lead = walk_va[6:0];
  wire [31:0] walk_sge_left = sge_len[walk_sge_reg] - walk_off_reg;
  wire walk_skip = (walk_off_reg >= sge_len[walk_sge_reg]);
  wire [12:0] walk_fit = (walk_sge_left < {19'd0, left_reg}) ? walk_sge_left[12:0] : left_reg;
  wire [12:0] walk_take = walk_fit;
  // Row counts halve to cells, so the low bit is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [6:0] row_cells = {1'b0, row_pos_reg} + 7'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  // Rows of a piece fit in six bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] walk_rows = ({7'd0, walk_lead} + {1'b0, walk_take} + 14'd127) >> 7;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Translations
  // ==========================================================================
  reg [2:0] key_piece_reg;
  reg [12:0] key_done_reg;
  reg [3:0] trans_count_reg;
  reg [63:0] trans_pa_reg[0:TRANS-1];
  reg [12:0] trans_len_reg[0:TRANS-1];
  reg [5:0] trans_row_reg[0:TRANS-1];
  reg [5:0] reads_reg;

  wire [63:0] key_va = piece_va_reg[key_piece_reg[1:0]] + {51'd0, key_done_reg};
  wire [12:0] key_len = piece_len_reg[key_piece_reg[1:0]] - key_done_reg;
  wire [2:0] krsp_status = s_skey_rsp_data[`DN_KRSP_STATUS];
  wire [63:0] krsp_pa = s_skey_rsp_data[`DN_KRSP_PA];
  wire [21:0] krsp_left = s_skey_rsp_data[`DN_KRSP_PAGE_LEFT];
  wire [          12:0] key_part = ((krsp_left != 22'd0) && (krsp_left < {9'd0, key_len})) ?
                                   krsp_left[12:0] : key_len;
  wire [6:0] key_lead = key_va[6:0];
  // Only the row part of the reach is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] key_reach = {7'd0, piece_va_reg[key_piece_reg[1:0]][6:0]} + {1'b0, key_done_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [5:0] key_row = piece_row_reg[key_piece_reg[1:0]] + key_reach[12:7];
  wire [13:0] key_rows = ({7'd0, key_lead} + {1'd0, key_part} + 14'd127) >> 7;
  wire [2:0] key_first_beats = 3'd4 - {1'b0, krsp_pa[8:7]};
  wire [           5:0] key_reads = (key_rows <= {11'd0, key_first_beats}) ? 6'd1 :
                                    6'd1 + ((key_rows[5:0] - {3'd0, key_first_beats} + 6'd3) >> 2);

  // ==========================================================================
  // Cells
  // ==========================================================================
  reg [4:0] cells_reg;
  // The grant bit and the cells are read, the echoed request is not.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_ALLOCRSP_W-1:0] grant_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [4:0] dfree_index_reg;
  reg [1:0] dfree_then_reg;
  reg alloc_out_reg;
  reg [5:0] entry_reg;

  // ==========================================================================
  // Reads
  // ==========================================================================
  reg [3:0] read_trans_reg;
  reg [63:0] read_pa_reg;
  reg [5:0] read_row_reg;
  reg [5:0] read_rows_left_reg;

  wire [2:0] read_next = read_trans_reg[2:0] + 3'd1;
  wire [2:0] read_room = 3'd4 - {1'b0, read_pa_reg[8:7]};
  wire [           2:0] read_beats = ({3'd0, read_room} < read_rows_left_reg) ? read_room : read_rows_left_reg[2:0];
  // Cells are padded to every value of the index, so no select leaves the
  // grant.
  wire [`DN_CELL_W-1:0] grant_cell[0:31];

  genvar gc;

  generate
    for (gc = 0; gc < 32; gc = gc + 1) begin : g_cell
      if (gc < MAX_CELLS) begin : g_real
        assign grant_cell[gc] = grant_reg[21+gc*`DN_CELL_W+:`DN_CELL_W];
      end else begin : g_pad
        assign grant_cell[gc] = {`DN_CELL_W{1'b0}};
      end
    end
  endgenerate

  // The low bits of the sum are dropped by the row division.
  /* verilator lint_off UNUSEDSIGNAL */
  function [5:0] rows_of;
    input [6:0] lead;
    input [12:0] length;
    reg [13:0] sum;
    begin
      sum     = {7'd0, lead} + {1'b0, length} + 14'd127;
      rows_of = sum[12:7];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [9:0] row_of;
    input [5:0] row;
    begin
      row_of = {grant_cell[row[5:1]], row[0]};
    end
  endfunction

  // ==========================================================================
  // Output registers
  // ==========================================================================
  reg                    sctx_valid_reg;
  reg                    swrd_valid_reg;
  reg                    skey_valid_reg;
  reg [  `DN_KREQ_W-1:0] skey_data_reg;
  reg                    alloc_valid_reg;
  reg [ `DN_ALLOC_W-1:0] alloc_data_reg;
  reg                    dfree_valid_reg;
  reg                    prd_valid_reg;
  reg [`DN_PRDREQ_W-1:0] prd_data_reg;
  reg                    wpsn_valid_reg;
  reg [  `DN_WPSN_W-1:0] wpsn_data_reg;
  reg                    create_valid_reg;

  assign m_sctx_valid = sctx_valid_reg;
  assign m_sctx_data = {8'd0, `DN_PIN_NONE, qp_reg[`DN_SQ_QPN]};
  assign m_swrd_valid = swrd_valid_reg;
  assign m_swrd_data = cur_wslot;
  assign m_skey_valid = skey_valid_reg;
  assign m_skey_data = skey_data_reg;
  assign m_alloc_valid = alloc_valid_reg;
  assign m_alloc_data = alloc_data_reg;
  assign m_dfree_valid = dfree_valid_reg;
  assign m_dfree_data = grant_cell[dfree_index_reg];
  assign m_prd_valid = prd_valid_reg;
  assign m_prd_data = prd_data_reg;
  assign m_wpsn_valid = wpsn_valid_reg;
  assign m_wpsn_data = wpsn_data_reg;

  // ==========================================================================
  // Descriptor
  // ==========================================================================
  localparam PIECE_W = `DN_PKT_PIECE_W;

  reg     [     `DN_PKT_W-1:0] desc;
  reg     [       PIECE_W-1:0] piece;
  reg     [PIECES*PIECE_W-1:0] pieces;
  integer                      p;

  always @(*) begin
    desc                      = {`DN_PKT_W{1'b0}};
    desc[`DN_PKT_CSLOT]       = cslot_reg;
    desc[`DN_PKT_QPN]         = qp_reg[`DN_SQ_QPN];
    desc[`DN_PKT_OPCODE]      = opcode_reg;
    desc[`DN_PKT_PSN]         = qp_reg[`DN_SQ_PSN];
    desc[`DN_PKT_ACKREQ]      = ackreq;
    desc[`DN_PKT_SOLICITED]   = is_send && last_pkt_reg && info_reg[FLAG_BASE+`DN_WQEF_SOLICITED];
    desc[`DN_PKT_PAYLOAD_LEN] = pay_reg;
    desc[`DN_PKT_CLASS]       = {1'b0, qp_reg[`DN_SQ_CLASS]};
    desc[`DN_PKT_RADDR]       = body_reg[`DN_WQE_RADDR] + {32'd0, offset};
    desc[`DN_PKT_RKEY]        = body_reg[`DN_WQE_RKEY];
    desc[`DN_PKT_DMALEN]      = is_read ? total_reg - offset : total_reg;
    desc[`DN_PKT_IMM]         = body_reg[`DN_WQE_IMM];
    desc[`DN_PKT_ATOMIC_CMP]  = body_reg[`DN_WQE_CMP];
    desc[`DN_PKT_ATOMIC_SWAP] = body_reg[`DN_WQE_SWAP_ADD];
    desc[`DN_PKT_NUM_PIECES]  = piece_count_reg;
    pieces                    = {(PIECES * PIECE_W) {1'b0}};
    for (p = 0; p < PIECES; p = p + 1) begin
      piece                   = {PIECE_W{1'b0}};
      piece[`DN_PIECE_ROW]    = piece_row_reg[p];
      piece[`DN_PIECE_OFFSET] = piece_va_reg[p][6:0];
      piece[`DN_PIECE_LEN]    = piece_len_reg[p];
      if (p < piece_count_reg) begin
        pieces[p*PIECE_W+:PIECE_W] = piece;
      end
    end
    desc[`DN_PKT_PIECES]    = pieces;
    desc[`DN_PKT_CELLS]     = grant_reg[`DN_ALLOCRSP_CELLS];
    desc[`DN_PKT_NUM_CELLS] = cells_reg;
    desc[`DN_PKT_GEN]       = qp_reg[`DN_SQ_GEN];
  end

  assign create_valid = create_valid_reg;
  assign create_cslot = cslot_reg;
  assign create_wslot = cur_wslot;
  assign create_class = {1'b0, qp_reg[`DN_SQ_CLASS]};
  assign create_psn   = qp_reg[`DN_SQ_PSN];
  assign create_bytes = {1'b0, pay_reg} + FRAME_EXTRA[13:0];
  assign create_reads = reads_reg;
  assign create_desc  = desc;

  // ==========================================================================
  // Engine
  // ==========================================================================
  task automatic issue;
    input [`DN_SOP_W-1:0] kind;
    input [2:0] after;
    begin
      op_valid  <= 1'b1;
      op_kind   <= kind;
      after_reg <= after;
      state_reg <= S_OP;
    end
  endtask

  always @(posedge clk) begin
    if (rst) begin
      state_reg        <= S_IDLE;
      after_reg        <= AFTER_NONE;
      rr_reg           <= 3'd0;
      last_class_reg   <= 3'd0;
      op_valid         <= 1'b0;
      op_wslot         <= {`DN_WSLOT_W{1'b0}};
      sctx_valid_reg   <= 1'b0;
      swrd_valid_reg   <= 1'b0;
      skey_valid_reg   <= 1'b0;
      alloc_valid_reg  <= 1'b0;
      dfree_valid_reg  <= 1'b0;
      alloc_out_reg    <= 1'b0;
      dfree_then_reg   <= THEN_RETRY;
      prd_valid_reg    <= 1'b0;
      wpsn_valid_reg   <= 1'b0;
      create_valid_reg <= 1'b0;
      for (c = 0; c < 8; c = c + 1) begin
        credit_reg[c] <= {CREDIT_W{1'b0}};
      end
    end else begin
      // The cell request runs beside the key checks.
      if (alloc_valid_reg && m_alloc_ready) begin
        alloc_valid_reg <= 1'b0;
      end
      if (alloc_out_reg && !alloc_valid_reg && s_alloc_rsp_valid) begin
        alloc_out_reg <= 1'b0;
        grant_reg     <= s_alloc_rsp_data;
      end

      case (state_reg)
        S_IDLE: begin
          if (pick_valid) begin
            last_class_reg <= pick_class;
            rr_reg         <= pick_class + 1'b1;
            cslot_reg      <= ring_head[pick_class*`DN_CSLOT_W+:`DN_CSLOT_W];
            op_cslot       <= ring_head[pick_class*`DN_CSLOT_W+:`DN_CSLOT_W];
            op_release     <= 1'b0;
            op_packet      <= 1'b0;
            op_done        <= 1'b0;
            op_set_error   <= 1'b0;
            op_rd_inc      <= 1'b0;
            op_first_write <= 1'b0;
            issue(`DN_SOP_LOAD_QP, AFTER_QP);
          end else if (ring_valid != 8'd0) begin
            state_reg <= S_REPLENISH;
          end
        end

        // The class of the QP just staged counts as backlogged, because its
        // only QP may be back in the ring a cycle later. Credit is refilled up
        // to two quanta, so a class that missed a turn keeps its share.
        S_REPLENISH: begin
          for (c = 0; c < 8; c = c + 1) begin
            if ((ring_valid[c] || (last_class_reg == c[2:0])) && (credit_reg[c] <= $signed(
                    weight_of(c[2:0])
                ))) begin
              credit_reg[c] <= credit_reg[c] + $signed(weight_of(c[2:0]));
            end
          end
          state_reg <= S_IDLE;
        end

        S_OP: begin
          if (op_ready) begin
            op_valid  <= 1'b0;
            state_reg <= (after_reg == AFTER_NONE) ? S_IDLE : S_OP_WAIT;
          end
        end

        S_OP_WAIT: begin
          if (rsp_valid) begin
            case (after_reg)
              AFTER_QP, AFTER_RELOAD: begin
                qp_reg    <= rsp_qp;
                state_reg <= S_GOT_QP;
              end
              AFTER_WQE: begin
                info_reg  <= rsp_info;
                first_reg <= rsp_first;
                state_reg <= S_GOT_WQE;
              end
              default: begin
                state_reg <= S_COMMITTED;
                if (!rsp_ok) begin
                  dfree_index_reg <= 5'd0;
                  dfree_then_reg <= THEN_RETRY;
                  state_reg <= (cells_reg != 5'd0 && kind_reg == KIND_PACKET) ? S_DFREE : S_IDLE;
                  if (cells_reg == 5'd0 || kind_reg != KIND_PACKET) begin
                    op_release <= 1'b0;
                    issue(`DN_SOP_REQUEUE, AFTER_NONE);
                  end else begin
                    dfree_valid_reg <= 1'b1;
                  end
                end
              end
            endcase
          end
        end

        // readiness of the QP
        S_GOT_QP: begin
          op_gen <= qp_reg[`DN_SQ_GEN];
          if (alloc_valid_reg) begin
            state_reg <= S_GOT_QP;
          end else if (!qp_reg[`DN_SQ_CUR_VALID] || (qp_reg[`DN_SQ_PAUSED] && !qp_reg[`DN_SQ_ERROR])) begin
            // A parked QP gives up any claim it holds on its class's cells.
            alloc_valid_reg                    <= 1'b1;
            alloc_data_reg                     <= {`DN_ALLOC_W{1'b0}};
            alloc_data_reg[`DN_ALLOC_WITHDRAW] <= 1'b1;
            alloc_data_reg[`DN_ALLOC_CLASS]    <= {1'b0, qp_reg[`DN_SQ_CLASS]};
            alloc_data_reg[`DN_ALLOC_CSLOT]    <= cslot_reg;
            op_release                         <= 1'b0;
            issue(`DN_SOP_PARK, AFTER_NONE);
          end else if (!qp_reg[`DN_SQ_CONN_VALID] && !qp_reg[`DN_SQ_ERROR]) begin
            sctx_valid_reg <= 1'b1;
            state_reg      <= S_CONN;
          end else begin
            op_wslot <= qp_reg[`DN_SQ_CUR];
            issue(`DN_SOP_LOAD_WQE, AFTER_WQE);
          end
        end

        S_CONN: begin
          if (m_sctx_ready) begin
            sctx_valid_reg <= 1'b0;
            state_reg      <= S_CONN_WAIT;
          end
        end

        S_CONN_WAIT: begin
          if (s_sctx_rsp_valid) begin
            op_conn <= {
              conn[`DN_QPC_SCQN],
              conn[`DN_QPC_TIMEOUT],
              conn[`DN_QPC_RNR_RETRY],
              conn[`DN_QPC_RETRY_CNT],
              conn[`DN_QPC_MAX_RD_ATOM],
              conn[`DN_QPC_PD],
              conn[`DN_QPC_PMTU]
            };
            if (s_sctx_rsp_data[`DN_CTXRSP_STATUS] == `DN_CTXS_OK) begin
              issue(`DN_SOP_CONN, AFTER_RELOAD);
            end else begin
              op_release <= 1'b0;
              issue(`DN_SOP_REQUEUE, AFTER_NONE);
            end
          end
        end

        // readiness of the head WQE
        S_GOT_WQE: begin
          op_wslot <= cur_wslot;
          if (qp_reg[`DN_SQ_ERROR] || info_reg[`DN_SW_FLUSHED]) begin
            kind_reg     <= KIND_FLUSH;
            cells_reg    <= 5'd0;
            op_offset    <= 32'd0;
            op_psn       <= qp_reg[`DN_SQ_PSN];
            op_done      <= 1'b1;
            op_packet    <= 1'b0;
            op_rd_inc    <= 1'b0;
            op_ack_count <= qp_reg[`DN_SQ_ACK_COUNT];
            issue(`DN_SOP_COMMIT, AFTER_COMMIT);
          end else if (first_time &&
                       ((info_reg[FLAG_BASE+`DN_WQEF_FENCE] && (qp_reg[`DN_SQ_RD_OUT] != 5'd0)) ||
                        ((is_read || is_atomic) && (qp_reg[`DN_SQ_RD_OUT] >= max_rd)))) begin
            op_release <= 1'b1;
            issue(`DN_SOP_CREDIT_PARK, AFTER_NONE);
          end else begin
            swrd_valid_reg <= 1'b1;
            state_reg      <= S_BODY;
          end
        end

        S_BODY: begin
          if (m_swrd_ready) begin
            swrd_valid_reg <= 1'b0;
            state_reg      <= S_BODY_WAIT;
          end
        end

        S_BODY_WAIT: begin
          if (s_swrd_rsp_valid) begin
            body_reg  <= s_swrd_rsp_data;
            state_reg <= S_PLAN;
          end
        end

        S_PLAN: begin
          total_reg       <= total;
          piece_count_reg <= 3'd0;
          walk_sge_reg    <= 2'd0;
          walk_off_reg    <= offset;
          row_pos_reg     <= 6'd0;
          trans_count_reg <= 4'd0;
          reads_reg       <= 6'd0;
          key_piece_reg   <= 3'd0;
          key_done_reg    <= 13'd0;
          kind_reg        <= KIND_PACKET;
          error_reg       <= 8'd0;
          if (is_read || is_atomic) begin
            pay_reg <= 13'd0;
            left_reg <= 13'd0;
            last_pkt_reg <= 1'b1;
            span_reg <= is_atomic ? 32'd1 : ((span_left == 32'd0) ? 32'd1 : span_left);
            wqe_span_reg <= is_atomic ? 32'd1 : ((span_total == 32'd0) ? 32'd1 : span_total);
            new_offset_reg <= 32'd0;
            opcode_reg     <= is_read ? `DN_OP_READ_REQ :
                              (wop == `DN_WOP_CMP_SWAP) ? `DN_OP_CMP_SWAP : `DN_OP_FETCH_ADD;
          end else begin
            pay_reg        <= pay_full[12:0];
            left_reg       <= pay_full[12:0];
            last_pkt_reg   <= last_full;
            span_reg       <= 32'd1;
            wqe_span_reg   <= (span_total == 32'd0) ? 32'd1 : span_total;
            new_offset_reg <= offset + pay_full;
            if (offset == 32'd0 && last_full) begin
              opcode_reg <= is_send ? (has_imm ? `DN_OP_SEND_ONLY_IMM : `DN_OP_SEND_ONLY) :
                                      (has_imm ? `DN_OP_WRITE_ONLY_IMM : `DN_OP_WRITE_ONLY);
            end else if (offset == 32'd0) begin
              opcode_reg <= is_send ? `DN_OP_SEND_FIRST : `DN_OP_WRITE_FIRST;
            end else if (last_full) begin
              opcode_reg <= is_send ? (has_imm ? `DN_OP_SEND_LAST_IMM : `DN_OP_SEND_LAST) :
                                      (has_imm ? `DN_OP_WRITE_LAST_IMM : `DN_OP_WRITE_LAST);
            end else begin
              opcode_reg <= is_send ? `DN_OP_SEND_MIDDLE : `DN_OP_WRITE_MIDDLE;
            end
          end
          if (!(is_send || is_write || is_read || (is_atomic && `DN_ATOMIC_EN))) begin
            kind_reg  <= KIND_ERROR;
            error_reg <= `DN_CQS_LOC_QP_OP_ERR;
          end else if (!(is_read || is_atomic) && (total != 32'd0) && (offset >= total)) begin
            kind_reg <= KIND_SKIP;
          end
          state_reg <= S_PIECE;
        end

        S_PIECE: begin
          if ((kind_reg == KIND_PACKET) && (left_reg == 13'd0) && (row_cells[6:1] > MAX_CELLS[5:0])) begin
            kind_reg  <= KIND_ERROR;
            error_reg <= `DN_CQS_LOC_LEN_ERR;
          end else if (kind_reg != KIND_PACKET || left_reg == 13'd0) begin
            cells_reg <= row_cells[5:1];
            grant_reg <= {`DN_ALLOCRSP_W{1'b0}};
            state_reg <= (kind_reg == KIND_PACKET && piece_count_reg != 3'd0) ? S_KEY : S_ALLOC;
            if (kind_reg == KIND_PACKET && row_cells[5:1] != 5'd0) begin
              if (!pt_avail[{1'b0, qp_reg[`DN_SQ_CLASS]}]) begin
                op_release <= 1'b1;
                issue(`DN_SOP_REQUEUE, AFTER_NONE);
              end else begin
                alloc_valid_reg                 <= 1'b1;
                alloc_out_reg                   <= 1'b1;
                alloc_data_reg                  <= {`DN_ALLOC_W{1'b0}};
                alloc_data_reg[`DN_ALLOC_CELLS] <= row_cells[5:1];
                alloc_data_reg[`DN_ALLOC_CLASS] <= {1'b0, qp_reg[`DN_SQ_CLASS]};
                alloc_data_reg[`DN_ALLOC_CSLOT] <= cslot_reg;
              end
            end
          end else if (walk_skip) begin
            walk_off_reg <= walk_off_reg - sge_len[walk_sge_reg];
            walk_sge_reg <= walk_sge_reg + 1'b1;
          end else if (piece_count_reg == PIECES[2:0]) begin
            kind_reg  <= KIND_ERROR;
            error_reg <= `DN_CQS_LOC_LEN_ERR;
          end else begin
            piece_va_reg[piece_count_reg[1:0]]  <= walk_va;
            piece_len_reg[piece_count_reg[1:0]] <= walk_take;
            piece_row_reg[piece_count_reg[1:0]] <= row_pos_reg;
            piece_key_reg[piece_count_reg[1:0]] <= sge_key[walk_sge_reg];
            piece_count_reg                     <= piece_count_reg + 1'b1;
            row_pos_reg                         <= row_pos_reg + walk_rows[5:0];
            left_reg                            <= left_reg - walk_take;
            walk_off_reg                        <= walk_off_reg + {19'd0, walk_take};
          end
        end

        S_KEY: begin
          skey_valid_reg              <= 1'b1;
          skey_data_reg               <= {`DN_KREQ_W{1'b0}};
          skey_data_reg[`DN_KREQ_KEY] <= piece_key_reg[key_piece_reg[1:0]];
          skey_data_reg[`DN_KREQ_VA]  <= key_va;
          skey_data_reg[`DN_KREQ_LEN] <= {19'd0, key_len};
          skey_data_reg[`DN_KREQ_PD]  <= qp_reg[`DN_SQ_PD];
          skey_data_reg[`DN_KREQ_TAG] <= {5'd0, cslot_reg};
          state_reg                   <= S_KEY_WAIT;
        end

        S_KEY_WAIT: begin
          if (m_skey_ready) begin
            skey_valid_reg <= 1'b0;
          end
          if (s_skey_rsp_valid && !skey_valid_reg) begin
            if (krsp_status == `DN_KS_RETRY) begin
              dfree_then_reg <= THEN_RELEASE;
              state_reg      <= S_SETTLE;
            end else if (krsp_status != `DN_KS_OK || trans_count_reg == TRANS[3:0]) begin
              kind_reg <= KIND_ERROR;
              error_reg      <= (krsp_status == `DN_KS_HOST_ERR) ? `DN_CQS_LOC_ACCESS_ERR : `DN_CQS_LOC_PROT_ERR;
              dfree_then_reg <= THEN_ERROR;
              state_reg <= S_SETTLE;
            end else begin
              trans_pa_reg[trans_count_reg[2:0]]  <= krsp_pa;
              trans_len_reg[trans_count_reg[2:0]] <= key_part;
              trans_row_reg[trans_count_reg[2:0]] <= key_row;
              trans_count_reg                     <= trans_count_reg + 1'b1;
              reads_reg                           <= reads_reg + key_reads;
              if (key_done_reg + key_part == piece_len_reg[key_piece_reg[1:0]]) begin
                key_done_reg  <= 13'd0;
                key_piece_reg <= key_piece_reg + 1'b1;
                state_reg     <= (key_piece_reg + 1'b1 == piece_count_reg) ? S_ALLOC : S_KEY;
              end else begin
                key_done_reg <= key_done_reg + key_part;
                state_reg    <= S_KEY;
              end
            end
          end
        end

        // cells and a table entry, all at once
        S_ALLOC: begin
          op_offset      <= new_offset_reg;
          op_psn         <= qp_reg[`DN_SQ_PSN] + span_reg[`DN_PSN_W-1:0];
          op_done        <= last_pkt_reg;
          op_rd_inc      <= (is_read || is_atomic) && first_time;
          op_ack_count   <= ackreq ? 8'd0 : qp_reg[`DN_SQ_ACK_COUNT] + 1'b1;
          op_first_write <= first_time;
          op_last_psn    <= qp_reg[`DN_SQ_PSN] + wqe_span_reg[`DN_PSN_W-1:0] - 1'b1;
          if (kind_reg != KIND_PACKET) begin
            op_offset      <= 32'd0;
            op_psn         <= qp_reg[`DN_SQ_PSN];
            op_done        <= 1'b1;
            op_packet      <= 1'b0;
            op_rd_inc      <= 1'b0;
            op_first_write <= 1'b0;
            op_set_error   <= (kind_reg == KIND_ERROR);
            op_ack_count   <= qp_reg[`DN_SQ_ACK_COUNT];
            issue(`DN_SOP_COMMIT, AFTER_COMMIT);
          end else if (cells_reg == 5'd0) begin
            if (pt_avail[{1'b0, qp_reg[`DN_SQ_CLASS]}]) begin
              op_packet <= 1'b1;
              issue(`DN_SOP_COMMIT, AFTER_COMMIT);
            end else begin
              op_release <= 1'b1;
              issue(`DN_SOP_REQUEUE, AFTER_NONE);
            end
          end else if (!alloc_out_reg) begin
            if (grant_reg[`DN_ALLOCRSP_GRANT]) begin
              op_packet <= 1'b1;
              issue(`DN_SOP_COMMIT, AFTER_COMMIT);
            end else begin
              op_release <= 1'b1;
              issue(`DN_SOP_REQUEUE, AFTER_NONE);
            end
          end
        end

        // an abandoned step waits for its cell grant and returns the cells
        S_SETTLE: begin
          if (!alloc_out_reg) begin
            if (grant_reg[`DN_ALLOCRSP_GRANT]) begin
              dfree_index_reg <= 5'd0;
              dfree_valid_reg <= 1'b1;
              state_reg       <= S_DFREE;
            end else if (dfree_then_reg == THEN_ERROR) begin
              state_reg <= S_ALLOC;
            end else begin
              op_release <= 1'b1;
              issue(`DN_SOP_REQUEUE, AFTER_NONE);
            end
          end
        end

        // the step is committed, so tell the others
        S_COMMITTED: begin
          if (kind_reg == KIND_PACKET) begin
            create_valid_reg <= 1'b1;
            credit_reg[qp_reg[`DN_SQ_CLASS]] <= credit_reg[qp_reg[`DN_SQ_CLASS]] - $signed(
                {6'd0, create_bytes}
            );
            state_reg <= S_CREATE;
          end else begin
            state_reg <= (kind_reg == KIND_SKIP) ? S_IDLE : S_WPSN;
            wpsn_valid_reg <= (kind_reg != KIND_SKIP);
          end
          wpsn_data_reg <= {`DN_WPSN_W{1'b0}};
          wpsn_data_reg[`DN_WPSN_QPN] <= qp_reg[`DN_SQ_QPN];
          wpsn_data_reg[`DN_WPSN_CSLOT] <= cslot_reg;
          wpsn_data_reg[`DN_WPSN_WSLOT] <= cur_wslot;
          wpsn_data_reg[`DN_WPSN_INDEX] <= info_reg[`DN_SW_INDEX];
          wpsn_data_reg[`DN_WPSN_FIRST_PSN] <= qp_reg[`DN_SQ_PSN];
          wpsn_data_reg[`DN_WPSN_LAST_PSN]  <= (kind_reg == KIND_PACKET) ?
                                               qp_reg[`DN_SQ_PSN] + wqe_span_reg[`DN_PSN_W-1:0] - 1'b1 :
                                               qp_reg[`DN_SQ_PSN];
          wpsn_data_reg[`DN_WPSN_OP] <= wop;
          wpsn_data_reg[`DN_WPSN_SIGNALED] <= info_reg[FLAG_BASE+`DN_WQEF_SIGNALED];
          wpsn_data_reg[`DN_WPSN_FLUSHED] <= (kind_reg == KIND_FLUSH);
          wpsn_data_reg[`DN_WPSN_ERROR] <= error_reg;
          wpsn_data_reg[`DN_WPSN_RETRY_CNT] <= qp_reg[`DN_SQ_RETRY_CNT];
          wpsn_data_reg[`DN_WPSN_RNR_RETRY] <= qp_reg[`DN_SQ_RNR_RETRY];
          wpsn_data_reg[`DN_WPSN_TIMEOUT] <= qp_reg[`DN_SQ_TIMEOUT];
          wpsn_data_reg[`DN_WPSN_SCQN] <= qp_reg[`DN_SQ_SCQN];
          wpsn_data_reg[`DN_WPSN_PMTU] <= pmtu_code;
          wpsn_data_reg[`DN_WPSN_PD] <= qp_reg[`DN_SQ_PD];
          wpsn_data_reg[`DN_WPSN_MSG_LEN] <= (kind_reg == KIND_PACKET) ? total_reg : 32'd0;
        end

        // The entry is taken when the table accepts the packet, because the
        // response engine creates entries too.
        S_CREATE: begin
          if (create_ready) begin
            create_valid_reg   <= 1'b0;
            entry_reg          <= create_entry;
            wpsn_valid_reg     <= first_time;
            read_trans_reg     <= 4'd0;
            read_pa_reg        <= trans_pa_reg[0] & ~64'd127;
            read_row_reg       <= trans_row_reg[0];
            read_rows_left_reg <= rows_of(trans_pa_reg[0][6:0], trans_len_reg[0]);
            state_reg          <= first_time ? S_WPSN : S_READ;
          end
        end

        S_WPSN: begin
          if (m_wpsn_ready) begin
            wpsn_valid_reg <= 1'b0;
            state_reg      <= (kind_reg == KIND_PACKET) ? S_READ : S_IDLE;
          end
        end

        S_READ: begin
          if (prd_valid_reg && m_prd_ready) begin
            prd_valid_reg <= 1'b0;
          end
          if (!prd_valid_reg || m_prd_ready) begin
            if (read_trans_reg == trans_count_reg) begin
              state_reg <= S_IDLE;
            end else begin
              prd_valid_reg                  <= 1'b1;
              prd_data_reg                   <= {`DN_PRDREQ_W{1'b0}};
              prd_data_reg[`DN_PRDREQ_ADDR]  <= read_pa_reg;
              prd_data_reg[`DN_PRDREQ_BEATS] <= read_beats;
              prd_data_reg[`DN_PRDREQ_CLASS] <= {1'b0, qp_reg[`DN_SQ_CLASS]};
              prd_data_reg[`DN_PRDREQ_ROW0]  <= row_of(read_row_reg);
              prd_data_reg[`DN_PRDREQ_ROW1]  <= row_of(read_row_reg + 6'd1);
              prd_data_reg[`DN_PRDREQ_ROW2]  <= row_of(read_row_reg + 6'd2);
              prd_data_reg[`DN_PRDREQ_ROW3]  <= row_of(read_row_reg + 6'd3);
              prd_data_reg[`DN_PRDREQ_USER]  <= {qp_reg[`DN_SQ_GEN], 10'd0, entry_reg};
              if ({3'd0, read_beats} == read_rows_left_reg) begin
                read_trans_reg <= read_trans_reg + 1'b1;
                read_pa_reg <= trans_pa_reg[read_next] & ~64'd127;
                read_row_reg <= trans_row_reg[read_next];
                read_rows_left_reg <= rows_of(
                    trans_pa_reg[read_next][6:0], trans_len_reg[read_next]
                );
              end else begin
                read_pa_reg        <= read_pa_reg + {54'd0, read_beats, 7'd0};
                read_row_reg       <= read_row_reg + {3'd0, read_beats};
                read_rows_left_reg <= read_rows_left_reg - {3'd0, read_beats};
              end
            end
          end
        end

        // a step that lost to a rewind returns its cells
        S_DFREE: begin
          if (m_dfree_ready) begin
            dfree_index_reg <= dfree_index_reg + 1'b1;
            if (dfree_index_reg + 1'b1 == cells_reg) begin
              dfree_valid_reg <= 1'b0;
              grant_reg       <= {`DN_ALLOCRSP_W{1'b0}};
              if (dfree_then_reg == THEN_ERROR) begin
                state_reg <= S_ALLOC;
              end else begin
                op_release <= (dfree_then_reg == THEN_RELEASE);
                issue(`DN_SOP_REQUEUE, AFTER_NONE);
              end
            end
          end
        end

        default: begin
          state_reg <= S_IDLE;
        end
      endcase
    end
  end

  // acknowledge request
  always @(*) begin
    ackreq = last_pkt_reg || is_read || is_atomic || (qp_reg[`DN_SQ_ACK_COUNT] + 1'b1 >= ack_interval);
  end

endmodule
