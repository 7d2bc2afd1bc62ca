// ----------------------------------------------------------------------------
// dn_sched_stage_cells.v
// Staging class shares, cells and commit answers
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_stage_cells #(
    parameter CONTEXTS = 16,
    parameter CTX_W    = 4
) (
    input  wire                                                 clk,
    input  wire                                                 rst,
    // Only part of this port is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                `DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                                          7:0] ring_valid,
    // Only part of this port is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                `DN_NUM_CLASS*`DN_CSLOT_W-1:0] ring_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                                          7:0] ring_wake,
    output wire                                                 ring_pop,
    output wire [                                          2:0] ring_pop_class,
    input  wire                                                 rsp_valid,
    input  wire                                                 rsp_ok,
    output wire                                                 m_alloc_valid,
    input  wire                                                 m_alloc_ready,
    output wire [                              `DN_ALLOC_W-1:0] m_alloc_data,
    input  wire                                                 s_alloc_rsp_valid,
    // Only part of this port is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                           `DN_ALLOCRSP_W-1:0] s_alloc_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                                 m_dfree_valid,
    input  wire                                                 m_dfree_ready,
    output wire [                               `DN_CELL_W-1:0] m_dfree_data,
    input  wire [                                          8:0] pt_avail,
    output wire                                                 pt_hold_valid,
    output wire [                                          2:0] pt_hold_class,
    output wire                                                 pt_return_valid,
    output wire [                                          2:0] pt_return_class,
    output wire                                                 charge_valid,
    output wire [                              `DN_CSLOT_W-1:0] charge_cslot,
    output wire [                                         12:0] charge_pay,
    output wire [                                          7:0] charge_opcode,
    input  wire                                                 sent_valid,
    input  wire [                                          2:0] sent_class,
    input  wire [                                         13:0] sent_bytes,
    input  wire [                                 CONTEXTS-1:0] alloc_mask,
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
    input  wire [                     CONTEXTS*`DN_CSLOT_W-1:0] cslot_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                                 CONTEXTS-1:0] dfree_mask,
    input  wire                                                 fin_load,
    input  wire [                                 CONTEXTS-1:0] free_mask,
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [CONTEXTS*(`DN_PKT_MAX_CELLS * `DN_CELL_W)-1:0] grant_table,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records keep every field, and each step reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                               CONTEXTS*2-1:0] kind_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                                 op_answer,
    input  wire [                                    CTX_W-1:0] op_ctx,
    input  wire                                                 op_taken,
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
    input  wire [                               CONTEXTS*4-1:0] state_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                                    CTX_W-1:0] track1_ctx,
    input  wire [                                `DN_SOP_W-1:0] track1_kind,
    input  wire                                                 track1_valid,
    input  wire [                                 CONTEXTS-1:0] wake,
    input  wire [                                 CONTEXTS-1:0] withdraw_mask,
    output wire                                                 alloc_cells,
    output wire [                                    CTX_W-1:0] alloc_index,
    output wire                                                 alloc_load,
    output wire                                                 alloc_room,
    output wire                                                 answer,
    output wire [                                    CTX_W-1:0] answer_ctx,
    output wire                                                 commit_packet,
    output wire [                                    CTX_W-1:0] dfree_ctx,
    output wire                                                 dfree_last,
    output wire                                                 dfree_load,
    output wire [                                      CTX_W:0] dfree_pick,
    output wire [                                    CTX_W-1:0] finish_ctx,
    output wire                                                 finish_valid,
    output wire [                                    CTX_W-1:0] grant_ctx,
    output wire                                                 grant_ctx_valid,
    output wire                                                 grant_ok,
    output wire [                              `DN_CSLOT_W-1:0] new_cslot,
    output wire                                                 new_ctx,
    output wire [                                    CTX_W-1:0] new_index,
    output wire [                                          2:0] pick_class,
    output wire [                                    CTX_W-1:0] withdraw_index,
    output wire                                                 withdraw_load
);

  localparam N = CONTEXTS;
  localparam FRAME_EXTRA = 64;
  localparam FRAME_MAX = 4096 + FRAME_EXTRA;
  localparam SPARE = 2;
  localparam CELLS_W = `DN_PKT_MAX_CELLS * `DN_CELL_W;
  localparam [3:0] C_PARKED = 4'd8;

  integer i;
  integer c;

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

  // context records
  // Records keep every field, and each step reads only some.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    CELLS_W-1:0] grant_at [0:N-1];
  wire [            3:0] state_at [0:N-1];
  wire [            7:0] opcode_at[0:N-1];
  wire [            4:0] cells_at [0:N-1];
  wire [            2:0] class_at [0:N-1];
  wire [`DN_CSLOT_W-1:0] cslot_at [0:N-1];
  wire [            1:0] kind_at  [0:N-1];
  wire [           12:0] pay_at   [0:N-1];
  /* verilator lint_on UNUSEDSIGNAL */

  genvar entry;

  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_record
      assign grant_at[entry] = grant_table[entry*CELLS_W+:CELLS_W];
      assign state_at[entry] = state_table[entry*4+:4];
      assign opcode_at[entry] = opcode_table[entry*8+:8];
      assign cells_at[entry] = cells_table[entry*5+:5];
      assign class_at[entry] = class_table[entry*3+:3];
      assign cslot_at[entry] = cslot_table[entry*`DN_CSLOT_W+:`DN_CSLOT_W];
      assign kind_at[entry] = kind_table[entry*2+:2];
      assign pay_at[entry] = pay_table[entry*13+:13];
    end
  endgenerate

  // ==========================================================================
  // Class selection
  // ==========================================================================
  wire refund_valid;
  wire [2:0] refund_class;
  wire [13:0] refund_bytes;
  wire return_valid;
  wire [2:0] return_class;
  wire [CTX_W:0] free_pick = pick_from(free_mask, {CTX_W{1'b0}});
  assign new_index = free_pick[CTX_W-1:0];
  assign new_cslot = ring_head[pick_class*`DN_CSLOT_W+:`DN_CSLOT_W];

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
      if (state_at[i] == C_PARKED) begin
        parked_count[class_at[i]*(CTX_W+1)+:(CTX_W+1)] =
            parked_count[class_at[i]*(CTX_W+1)+:(CTX_W+1)] + 1'b1;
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
  // Cell requests and the packet table
  // ==========================================================================
  // A context holds a packet table entry from its cell request until its
  // packet is created, so the room seen by later requests is exact.
  reg alloc_valid_reg;
  reg [`DN_ALLOC_W-1:0] alloc_data_reg;
  reg [CTX_W-1:0] alloc_rr_reg;
  wire [CTX_W:0] withdraw_pick = pick_from(withdraw_mask, {CTX_W{1'b0}});
  // A context of a QP that has just woken asks first.
  wire [CTX_W:0] alloc_wake_pick = pick_from(alloc_mask & wake, alloc_rr_reg);
  wire [CTX_W:0] alloc_pick = alloc_wake_pick[CTX_W] ? alloc_wake_pick : pick_from(
      alloc_mask, alloc_rr_reg
  );
  wire alloc_free = !alloc_valid_reg;
  assign withdraw_load = alloc_free && withdraw_pick[CTX_W];
  assign alloc_load = alloc_free && !withdraw_pick[CTX_W] && alloc_pick[CTX_W];
  assign alloc_index = alloc_pick[CTX_W-1:0];
  assign withdraw_index = withdraw_pick[CTX_W-1:0];
  assign alloc_room = pt_avail[{1'b0, class_at[alloc_index]}];
  assign alloc_cells = (cells_at[alloc_index] != 5'd0);
  assign grant_ok = s_alloc_rsp_data[`DN_ALLOCRSP_GRANT];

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
        alloc_data_reg[`DN_ALLOC_CLASS]    <= {1'b0, class_at[withdraw_index]};
        alloc_data_reg[`DN_ALLOC_CSLOT]    <= cslot_at[withdraw_index];
      end else if (alloc_load) begin
        alloc_rr_reg <= alloc_index + 1'b1;
        if (alloc_room && alloc_cells) begin
          alloc_valid_reg                 <= 1'b1;
          alloc_data_reg                  <= {`DN_ALLOC_W{1'b0}};
          alloc_data_reg[`DN_ALLOC_CELLS] <= cells_at[alloc_index];
          alloc_data_reg[`DN_ALLOC_CLASS] <= {1'b0, class_at[alloc_index]};
          alloc_data_reg[`DN_ALLOC_CSLOT] <= cslot_at[alloc_index];
        end
      end
    end
  end

  assign m_alloc_valid = alloc_valid_reg;
  assign m_alloc_data  = alloc_data_reg;
  assign pt_hold_valid = alloc_load && alloc_room;
  assign pt_hold_class = class_at[alloc_index];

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
  reg             dfree_busy_reg;
  reg [CTX_W-1:0] dfree_ctx_reg;
  reg [      4:0] dfree_index_reg;
  assign dfree_pick = pick_from(dfree_mask, {CTX_W{1'b0}});
  assign dfree_load = !dfree_busy_reg && dfree_pick[CTX_W];
  assign dfree_last = dfree_busy_reg && m_dfree_ready &&
                                (dfree_index_reg + 1'b1 == cells_at[dfree_ctx_reg]);
  wire [`DN_CELL_W-1:0] dfree_cell[0:31];

  genvar gc;

  // Cells are padded to every value of the index.
  generate
    for (gc = 0; gc < 32; gc = gc + 1) begin : g_cell
      if (gc < `DN_PKT_MAX_CELLS) begin : g_real
        assign dfree_cell[gc] = grant_at[dfree_ctx_reg][gc*`DN_CELL_W+:`DN_CELL_W];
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

  assign m_dfree_valid = dfree_busy_reg;
  assign pt_return_valid = dfree_last;
  assign pt_return_class = class_at[dfree_ctx_reg];
  assign m_dfree_data = dfree_cell[dfree_index_reg];

  // ==========================================================================
  // Commit answers
  // ==========================================================================
  assign answer = rsp_valid && track1_valid;
  wire commit_answer = answer && (track1_kind == `DN_SOP_COMMIT);
  assign answer_ctx = track1_ctx;
  assign commit_packet = (kind_at[answer_ctx] == `DN_SKIND_PACKET);

  dn_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(N)
  ) u_finish_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(commit_answer && rsp_ok && (kind_at[answer_ctx] != `DN_SKIND_SKIP)),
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
  assign refund_class = class_at[answer_ctx];
  assign refund_bytes = commit_packet ? FRAME_MAX[13:0] - {1'b0, pay_at[answer_ctx]} - FRAME_EXTRA[13:0] :
                        FRAME_MAX[13:0];
  assign return_valid = op_taken && !op_answer;
  assign return_class = class_at[op_ctx];

  assign charge_valid = commit_answer && rsp_ok && commit_packet;
  assign charge_cslot = cslot_at[answer_ctx];
  assign charge_pay = pay_at[answer_ctx];
  assign charge_opcode = opcode_at[answer_ctx];

  assign dfree_ctx = dfree_ctx_reg;

endmodule
