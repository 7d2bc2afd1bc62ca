// ----------------------------------------------------------------------------
// dn_sched_plan.v
// Packet plan from a WQE body, pipelined
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_plan #(
    parameter CTX_W = 4
) (
    input wire clk,
    input wire rst,

    // body and send state of one context
    input wire             in_valid,
    input wire [CTX_W-1:0] in_ctx,
    // Only the OP, the SGE count and the SGE list are read from the body.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DN_WQE_W-1:0] in_body,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [         31:0] in_offset,
    input wire [          2:0] in_pmtu,

    // plan, a fixed number of cycles later
    output reg                           out_valid,
    output reg  [               CTX_W-1:0] out_ctx,
    output reg  [                    1:0] out_kind,
    output reg  [                    7:0] out_error,
    output reg  [                   31:0] out_total,
    output reg  [                   12:0] out_pay,
    output reg                            out_last,
    output reg  [          `DN_PSN_W-1:0] out_span,
    output reg  [          `DN_PSN_W-1:0] out_wqe_span,
    output reg  [                   31:0] out_new_offset,
    output reg  [                    7:0] out_opcode,
    output reg  [                    2:0] out_pieces,
    output reg  [`DN_SPIECE_W*4-1:0]      out_piece,
    output reg  [                    4:0] out_cells,

    // SGEs to check whole before the WQE's first packet
    output reg  [                    3:0] out_check,
    output reg                            out_check_write,
    output reg  [ `DN_WQE_SGE_W*4-1:0]    out_check_sge
);

  localparam PIECES = 4;
  localparam MAX_CELLS = `DN_PKT_MAX_CELLS;

  integer s;

  // ==========================================================================
  // Stage 1, inputs
  // ==========================================================================
  reg                 s1_valid_reg;
  reg [    CTX_W-1:0] s1_ctx_reg;
  reg [         31:0] s1_offset_reg;
  reg [          2:0] s1_pmtu_reg;
  reg [`DN_WOP_W-1:0] s1_op_reg;
  reg                 s1_many_reg;
  reg [         63:0] s1_addr_reg  [0:PIECES-1];
  reg [         31:0] s1_len_reg   [0:PIECES-1];
  reg [         31:0] s1_key_reg   [0:PIECES-1];

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
    end
  end

  // SGEs past the count take part with length zero.
  always @(posedge clk) begin
    s1_ctx_reg    <= in_ctx;
    s1_offset_reg <= in_offset;
    s1_pmtu_reg   <= in_pmtu;
    s1_op_reg     <= in_body[`DN_WQE_OP];
    s1_many_reg   <= (in_body[`DN_WQE_NUM_SGE] > 8'd4);
    for (s = 0; s < PIECES; s = s + 1) begin
      s1_addr_reg[s] <= in_body[`DN_WQE_SGE_BASE+s*`DN_WQE_SGE_W+:64];
      s1_len_reg[s]  <= (s < in_body[`DN_WQE_NUM_SGE]) ?
                        in_body[`DN_WQE_SGE_BASE+s*`DN_WQE_SGE_W+64+:32] : 32'd0;
      s1_key_reg[s]  <= in_body[`DN_WQE_SGE_BASE+s*`DN_WQE_SGE_W+96+:32];
    end
  end

  // OP decode over all eight bits
  wire s1_send  = (s1_op_reg == `DN_WOP_SEND) || (s1_op_reg == `DN_WOP_SEND_IMM);
  wire s1_write = (s1_op_reg == `DN_WOP_WRITE) || (s1_op_reg == `DN_WOP_WRITE_IMM);
  wire s1_read  = (s1_op_reg == `DN_WOP_READ);
  wire s1_atom  = (s1_op_reg == `DN_WOP_CMP_SWAP) || (s1_op_reg == `DN_WOP_FETCH_ADD);

  // ==========================================================================
  // Stage 2, SGE starts and message length
  // ==========================================================================
  reg                 s2_valid_reg;
  reg [    CTX_W-1:0] s2_ctx_reg;
  reg [         31:0] s2_offset_reg;
  reg [          3:0] s2_shift_reg;
  reg [`DN_WOP_W-1:0] s2_op_reg;
  reg                 s2_fetch_reg;
  reg                 s2_bad_op_reg;
  reg [         31:0] s2_start_reg [0:PIECES];
  reg [         63:0] s2_addr_reg  [0:PIECES-1];
  reg [         31:0] s2_len_reg   [0:PIECES-1];
  reg [         31:0] s2_key_reg   [0:PIECES-1];

  wire [31:0] sum01 = s1_len_reg[0] + s1_len_reg[1];

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_ctx_reg      <= s1_ctx_reg;
    s2_offset_reg   <= s1_offset_reg;
    s2_shift_reg    <= {1'b0, s1_pmtu_reg} + 4'd7;
    s2_op_reg       <= s1_op_reg;
    s2_fetch_reg    <= s1_read || s1_atom;
    s2_bad_op_reg   <= s1_many_reg || !(s1_send || s1_write || s1_read || (s1_atom && `DN_ATOMIC_EN));
    s2_start_reg[0] <= 32'd0;
    s2_start_reg[1] <= s1_len_reg[0];
    s2_start_reg[2] <= sum01;
    s2_start_reg[3] <= sum01 + s1_len_reg[2];
    s2_start_reg[4] <= sum01 + s1_len_reg[2] + s1_len_reg[3];
    for (s = 0; s < PIECES; s = s + 1) begin
      s2_addr_reg[s] <= s1_addr_reg[s];
      s2_len_reg[s]  <= s1_len_reg[s];
      s2_key_reg[s]  <= s1_key_reg[s];
    end
  end

  wire [31:0] s2_total = s2_start_reg[4];

  // ==========================================================================
  // Stage 3, this packet's window
  // ==========================================================================
  reg                 s3_valid_reg;
  reg [    CTX_W-1:0] s3_ctx_reg;
  reg [         31:0] s3_offset_reg;
  reg [          3:0] s3_shift_reg;
  reg [`DN_WOP_W-1:0] s3_op_reg;
  reg                 s3_fetch_reg;
  reg                 s3_bad_op_reg;
  reg                 s3_skip_reg;
  reg                 s3_whole_reg;
  reg [         31:0] s3_remaining_reg;
  reg [         31:0] s3_end_reg;
  reg [         12:0] s3_pay_reg;
  reg                 s3_last_reg;
  reg [         31:0] s3_span_total_reg;
  reg [         31:0] s3_start_reg [0:PIECES];
  reg [         63:0] s3_addr_reg  [0:PIECES-1];
  reg [         31:0] s3_len_reg   [0:PIECES-1];
  reg [         31:0] s3_key_reg   [0:PIECES-1];

  wire [31:0] s2_mtu = 32'd1 << s2_shift_reg;
  wire [31:0] s2_remaining = s2_total - s2_offset_reg;
  wire s2_fits = (s2_remaining <= s2_mtu);
  // Spans are PSN counts, so only their low bits are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] s2_span_total = (s2_total + s2_mtu - 1'b1) >> s2_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_ctx_reg        <= s2_ctx_reg;
    s3_offset_reg     <= s2_offset_reg;
    s3_shift_reg      <= s2_shift_reg;
    s3_op_reg         <= s2_op_reg;
    s3_fetch_reg      <= s2_fetch_reg;
    s3_bad_op_reg     <= s2_bad_op_reg;
    s3_skip_reg       <= !s2_fetch_reg && (s2_total != 32'd0) && (s2_offset_reg >= s2_total);
    s3_whole_reg      <= s2_fetch_reg || ((s2_offset_reg == 32'd0) && !s2_fits);
    s3_remaining_reg  <= s2_remaining;
    s3_end_reg        <= s2_fits ? s2_total : s2_offset_reg + s2_mtu;
    s3_pay_reg        <= s2_fetch_reg ? 13'd0 : s2_fits ? s2_remaining[12:0] : s2_mtu[12:0];
    s3_last_reg       <= s2_fetch_reg || s2_fits;
    s3_span_total_reg <= s2_span_total;
    for (s = 0; s <= PIECES; s = s + 1) begin
      s3_start_reg[s] <= s2_start_reg[s];
    end
    for (s = 0; s < PIECES; s = s + 1) begin
      s3_addr_reg[s] <= s2_addr_reg[s];
      s3_len_reg[s]  <= s2_len_reg[s];
      s3_key_reg[s]  <= s2_key_reg[s];
    end
  end

  // ==========================================================================
  // Stage 4, overlap of the window with each SGE
  // ==========================================================================
  reg                 s4_valid_reg;
  reg [    CTX_W-1:0] s4_ctx_reg;
  reg [         31:0] s4_offset_reg;
  reg [`DN_WOP_W-1:0] s4_op_reg;
  reg                 s4_fetch_reg;
  reg                 s4_bad_op_reg;
  reg                 s4_skip_reg;
  reg                 s4_whole_reg;
  reg [         12:0] s4_pay_reg;
  reg                 s4_last_reg;
  reg [         31:0] s4_total_reg;
  reg [         31:0] s4_span_left_reg;
  reg [         31:0] s4_span_total_reg;
  reg [   PIECES-1:0] s4_use_reg;
  reg [         31:0] s4_from_reg  [0:PIECES-1];
  reg [         31:0] s4_to_reg    [0:PIECES-1];
  reg [         31:0] s4_base_reg  [0:PIECES-1];
  reg [         63:0] s4_addr_reg  [0:PIECES-1];
  reg [         31:0] s4_len_reg   [0:PIECES-1];
  reg [         31:0] s4_key_reg   [0:PIECES-1];
  reg [         31:0] from_pos     [0:PIECES-1];
  reg [         31:0] to_pos       [0:PIECES-1];

  // Spans are PSN counts, so only their low bits are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] s3_span_left = (s3_remaining_reg + (32'd1 << s3_shift_reg) - 1'b1) >> s3_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    for (s = 0; s < PIECES; s = s + 1) begin
      from_pos[s] = (s3_offset_reg > s3_start_reg[s]) ? s3_offset_reg : s3_start_reg[s];
      to_pos[s]   = (s3_end_reg < s3_start_reg[s+1]) ? s3_end_reg : s3_start_reg[s+1];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    s4_ctx_reg        <= s3_ctx_reg;
    s4_offset_reg     <= s3_offset_reg;
    s4_op_reg         <= s3_op_reg;
    s4_fetch_reg      <= s3_fetch_reg;
    s4_bad_op_reg     <= s3_bad_op_reg;
    s4_skip_reg       <= s3_skip_reg;
    s4_whole_reg      <= s3_whole_reg;
    s4_pay_reg        <= s3_pay_reg;
    s4_last_reg       <= s3_last_reg;
    s4_total_reg      <= s3_start_reg[PIECES];
    s4_span_left_reg  <= s3_span_left;
    s4_span_total_reg <= s3_span_total_reg;
    for (s = 0; s < PIECES; s = s + 1) begin
      s4_use_reg[s]    <= !s3_fetch_reg && (to_pos[s] > from_pos[s]);
      s4_from_reg[s]   <= from_pos[s];
      s4_to_reg[s]     <= to_pos[s];
      s4_base_reg[s]   <= s3_start_reg[s];
      s4_addr_reg[s]   <= s3_addr_reg[s];
      s4_len_reg[s]    <= s3_len_reg[s];
      s4_key_reg[s]    <= s3_key_reg[s];
    end
  end

  // ==========================================================================
  // Stage 5, piece lengths and offsets into their SGEs
  // ==========================================================================
  reg                 s5_valid_reg;
  reg [    CTX_W-1:0] s5_ctx_reg;
  reg [         31:0] s5_offset_reg;
  reg [`DN_WOP_W-1:0] s5_op_reg;
  reg                 s5_fetch_reg;
  reg                 s5_bad_op_reg;
  reg                 s5_skip_reg;
  reg                 s5_whole_reg;
  reg [         12:0] s5_pay_reg;
  reg                 s5_last_reg;
  reg [         31:0] s5_total_reg;
  reg [         31:0] s5_span_left_reg;
  reg [         31:0] s5_span_total_reg;
  reg [   PIECES-1:0] s5_use_reg;
  reg [         12:0] s5_take_reg  [0:PIECES-1];
  reg [         31:0] s5_into_reg  [0:PIECES-1];
  reg [         63:0] s5_addr_reg  [0:PIECES-1];
  reg [         31:0] s5_len_reg   [0:PIECES-1];
  reg [         31:0] s5_key_reg   [0:PIECES-1];
  // A piece is never longer than the path MTU.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [      31:0] take_full    [0:PIECES-1];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    for (s = 0; s < PIECES; s = s + 1) begin
      take_full[s] = s4_to_reg[s] - s4_from_reg[s];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    s5_ctx_reg        <= s4_ctx_reg;
    s5_offset_reg     <= s4_offset_reg;
    s5_op_reg         <= s4_op_reg;
    s5_fetch_reg      <= s4_fetch_reg;
    s5_bad_op_reg     <= s4_bad_op_reg;
    s5_skip_reg       <= s4_skip_reg;
    s5_whole_reg      <= s4_whole_reg;
    s5_pay_reg        <= s4_pay_reg;
    s5_last_reg       <= s4_last_reg;
    s5_total_reg      <= s4_total_reg;
    s5_span_left_reg  <= s4_span_left_reg;
    s5_span_total_reg <= s4_span_total_reg;
    s5_use_reg        <= s4_use_reg;
    for (s = 0; s < PIECES; s = s + 1) begin
      s5_take_reg[s] <= take_full[s][12:0];
      s5_into_reg[s] <= s4_from_reg[s] - s4_base_reg[s];
      s5_addr_reg[s] <= s4_addr_reg[s];
      s5_len_reg[s]  <= s4_len_reg[s];
      s5_key_reg[s]  <= s4_key_reg[s];
    end
  end

  // ==========================================================================
  // Stage 6, pieces, rows and cells
  // ==========================================================================
  reg [63:0] piece_va;
  reg [ 6:0] piece_lead;
  // Only the row count is taken from the piece's end.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [13:0] piece_end;
  reg [ 6:0] row_cells;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [               5:0] row_pos;
  reg [               2:0] count;
  reg [`DN_SPIECE_W*4-1:0] pieces;
  reg [  `DN_SPIECE_W-1:0] piece;
  reg [               7:0] opcode;
  wire                      s5_send = (s5_op_reg == `DN_WOP_SEND) || (s5_op_reg == `DN_WOP_SEND_IMM);
  wire                      s5_imm = (s5_op_reg == `DN_WOP_SEND_IMM) || (s5_op_reg == `DN_WOP_WRITE_IMM);
  wire                      s5_first = (s5_offset_reg == 32'd0);

  // Pieces are the SGEs that overlap the window, packed in SGE order, each
  // starting on the row after the previous piece's last row.
  //
  // Every other packet with an odd number of rows starts on the second row of
  // its first cell, which costs no cell. Even and odd rows are separate
  // payload buffer banks, so runs of one-row packets would otherwise write
  // and read one bank only and overflow its write skid.
  reg [5:0] row_sum;
  reg [6:0] sum_lead;
  // Only the row count is taken from the piece's end.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [13:0] sum_end;
  /* verilator lint_on UNUSEDSIGNAL */
  reg       odd_start_reg;

  always @(*) begin
    row_sum = 6'd0;
    for (s = 0; s < PIECES; s = s + 1) begin
      sum_lead = s5_addr_reg[s][6:0] + s5_into_reg[s][6:0];
      sum_end  = {7'd0, sum_lead} + {1'b0, s5_take_reg[s]} + 14'd127;
      if (s5_use_reg[s]) begin
        row_sum = row_sum + sum_end[12:7];
      end
    end
  end

  wire odd_start = odd_start_reg && row_sum[0];

  always @(posedge clk) begin
    if (rst) begin
      odd_start_reg <= 1'b0;
    end else if (s5_valid_reg && row_sum[0]) begin
      odd_start_reg <= !odd_start_reg;
    end
  end

  always @(*) begin
    row_pos = {5'd0, odd_start};
    count   = 3'd0;
    pieces  = {(`DN_SPIECE_W * 4) {1'b0}};
    for (s = 0; s < PIECES; s = s + 1) begin
      piece_va   = s5_addr_reg[s] + {32'd0, s5_into_reg[s]};
      piece_lead = s5_addr_reg[s][6:0] + s5_into_reg[s][6:0];
      piece_end  = {7'd0, piece_lead} + {1'b0, s5_take_reg[s]} + 14'd127;
      piece                    = {`DN_SPIECE_W{1'b0}};
      piece[`DN_SPIECE_VA]     = piece_va;
      piece[`DN_SPIECE_LEN]    = s5_take_reg[s];
      piece[`DN_SPIECE_ROW]    = row_pos;
      piece[`DN_SPIECE_KEY]    = s5_key_reg[s];
      if (s5_use_reg[s]) begin
        pieces[count[1:0]*`DN_SPIECE_W+:`DN_SPIECE_W] = piece;
        count   = count + 1'b1;
        row_pos = row_pos + piece_end[12:7];
      end
    end
    row_cells = {1'b0, row_pos} + 7'd1;
  end

  always @(*) begin
    if (s5_op_reg == `DN_WOP_READ) begin
      opcode = `DN_OP_READ_REQ;
    end else if (s5_op_reg == `DN_WOP_CMP_SWAP) begin
      opcode = `DN_OP_CMP_SWAP;
    end else if (s5_op_reg == `DN_WOP_FETCH_ADD) begin
      opcode = `DN_OP_FETCH_ADD;
    end else if (s5_first && s5_last_reg) begin
      opcode = s5_send ? (s5_imm ? `DN_OP_SEND_ONLY_IMM : `DN_OP_SEND_ONLY) :
                         (s5_imm ? `DN_OP_WRITE_ONLY_IMM : `DN_OP_WRITE_ONLY);
    end else if (s5_first) begin
      opcode = s5_send ? `DN_OP_SEND_FIRST : `DN_OP_WRITE_FIRST;
    end else if (s5_last_reg) begin
      opcode = s5_send ? (s5_imm ? `DN_OP_SEND_LAST_IMM : `DN_OP_SEND_LAST) :
                         (s5_imm ? `DN_OP_WRITE_LAST_IMM : `DN_OP_WRITE_LAST);
    end else begin
      opcode = s5_send ? `DN_OP_SEND_MIDDLE : `DN_OP_WRITE_MIDDLE;
    end
  end

  wire s5_atom = (s5_op_reg == `DN_WOP_CMP_SWAP) || (s5_op_reg == `DN_WOP_FETCH_ADD);

  // Whole SGE checks are needed where the packet's own pieces do not cover
  // the WQE: the first packet of a longer message, and the local buffer of
  // a READ or atomic, which needs local write. SGEs of length 0 are left out.
  reg [PIECES-1:0] check;

  always @(*) begin
    for (s = 0; s < PIECES; s = s + 1) begin
      check[s] = s5_whole_reg && (s5_len_reg[s] != 32'd0);
    end
  end
  wire [`DN_PSN_W-1:0] s5_span_left = (s5_span_left_reg == 32'd0) ? 24'd1 : s5_span_left_reg[`DN_PSN_W-1:0];
  wire [`DN_PSN_W-1:0] s5_span_total = (s5_span_total_reg == 32'd0) ? 24'd1 : s5_span_total_reg[`DN_PSN_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s5_valid_reg;
    end
  end

  always @(posedge clk) begin
    out_ctx        <= s5_ctx_reg;
    out_total      <= s5_total_reg;
    out_pay        <= s5_pay_reg;
    out_last       <= s5_last_reg;
    out_opcode     <= opcode;
    out_pieces     <= count;
    out_piece      <= pieces;
    out_cells      <= row_cells[5:1];
    out_span       <= s5_fetch_reg ? (s5_atom ? 24'd1 : s5_span_left) : 24'd1;
    out_wqe_span   <= s5_atom ? 24'd1 : s5_span_total;
    out_new_offset <= s5_fetch_reg ? 32'd0 : s5_offset_reg + {19'd0, s5_pay_reg};
    out_kind       <= `DN_SKIND_PACKET;
    out_error      <= 8'd0;
    out_check      <= check;
    if (s5_bad_op_reg) begin
      out_kind  <= `DN_SKIND_ERROR;
      out_error <= `DN_CQS_LOC_QP_OP_ERR;
      out_check <= 4'd0;
    end else if (s5_skip_reg) begin
      out_kind  <= `DN_SKIND_SKIP;
      out_check <= 4'd0;
    end else if (row_cells[6:1] > MAX_CELLS[5:0]) begin
      out_kind  <= `DN_SKIND_ERROR;
      out_error <= `DN_CQS_LOC_LEN_ERR;
      out_check <= 4'd0;
    end
    out_check_write <= s5_fetch_reg;
    for (s = 0; s < PIECES; s = s + 1) begin
      out_check_sge[s*`DN_WQE_SGE_W+:`DN_WQE_SGE_W] <= {s5_key_reg[s], s5_len_reg[s], s5_addr_reg[s]};
    end
  end

endmodule
