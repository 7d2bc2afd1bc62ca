// ----------------------------------------------------------------------------
// dn_db_sq.v
// Send queue producer indices and active-QP bitmap
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_db_sq (
    input  wire                    clk,
    input  wire                    rst,
    output wire                    init_done,
    input  wire                    s_sq_valid,
    output wire                    s_sq_ready,
    input  wire [   `DN_QPN_W-1:0] s_sq_qpn,
    input  wire [   `DN_IDX_W-1:0] s_sq_pi,
    input  wire                    s_create_valid,
    output wire                    s_create_ready,
    input  wire [   `DN_QPN_W-1:0] s_create_qpn,
    output wire                    create_idle,
    input  wire                    s_mode_valid,
    output wire                    s_mode_ready,
    input  wire [   `DN_QPN_W-1:0] s_mode_qpn,
    input  wire                    s_mode_fetch,
    output wire                    m_act_valid,
    input  wire                    m_act_ready,
    output wire [   `DN_ACT_W-1:0] m_act_data,
    input  wire                    s_actreq_valid,
    output wire                    s_actreq_ready,
    input  wire [`DN_ACTREQ_W-1:0] s_actreq_data
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // Sixteen QPs share a RAM row, so the clear after reset walks 1,024
  // rows and every update is a read-modify-write of its row. A QP's lane
  // holds its producer index and, above it, its fetch bit.
  localparam QPN_W = `DN_QPN_W;
  localparam IDX_W = `DN_IDX_W;
  localparam LANE_BITS = IDX_W + 1;
  localparam FETCH_BIT = IDX_W;
  localparam LANE_W = 4;
  localparam LANES = 1 << LANE_W;
  localparam ROW_W = QPN_W - LANE_W;
  localparam ROWS = 1 << ROW_W;
  localparam [ROW_W-1:0] LAST_ROW = ROWS - 1;
  localparam ROW_BITS = LANES * LANE_BITS;
  localparam SET_DEPTH = 4;
  localparam SET_CW = 3;
  localparam [SET_CW-1:0] SET_ROOM = SET_DEPTH;

  // ==========================================================================
  // Clear after reset
  // ==========================================================================
  reg              walk_done_reg;
  reg  [ROW_W-1:0] walk_row_reg;
  wire             bitmap_init_done;
  wire             ready_all;

  always @(posedge clk) begin
    if (rst) begin
      walk_done_reg <= 1'b0;
      walk_row_reg  <= {ROW_W{1'b0}};
    end else if (!walk_done_reg) begin
      walk_row_reg <= walk_row_reg + 1'b1;
      if (walk_row_reg == LAST_ROW) begin
        walk_done_reg <= 1'b1;
      end
    end
  end

  assign ready_all = walk_done_reg & bitmap_init_done & ~rst;
  assign init_done = walk_done_reg & bitmap_init_done;

  // ==========================================================================
  // Row writes and their bypass
  // ==========================================================================
  // Both RAM copies take the same row write from the doorbell pipeline's
  // last stage. A read sees writes up to two cycles old, so the last stage
  // and the write before it are forwarded to every reader.
  reg                 s2_valid_reg;
  reg                 s2_set_reg;
  reg  [   QPN_W-1:0] s2_qpn_reg;
  reg  [   IDX_W-1:0] s2_pi_reg;
  reg  [ROW_BITS-1:0] s2_row_data_reg;
  reg                 last_valid_reg;
  reg  [   ROW_W-1:0] last_row_reg;
  reg  [ROW_BITS-1:0] last_data_reg;
  wire                ram_wr_en;
  wire [   ROW_W-1:0] ram_wr_row;
  wire [ROW_BITS-1:0] ram_wr_data;

  assign ram_wr_en   = ~walk_done_reg | s2_valid_reg;
  assign ram_wr_row  = walk_done_reg ? s2_qpn_reg[QPN_W-1:LANE_W] : walk_row_reg;
  assign ram_wr_data = walk_done_reg ? s2_row_data_reg : {ROW_BITS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      last_valid_reg <= 1'b0;
    end else begin
      last_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    last_row_reg  <= s2_qpn_reg[QPN_W-1:LANE_W];
    last_data_reg <= s2_row_data_reg;
  end

  function [ROW_BITS-1:0] newest_row;
    input [ROW_W-1:0] row;
    input [ROW_BITS-1:0] ram_row;
    input s2_valid;
    input [ROW_W-1:0] s2_row;
    input [ROW_BITS-1:0] s2_data;
    input last_valid;
    input [ROW_W-1:0] last_row;
    input [ROW_BITS-1:0] last_data;
    begin
      if (s2_valid && s2_row == row) begin
        newest_row = s2_data;
      end else if (last_valid && last_row == row) begin
        newest_row = last_data;
      end else begin
        newest_row = ram_row;
      end
    end
  endfunction

  // ==========================================================================
  // Doorbell pipeline
  // ==========================================================================
  wire                set_room;
  wire [  SET_CW-1:0] set_count;
  wire                create_take;
  wire                mode_take;
  wire                sq_take;
  reg                 clear_pending_reg;
  reg  [   QPN_W-1:0] clear_qpn_reg;
  reg                 s1_valid_reg;
  reg                 s1_create_reg;
  reg                 s1_mode_reg;
  reg                 s1_fetch_reg;
  reg  [   QPN_W-1:0] s1_qpn_reg;
  reg  [   IDX_W-1:0] s1_pi_reg;
  wire [ROW_BITS-1:0] s1_ram_row;
  wire [ROW_BITS-1:0] s1_row;
  wire [   IDX_W-1:0] s1_old_pi;
  wire                s1_old_fetch;
  reg  [   IDX_W-1:0] s1_new_pi;
  reg                 s1_new_fetch;
  reg  [ROW_BITS-1:0] s1_new_row;

  // Room in the set queue for every doorbell already in the pipeline
  assign set_room = ({1'b0, set_count} + {{SET_CW{1'b0}}, s1_valid_reg} +
      {{SET_CW{1'b0}}, s2_valid_reg}) < {1'b0, SET_ROOM};

  assign create_take = s_create_valid & ready_all & ~clear_pending_reg;
  assign s_create_ready = create_take;
  assign mode_take = s_mode_valid & ready_all & ~s_create_valid & set_room;
  assign s_mode_ready = mode_take;
  assign sq_take = s_sq_valid & ready_all & ~s_create_valid & ~s_mode_valid & set_room;
  assign s_sq_ready = sq_take;
  assign create_idle = ~clear_pending_reg & ~s1_valid_reg & ~s2_valid_reg;

  dn_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(ROW_BITS)
  ) u_pi_for_doorbell (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_row),
      .wr_data(ram_wr_data),
      .rd_en  (sq_take | create_take | mode_take),
      .rd_addr(create_take ? s_create_qpn[QPN_W-1:LANE_W] :
               mode_take ? s_mode_qpn[QPN_W-1:LANE_W] : s_sq_qpn[QPN_W-1:LANE_W]),
      .rd_data(s1_ram_row)
  );

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= sq_take | create_take | mode_take;
    end
  end

  always @(posedge clk) begin
    s1_create_reg <= create_take;
    s1_mode_reg   <= mode_take;
    s1_fetch_reg  <= s_mode_fetch;
    s1_qpn_reg    <= create_take ? s_create_qpn : mode_take ? s_mode_qpn : s_sq_qpn;
    s1_pi_reg     <= create_take ? {IDX_W{1'b0}} : s_sq_pi;
  end

  assign s1_row = newest_row(
      s1_qpn_reg[QPN_W-1:LANE_W],
      s1_ram_row,
      s2_valid_reg,
      s2_qpn_reg[QPN_W-1:LANE_W],
      s2_row_data_reg,
      last_valid_reg,
      last_row_reg,
      last_data_reg
  );
  assign s1_old_pi    = s1_row[s1_qpn_reg[LANE_W-1:0]*LANE_BITS+:IDX_W];
  assign s1_old_fetch = s1_row[s1_qpn_reg[LANE_W-1:0]*LANE_BITS+FETCH_BIT];

  // lane update
  always @* begin
    if (s1_mode_reg) begin
      s1_new_pi    = s1_old_pi;
      s1_new_fetch = s1_fetch_reg;
    end else begin
      s1_new_pi    = s1_pi_reg;
      s1_new_fetch = s1_old_fetch & ~s1_create_reg;
    end
    s1_new_row = s1_row;
    s1_new_row[s1_qpn_reg[LANE_W-1:0]*LANE_BITS+:LANE_BITS] = {s1_new_fetch, s1_new_pi};
  end

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  // A doorbell that repeats the index leaves the active bit alone. Entering
  // RTS or ERROR always sets it, and a visit with nothing to fetch clears it
  // again.
  always @(posedge clk) begin
    s2_set_reg <= s1_valid_reg & ~s1_create_reg &
                  (s1_mode_reg ? s1_fetch_reg : (s1_pi_reg != s1_old_pi));
    s2_qpn_reg      <= s1_qpn_reg;
    s2_pi_reg       <= s1_new_pi;
    s2_row_data_reg <= s1_new_row;
  end

  // ==========================================================================
  // Active bit sets from doorbells
  // ==========================================================================
  // A doorbell's set may wait here behind actreq sets. Being late is safe:
  // its index is already written, so a compare-and-clear that follows it
  // fails, and a set arriving after a clear only causes one more visit.
  wire             set_queue_valid;
  wire [QPN_W-1:0] set_queue_qpn;
  wire             set_queue_pop;

  dn_fifo #(
      .WIDTH(QPN_W),
      .DEPTH(SET_DEPTH)
  ) u_set_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s2_valid_reg & s2_set_reg),
      // room is checked before each push
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (s2_qpn_reg),
      .m_valid(set_queue_valid),
      .m_ready(set_queue_pop),
      .m_data (set_queue_qpn),
      .count  (set_count)
  );

  // ==========================================================================
  // Read port of the second copy: actreq and act fill
  // ==========================================================================
  wire                fill_want;
  wire                fill_take;
  wire                actreq_take;
  reg                 turn_fill_reg;
  wire                bitmap_valid;
  wire [   QPN_W-1:0] bitmap_index;
  wire [   QPN_W-1:0] actreq_qpn;
  wire [   ROW_W-1:0] second_rd_row;
  wire [ROW_BITS-1:0] second_ram_row;
  reg  [         1:0] out_count_reg;
  reg                 f1_valid_reg;
  wire                out_pop;
  wire [         2:0] out_held;
  wire                room_if_pop;
  wire                room_if_kept;
  wire                out_room;

  // Room is worked out from flops for both outcomes of the pop, so the late
  // act ready only picks one of the two.
  assign out_pop        = m_act_valid & m_act_ready;
  assign out_held       = {1'b0, out_count_reg} + {2'b00, f1_valid_reg};
  assign room_if_pop    = out_held < 3'd3;
  assign room_if_kept   = out_held < 3'd2;
  assign out_room       = out_pop ? room_if_pop : room_if_kept;

  assign fill_want      = bitmap_valid & out_room & ready_all;
  assign s_actreq_ready = ready_all & ~(fill_want & turn_fill_reg);
  assign actreq_take    = s_actreq_valid & s_actreq_ready;
  assign fill_take      = fill_want & ~actreq_take;
  assign actreq_qpn     = s_actreq_data[`DN_ACTREQ_QPN];
  assign second_rd_row  = actreq_take ? actreq_qpn[QPN_W-1:LANE_W] : bitmap_index[QPN_W-1:LANE_W];

  // Whoever lost a contested cycle goes first in the next
  always @(posedge clk) begin
    if (rst) begin
      turn_fill_reg <= 1'b0;
    end else if (fill_want && s_actreq_valid) begin
      turn_fill_reg <= ~turn_fill_reg;
    end
  end

  dn_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(ROW_BITS)
  ) u_pi_for_actreq (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_row),
      .wr_data(ram_wr_data),
      .rd_en  (actreq_take | fill_take),
      .rd_addr(second_rd_row),
      .rd_data(second_ram_row)
  );

  wire [ROW_BITS-1:0] second_row;
  reg  [   QPN_W-1:0] second_qpn_reg;

  always @(posedge clk) begin
    second_qpn_reg <= actreq_take ? actreq_qpn : bitmap_index;
  end

  assign second_row = newest_row(
      second_qpn_reg[QPN_W-1:LANE_W],
      second_ram_row,
      s2_valid_reg,
      s2_qpn_reg[QPN_W-1:LANE_W],
      s2_row_data_reg,
      last_valid_reg,
      last_row_reg,
      last_data_reg
  );

  wire [IDX_W-1:0] second_pi = second_row[second_qpn_reg[LANE_W-1:0]*LANE_BITS+:IDX_W];
  wire second_fetch = second_row[second_qpn_reg[LANE_W-1:0]*LANE_BITS+FETCH_BIT];

  // ==========================================================================
  // Actreq pipeline
  // ==========================================================================
  reg              a1_valid_reg;
  reg  [      1:0] a1_op_reg;
  reg  [IDX_W-1:0] a1_pi_reg;
  reg              a2_set_reg;
  reg              a2_clear_reg;
  reg  [QPN_W-1:0] a2_qpn_reg;

  always @(posedge clk) begin
    if (rst) begin
      a1_valid_reg <= 1'b0;
      a2_set_reg   <= 1'b0;
      a2_clear_reg <= 1'b0;
    end else begin
      a1_valid_reg <= actreq_take;
      a2_set_reg <= a1_valid_reg && a1_op_reg == `DN_ACTOP_SET;
      a2_clear_reg <= a1_valid_reg && (a1_op_reg == `DN_ACTOP_CLEAR_BUDGET ||
          (a1_op_reg == `DN_ACTOP_CLEAR_IF_PI && a1_pi_reg == second_pi) ||
          (a1_op_reg == `DN_ACTOP_CLEAR_IDLE && a1_pi_reg == second_pi && !second_fetch));
    end
  end

  always @(posedge clk) begin
    a1_op_reg  <= s_actreq_data[`DN_ACTREQ_OP];
    a1_pi_reg  <= s_actreq_data[`DN_ACTREQ_PI];
    a2_qpn_reg <= second_qpn_reg;
  end

  // ==========================================================================
  // Active bitmap
  // ==========================================================================
  // Actreq operations reach the bitmap in arrival order, one a cycle, ahead
  // of queued doorbell sets and create clears. Every update is registered
  // once more before the bitmap, so its inputs start at flops. The delay
  // keeps the order of updates, and a QP found in the cycle before its clear
  // lands only gets one more visit.
  wire             bitmap_set_valid;
  wire [QPN_W-1:0] bitmap_set_index;
  wire             bitmap_clear_valid;
  wire [QPN_W-1:0] bitmap_clear_index;
  wire             create_clear_go;
  reg              bitmap_set_valid_reg;
  reg  [QPN_W-1:0] bitmap_set_index_reg;
  reg              bitmap_clear_valid_reg;
  reg  [QPN_W-1:0] bitmap_clear_index_reg;

  assign set_queue_pop      = set_queue_valid & ~a2_set_reg;
  assign bitmap_set_valid   = a2_set_reg | set_queue_valid;
  assign bitmap_set_index   = a2_set_reg ? a2_qpn_reg : set_queue_qpn;
  assign create_clear_go    = clear_pending_reg & ~a2_clear_reg;
  assign bitmap_clear_valid = a2_clear_reg | clear_pending_reg;
  assign bitmap_clear_index = a2_clear_reg ? a2_qpn_reg : clear_qpn_reg;

  always @(posedge clk) begin
    if (rst) begin
      bitmap_set_valid_reg   <= 1'b0;
      bitmap_clear_valid_reg <= 1'b0;
    end else begin
      bitmap_set_valid_reg   <= bitmap_set_valid;
      bitmap_clear_valid_reg <= bitmap_clear_valid;
    end
  end

  always @(posedge clk) begin
    bitmap_set_index_reg   <= bitmap_set_index;
    bitmap_clear_index_reg <= bitmap_clear_index;
  end

  always @(posedge clk) begin
    if (rst) begin
      clear_pending_reg <= 1'b0;
    end else if (create_take) begin
      clear_pending_reg <= 1'b1;
    end else if (create_clear_go) begin
      clear_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (create_take) begin
      clear_qpn_reg <= s_create_qpn;
    end
  end

  dn_bitmap_find #(
      .N(`DN_NUM_QP)
  ) u_active (
      .clk        (clk),
      .rst        (rst),
      .init_done  (bitmap_init_done),
      .set_valid  (bitmap_set_valid_reg),
      .set_index  (bitmap_set_index_reg),
      .clear_valid(bitmap_clear_valid_reg),
      .clear_index(bitmap_clear_index_reg),
      .m_valid    (bitmap_valid),
      .m_ready    (fill_take),
      .m_index    (bitmap_index)
  );

  // ==========================================================================
  // Active QP output
  // ==========================================================================
  // Two entries. The second is refreshed by later doorbells of its QP until
  // it moves to the head, and the head holds still once presented.
  reg              out_valid_reg[0:1];
  reg  [QPN_W-1:0] out_qpn_reg  [0:1];
  reg  [IDX_W-1:0] out_pi_reg   [0:1];
  wire             f1_push;

  always @(posedge clk) begin
    if (rst) begin
      f1_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= fill_take;
    end
  end

  assign f1_push = f1_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_count_reg    <= 2'd0;
      out_valid_reg[0] <= 1'b0;
      out_valid_reg[1] <= 1'b0;
    end else begin
      out_count_reg <= out_count_reg + {1'b0, f1_push} - {1'b0, out_pop};
      if (out_pop) begin
        out_valid_reg[0] <= out_valid_reg[1] | (f1_push & ~out_valid_reg[1]);
        out_valid_reg[1] <= out_valid_reg[1] & f1_push;
      end else if (f1_push) begin
        out_valid_reg[0] <= 1'b1;
        out_valid_reg[1] <= out_valid_reg[0];
      end
    end
  end

  function [IDX_W-1:0] snooped_pi;
    input [QPN_W-1:0] qpn;
    input [IDX_W-1:0] pi;
    input s2_valid;
    input [QPN_W-1:0] s2_qpn;
    input [IDX_W-1:0] s2_pi;
    begin
      snooped_pi = (s2_valid && s2_qpn == qpn) ? s2_pi : pi;
    end
  endfunction

  always @(posedge clk) begin
    if (out_pop) begin
      if (out_valid_reg[1]) begin
        out_qpn_reg[0] <= out_qpn_reg[1];
        out_pi_reg[0] <= snooped_pi(
            out_qpn_reg[1], out_pi_reg[1], s2_valid_reg, s2_qpn_reg, s2_pi_reg
        );
      end else begin
        out_qpn_reg[0] <= second_qpn_reg;
        out_pi_reg[0]  <= second_pi;
      end
      out_qpn_reg[1] <= second_qpn_reg;
      out_pi_reg[1]  <= second_pi;
    end else begin
      out_pi_reg[1] <= snooped_pi(
          out_qpn_reg[1], out_pi_reg[1], s2_valid_reg, s2_qpn_reg, s2_pi_reg
      );
      if (f1_push) begin
        if (out_valid_reg[0]) begin
          out_qpn_reg[1] <= second_qpn_reg;
          out_pi_reg[1]  <= second_pi;
        end else begin
          out_qpn_reg[0] <= second_qpn_reg;
          out_pi_reg[0]  <= second_pi;
        end
      end
    end
  end

  assign m_act_valid             = out_valid_reg[0];
  assign m_act_data[`DN_ACT_QPN] = out_qpn_reg[0];
  assign m_act_data[`DN_ACT_PI]  = out_pi_reg[0];

endmodule
