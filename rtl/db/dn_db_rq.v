// ----------------------------------------------------------------------------
// dn_db_rq.v
// Receive queue and SRQ indices, takes and flush
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_db_rq (
    input  wire                    clk,
    input  wire                    rst,
    output wire                    init_done,
    input  wire                    s_rqpi_valid,
    output wire                    s_rqpi_ready,
    input  wire [ `DN_PIREQ_W-1:0] s_rqpi_data,
    output wire                    m_rqpi_rsp_valid,
    output wire [ `DN_PIRSP_W-1:0] m_rqpi_rsp_data,
    input  wire                    s_db_valid,
    output wire                    s_db_ready,
    input  wire                    s_db_srq,
    input  wire [   `DN_QPN_W-1:0] s_db_qn,
    input  wire [   `DN_IDX_W-1:0] s_db_pi,
    input  wire                    s_note_valid,
    output wire                    s_note_ready,
    input  wire [`DN_RQNOTE_W-1:0] s_note_data,
    input  wire                    s_create_valid,
    output wire                    s_create_ready,
    input  wire                    s_create_srq,
    input  wire [   `DN_QPN_W-1:0] s_create_qn,
    output wire                    create_idle,
    output wire                    m_rqflush_valid,
    input  wire                    m_rqflush_ready,
    output wire [  `DN_RQFL_W-1:0] m_rqflush_data
);

  // ==========================================================================
  // Sizes and operations
  // ==========================================================================
  localparam QPN_W = `DN_QPN_W;
  localparam IDX_W = `DN_IDX_W;
  localparam SRQN_W = `DN_SRQN_W;
  localparam LANE_W = 4;
  localparam LANES = 1 << LANE_W;
  localparam ROW_W = QPN_W - LANE_W;
  localparam ROWS = 1 << ROW_W;
  localparam [ROW_W-1:0] LAST_ROW = ROWS - 1;
  localparam ENTRY_W = 3 * IDX_W + 1;
  localparam ROW_BITS = LANES * ENTRY_W;
  localparam SRQ_W = 2 * IDX_W;
  localparam NOTE_DEPTH = 4;
  localparam FLUSH_DEPTH = 4;
  localparam FLUSH_CW = 3;

  // entry fields: error, completed index, producer index, consumer index
  localparam ERR_BIT = 3 * IDX_W;
  localparam DONE_LOW = 2 * IDX_W;

  localparam [2:0] OP_TAKE = 3'd0;
  localparam [2:0] OP_DOORBELL = 3'd1;
  localparam [2:0] OP_ERROR = 3'd2;
  localparam [2:0] OP_CREATE = 3'd3;
  localparam [2:0] OP_DONE = 3'd4;

  // ==========================================================================
  // Clear after reset
  // ==========================================================================
  reg              walk_done_reg;
  reg  [ROW_W-1:0] walk_row_reg;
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

  assign ready_all = walk_done_reg & ~rst;
  assign init_done = walk_done_reg;

  // ==========================================================================
  // Responder notices
  // ==========================================================================
  // The responder names each receive WQE whose CQE it has handed to the
  // completion engine, and passes each QP error notice on after the WQEs it
  // named before the notice. An error's flush range therefore starts at the
  // first WQE without a CQE.
  wire                    note_room;
  wire                    note_queue_valid;
  wire [`DN_RQNOTE_W-1:0] note;
  wire                    note_error;
  wire                    qperr_valid;
  wire                    note_done_valid;
  wire                    note_go;
  wire                    flush_room;

  dn_fifo #(
      .WIDTH(`DN_RQNOTE_W),
      .DEPTH(NOTE_DEPTH)
  ) u_note_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_note_valid & walk_done_reg),
      .s_ready(note_room),
      .s_data (s_note_data),
      .m_valid(note_queue_valid),
      .m_ready(note_go),
      .m_data (note),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // an error always sends a flush range, so it waits for room like a doorbell
  assign s_note_ready    = note_room & walk_done_reg;
  assign note_error      = note[`DN_RQNOTE_ERROR];
  assign qperr_valid     = note_queue_valid & note_error & flush_room;
  assign note_done_valid = note_queue_valid & ~note_error;

  // ==========================================================================
  // Operation select
  // ==========================================================================
  // A take has fixed latency and is never refused, so it has the pipeline
  // first and the other operations use the cycles between takes.
  wire             take_go;
  wire             create_go;
  wire             db_go;
  reg              r0_valid;
  reg  [      2:0] r0_op;
  reg              r0_srq;
  reg              r0_take;
  reg  [QPN_W-1:0] r0_qn;
  reg  [IDX_W-1:0] r0_pi;
  reg              r0_failed;
  wire             note_ok = qperr_valid | note_done_valid;

  assign take_go        = s_rqpi_valid & ready_all;
  assign create_go      = ~s_rqpi_valid & s_create_valid & ready_all;
  assign note_go        = ~s_rqpi_valid & ~s_create_valid & note_ok & ready_all;
  assign db_go          = ~s_rqpi_valid & ~s_create_valid & ~note_ok & s_db_valid & ready_all &
                          (s_db_srq | flush_room);

  assign s_rqpi_ready   = ready_all;
  assign s_create_ready = create_go;
  assign s_db_ready     = db_go;

  always @* begin
    r0_valid  = take_go | create_go | note_go | db_go;
    r0_op     = OP_TAKE;
    r0_srq    = 1'b0;
    r0_take   = 1'b0;
    r0_qn     = s_rqpi_data[`DN_PIREQ_QN];
    r0_pi     = {IDX_W{1'b0}};
    r0_failed = 1'b0;
    if (take_go) begin
      r0_srq  = (s_rqpi_data[`DN_PIREQ_KIND] == `DN_PIK_SRQ);
      r0_take = s_rqpi_data[`DN_PIREQ_TAKE];
    end else if (create_go) begin
      r0_op  = OP_CREATE;
      r0_srq = s_create_srq;
      r0_qn  = s_create_qn;
    end else if (note_go) begin
      r0_op     = note_error ? OP_ERROR : OP_DONE;
      r0_qn     = note[`DN_RQNOTE_QPN];
      r0_pi     = note[`DN_RQNOTE_INDEX];
      r0_failed = note[`DN_RQNOTE_FAILED];
    end else if (db_go) begin
      r0_op  = OP_DOORBELL;
      r0_srq = s_db_srq;
      r0_qn  = s_db_qn;
      r0_pi  = s_db_pi;
    end
  end

  // ==========================================================================
  // Tables
  // ==========================================================================
  reg                 r2_rq_write_reg;
  reg  [   ROW_W-1:0] r2_row_reg;
  reg  [ROW_BITS-1:0] r2_row_data_reg;
  reg                 r2_srq_write_reg;
  reg  [  SRQN_W-1:0] r2_srqn_reg;
  reg  [   SRQ_W-1:0] r2_srq_data_reg;
  wire [ROW_BITS-1:0] rq_ram_row;
  wire [   SRQ_W-1:0] srq_ram_entry;

  dn_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(ROW_BITS)
  ) u_rq_table (
      .clk    (clk),
      .wr_en  (~walk_done_reg | r2_rq_write_reg),
      .wr_addr(walk_done_reg ? r2_row_reg : walk_row_reg),
      .wr_data(walk_done_reg ? r2_row_data_reg : {ROW_BITS{1'b0}}),
      .rd_en  (r0_valid & ~r0_srq),
      .rd_addr(r0_qn[QPN_W-1:LANE_W]),
      .rd_data(rq_ram_row)
  );

  dn_ram_1r1w #(
      .DEPTH(`DN_NUM_SRQ),
      .WIDTH(SRQ_W)
  ) u_srq_table (
      .clk    (clk),
      .wr_en  (~walk_done_reg | r2_srq_write_reg),
      .wr_addr(walk_done_reg ? r2_srqn_reg : walk_row_reg[SRQN_W-1:0]),
      .wr_data(walk_done_reg ? r2_srq_data_reg : {SRQ_W{1'b0}}),
      .rd_en  (r0_valid & r0_srq),
      .rd_addr(r0_qn[SRQN_W-1:0]),
      .rd_data(srq_ram_entry)
  );

  // writes of the cycle before, which the reads of that cycle missed
  reg                last_rq_valid_reg;
  reg [   ROW_W-1:0] last_row_reg;
  reg [ROW_BITS-1:0] last_row_data_reg;
  reg                last_srq_valid_reg;
  reg [  SRQN_W-1:0] last_srqn_reg;
  reg [   SRQ_W-1:0] last_srq_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      last_rq_valid_reg  <= 1'b0;
      last_srq_valid_reg <= 1'b0;
    end else begin
      last_rq_valid_reg  <= r2_rq_write_reg;
      last_srq_valid_reg <= r2_srq_write_reg;
    end
  end

  always @(posedge clk) begin
    last_row_reg      <= r2_row_reg;
    last_row_data_reg <= r2_row_data_reg;
    last_srqn_reg     <= r2_srqn_reg;
    last_srq_data_reg <= r2_srq_data_reg;
  end

  // ==========================================================================
  // Read stage
  // ==========================================================================
  reg             r1_valid_reg;
  reg [      2:0] r1_op_reg;
  reg             r1_srq_reg;
  reg             r1_take_reg;
  reg [QPN_W-1:0] r1_qn_reg;
  reg [IDX_W-1:0] r1_pi_reg;
  reg             r1_failed_reg;

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= r0_valid;
    end
  end

  always @(posedge clk) begin
    r1_op_reg     <= r0_op;
    r1_srq_reg    <= r0_srq;
    r1_take_reg   <= r0_take;
    r1_qn_reg     <= r0_qn;
    r1_pi_reg     <= r0_pi;
    r1_failed_reg <= r0_failed;
  end

  // ==========================================================================
  // Update stage
  // ==========================================================================
  wire [   ROW_W-1:0] r1_row;
  wire [  LANE_W-1:0] r1_lane;
  wire                r1_srq_in_range;
  reg  [ROW_BITS-1:0] rq_row;
  reg  [   SRQ_W-1:0] srq_entry;
  reg  [ ENTRY_W-1:0] entry;
  reg  [ ENTRY_W-1:0] entry_next;
  reg                 write_entry;
  reg                 rsp_empty;
  reg                 flush;
  reg  [ROW_BITS-1:0] rq_row_next;
  wire [   IDX_W-1:0] cur_pi;
  wire [   IDX_W-1:0] cur_ci;
  wire [   IDX_W-1:0] cur_done;
  wire                cur_err;

  assign r1_row          = r1_qn_reg[QPN_W-1:LANE_W];
  assign r1_lane         = r1_qn_reg[LANE_W-1:0];
  assign r1_srq_in_range = (r1_qn_reg[QPN_W-1:SRQN_W] == {(QPN_W - SRQN_W) {1'b0}});

  always @* begin
    if (r2_rq_write_reg && r2_row_reg == r1_row) begin
      rq_row = r2_row_data_reg;
    end else if (last_rq_valid_reg && last_row_reg == r1_row) begin
      rq_row = last_row_data_reg;
    end else begin
      rq_row = rq_ram_row;
    end
    if (r2_srq_write_reg && r2_srqn_reg == r1_qn_reg[SRQN_W-1:0]) begin
      srq_entry = r2_srq_data_reg;
    end else if (last_srq_valid_reg && last_srqn_reg == r1_qn_reg[SRQN_W-1:0]) begin
      srq_entry = last_srq_data_reg;
    end else begin
      srq_entry = srq_ram_entry;
    end
    entry = r1_srq_reg ? {{(IDX_W + 1) {1'b0}}, srq_entry} : rq_row[r1_lane*ENTRY_W+:ENTRY_W];
  end

  assign cur_err  = entry[ERR_BIT];
  assign cur_done = entry[ERR_BIT-1:DONE_LOW];
  assign cur_pi   = entry[DONE_LOW-1:IDX_W];
  assign cur_ci   = entry[IDX_W-1:0];

  always @* begin
    entry_next  = entry;
    write_entry = 1'b0;
    rsp_empty   = (cur_ci == cur_pi) || (r1_srq_reg && !r1_srq_in_range);
    flush       = 1'b0;
    case (r1_op_reg)
      OP_TAKE: begin
        if (r1_take_reg && !rsp_empty) begin
          entry_next[IDX_W-1:0] = cur_ci + 1'b1;
          write_entry           = 1'b1;
        end
      end
      OP_DOORBELL: begin
        entry_next[DONE_LOW-1:IDX_W] = r1_pi_reg;
        write_entry                  = !r1_srq_reg || r1_srq_in_range;
        if (!r1_srq_reg && cur_err && cur_ci != r1_pi_reg) begin
          entry_next[IDX_W-1:0]          = r1_pi_reg;
          entry_next[ERR_BIT-1:DONE_LOW] = r1_pi_reg;
          flush                          = 1'b1;
        end
      end
      // The range may be empty. The completion engine then learns that no
      // receive WQE is left to flush before it posts the error event. It
      // starts at the first WQE without a CQE, so a WQE that a request took
      // before the error and whose CQE was never handed over is flushed.
      OP_ERROR: begin
        entry_next[ERR_BIT]            = 1'b1;
        entry_next[IDX_W-1:0]          = cur_pi;
        entry_next[ERR_BIT-1:DONE_LOW] = cur_pi;
        write_entry                    = 1'b1;
        flush                          = 1'b1;
      end
      OP_DONE: begin
        entry_next[ERR_BIT-1:DONE_LOW] = r1_pi_reg + 1'b1;
        write_entry                    = !cur_err;
      end
      default: begin
        entry_next  = {ENTRY_W{1'b0}};
        write_entry = !r1_srq_reg || r1_srq_in_range;
      end
    endcase
    rq_row_next                           = rq_row;
    rq_row_next[r1_lane*ENTRY_W+:ENTRY_W] = entry_next;
  end

  // ==========================================================================
  // Write and answer stage
  // ==========================================================================
  reg                   rsp_valid_reg;
  reg [`DN_PIRSP_W-1:0] rsp_data_reg;
  reg                   r2_create_reg;

  always @(posedge clk) begin
    if (rst) begin
      r2_rq_write_reg  <= 1'b0;
      r2_srq_write_reg <= 1'b0;
      rsp_valid_reg    <= 1'b0;
      r2_create_reg    <= 1'b0;
    end else begin
      r2_rq_write_reg  <= r1_valid_reg & write_entry & ~r1_srq_reg;
      r2_srq_write_reg <= r1_valid_reg & write_entry & r1_srq_reg;
      rsp_valid_reg    <= r1_valid_reg && r1_op_reg == OP_TAKE;
      r2_create_reg    <= r1_valid_reg && r1_op_reg == OP_CREATE;
    end
  end

  always @(posedge clk) begin
    r2_row_reg                    <= r1_row;
    r2_row_data_reg               <= rq_row_next;
    r2_srqn_reg                   <= r1_qn_reg[SRQN_W-1:0];
    r2_srq_data_reg               <= entry_next[SRQ_W-1:0];
    rsp_data_reg[`DN_PIRSP_INDEX] <= cur_ci;
    rsp_data_reg[`DN_PIRSP_EMPTY] <= rsp_empty;
    rsp_data_reg[`DN_PIRSP_PI]    <= cur_pi;
  end

  // ==========================================================================
  // Flush ranges
  // ==========================================================================
  // A doorbell or error enters the pipeline only while the queue has room for
  // its range and for that of the operation ahead of it.
  wire [  FLUSH_CW-1:0] flush_count;
  wire [`DN_RQFL_W-1:0] flush_range;
  wire                  r1_may_flush = r1_valid_reg &&
                                       (r1_op_reg == OP_DOORBELL || r1_op_reg == OP_ERROR);
  wire                  r1_error = r1_op_reg == OP_ERROR;

  assign flush_room = ({1'b0, flush_count} + {{FLUSH_CW{1'b0}}, r1_may_flush}) <
                      FLUSH_DEPTH[FLUSH_CW:0];

  assign flush_range[`DN_RQFL_QPN] = r1_qn_reg;
  assign flush_range[`DN_RQFL_CI]  = r1_error ? cur_done : cur_ci;
  assign flush_range[`DN_RQFL_PI]  = entry_next[DONE_LOW-1:IDX_W];

  // An error's range that starts at the WQE whose placement write failed
  // gives that WQE status 6.
  assign flush_range[`DN_RQFL_FAILED] = r1_error & r1_failed_reg & (cur_done == r1_pi_reg);

  dn_fifo #(
      .WIDTH(`DN_RQFL_W),
      .DEPTH(FLUSH_DEPTH)
  ) u_flush_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(r1_valid_reg & flush),
      // room is checked before each operation enters
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (flush_range),
      .m_valid(m_rqflush_valid),
      .m_ready(m_rqflush_ready),
      .m_data (m_rqflush_data),
      .count  (flush_count)
  );

  assign m_rqpi_rsp_valid = rsp_valid_reg;
  assign m_rqpi_rsp_data  = rsp_data_reg;
  assign create_idle      = ~(r1_valid_reg && r1_op_reg == OP_CREATE) & ~r2_create_reg;

endmodule
