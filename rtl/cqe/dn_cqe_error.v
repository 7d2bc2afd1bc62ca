// ----------------------------------------------------------------------------
// dn_cqe_error.v
// QP error transitions, receive flushes and events
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_cqe_error (
    input  wire                    clk,
    input  wire                    rst,
    output wire                    init_done,
    output wire                    relerr_open,
    output wire                    rsperr_open,
    input  wire                    relerr_take,
    // slang lint_off unused-port
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `DN_CPL_W-1:0] s_relerr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-port
    input  wire                    rsperr_take,
    // slang lint_off unused-port
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `DN_CPL_W-1:0] s_rsperr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-port
    input  wire                    s_dmaerr_valid,
    output wire                    s_dmaerr_ready,
    // only the owner and QP fields are read here
    // slang lint_off unused-port
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_DMAERR_W-1:0] s_dmaerr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-port
    output wire                    fatal,
    input  wire                    s_rqflush_valid,
    output wire                    s_rqflush_ready,
    input  wire [  `DN_RQFL_W-1:0] s_rqflush_data,
    input  wire                    s_cmd_valid,
    // slang lint_off unused-port
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `DN_CMD_W-1:0] s_cmd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-port
    output reg                     cmd_done,
    input  wire                    s_cqerr_valid,
    input  wire [   `DN_CQN_W-1:0] s_cqerr_cqn,
    output wire                    cqerr_room,
    output wire                    m_cctx_valid,
    input  wire                    m_cctx_ready,
    output wire [`DN_CTXREQ_W-1:0] m_cctx_data,
    input  wire                    s_cctx_rsp_valid,
    // slang lint_off unused-port
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_CTXRSP_W-1:0] s_cctx_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-port
    output wire                    m_qpst_valid,
    input  wire                    m_qpst_ready,
    output wire [  `DN_QPST_W-1:0] m_qpst_data,
    output wire                    m_qperr_valid,
    output wire [ `DN_QPERR_W-1:0] m_qperr_data,
    input  wire                    qperr_room,
    output reg                     m_known_valid,
    output reg  [   `DN_QPN_W-1:0] m_known_qpn,
    output wire                    m_flush_valid,
    input  wire                    m_flush_ready,
    output wire [   `DN_CPL_W-1:0] m_flush_data,
    output wire                    m_qpev_valid,
    input  wire                    m_qpev_ready,
    output wire [   `DN_CPL_W-1:0] m_qpev_data,
    output wire                    m_event_valid,
    input  wire                    m_event_ready,
    output wire [            39:0] m_event_data
);

  // ==========================================================================
  // Sizes and encodings
  // ==========================================================================
  localparam QPN_W = `DN_QPN_W;
  localparam IDX_W = `DN_IDX_W;
  localparam WORD_BITS = 7;
  localparam WORDS = 128;
  localparam [WORD_BITS-1:0] LAST_WORD = 7'd127;
  localparam TICKET_W = 7;
  localparam WORK_W = TICKET_W + 8 + QPN_W;
  localparam OTHER_DEPTH = 3;
  localparam RSP_DEPTH = 32;
  localparam PARK_DEPTH = 2;
  localparam OWED_W = 4;
  localparam OWED_BITS = 128 * OWED_W;
  localparam KNOWNS = 8;
  localparam FLUSH_W = `DN_RQFL_W;
  localparam ENTRIES = 4;
  localparam CSLOT_W = `DN_CSLOT_W;
  localparam GAP_W = 5;
  localparam [GAP_W-1:0] QPERR_GAP = 5'd16;

  localparam [2:0] E_FREE = 3'd0;
  localparam [2:0] E_ISSUE = 3'd1;
  localparam [2:0] E_WAIT = 3'd2;
  localparam [2:0] E_DONE = 3'd3;
  localparam [2:0] E_HELD = 3'd4;
  localparam [2:0] E_EVENT = 3'd5;

  // ticket order, valid while fewer than 64 tickets are in use
  function earlier;
    input [TICKET_W-1:0] ticket;
    input [TICKET_W-1:0] mark;
    reg [TICKET_W-1:0] lag;
    begin
      lag     = mark - ticket;
      earlier = (lag != {TICKET_W{1'b0}}) & ~lag[TICKET_W-1];
    end
  endfunction

  // ==========================================================================
  // Per-QP error bits, cleared after reset
  // ==========================================================================
  reg                  walk_done_reg;
  reg  [WORD_BITS-1:0] walk_word_reg;
  wire                 dma_pending_init_done;

  always @(posedge clk) begin
    if (rst) begin
      walk_done_reg <= 1'b0;
      walk_word_reg <= {WORD_BITS{1'b0}};
    end else if (!walk_done_reg) begin
      walk_word_reg <= walk_word_reg + 1'b1;
      if (walk_word_reg == LAST_WORD) begin
        walk_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = walk_done_reg & dma_pending_init_done;

  // ==========================================================================
  // Host memory errors
  // ==========================================================================
  // Every notice is taken at once, so taking one never waits on host memory.
  // A notice that names a QP marks it in a pending bitmap, which feeds the
  // error pipeline as it has room. A fatal one latches FATAL, and one that
  // its client reports itself is only counted by the DMA engine. Parked
  // reliability errors mark their QPs in the same bitmap, in cycles without
  // such a notice.
  wire             pending_set;
  wire             dmaerr_valid;
  wire [QPN_W-1:0] dmaerr_qpn;
  wire             dmaerr_pop;
  wire             dma_qp_notice;
  wire             dma_fatal;
  wire [      1:0] dma_owner;
  reg              fatal_reg;
  wire             park_valid;
  wire [QPN_W-1:0] park_qpn;
  wire             park_pop;

  assign dma_owner      = s_dmaerr_data[`DN_DMAERR_OWNER];
  assign dma_qp_notice  = s_dmaerr_valid & (dma_owner == `DN_DMAO_QP);
  assign pending_set    = dma_qp_notice & dma_pending_init_done & ~rst;
  assign dma_fatal      = s_dmaerr_valid & (dma_owner == `DN_DMAO_FATAL) & ~rst;
  assign s_dmaerr_ready = s_dmaerr_valid & ~rst & (~dma_qp_notice | dma_pending_init_done);
  assign park_pop       = park_valid & dma_pending_init_done & ~rst & ~pending_set;

  dn_bitmap_find #(
      .N(`DN_NUM_QP)
  ) u_dma_pending (
      .clk        (clk),
      .rst        (rst),
      .init_done  (dma_pending_init_done),
      .set_valid  (pending_set | park_pop),
      .set_index  (pending_set ? s_dmaerr_data[`DN_DMAERR_QPN] : park_qpn),
      .clear_valid(dmaerr_pop),
      .clear_index(dmaerr_qpn),
      .m_valid    (dmaerr_valid),
      .m_ready    (dmaerr_pop),
      .m_index    (dmaerr_qpn)
  );

  always @(posedge clk) begin
    if (rst) begin
      fatal_reg <= 1'b0;
    end else if (dma_fatal) begin
      fatal_reg <= 1'b1;
    end
  end

  assign fatal = fatal_reg;

  // QP_CREATE and a move to RESET clear the error bit, a move to ERROR by
  // command starts the same transition as an error
  reg cmd_pending_reg;
  reg cmd_set_reg;
  reg [QPN_W-1:0] cmd_qpn_reg;
  wire [31:0] cmd_arg0 = s_cmd_data[`DN_CMD_ARG0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] cmd_arg1 = s_cmd_data[`DN_CMD_ARG1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire cmd_create = s_cmd_data[`DN_CMD_OP] == `DN_CMD_QP_CREATE;
  wire cmd_modify = s_cmd_data[`DN_CMD_OP] == `DN_CMD_QP_MODIFY;
  wire cmd_to_reset = cmd_modify && cmd_arg1[2:0] == `DN_QPS_RESET;
  wire cmd_to_error = cmd_modify && cmd_arg1[2:0] == `DN_QPS_ERROR;
  wire cmd_qp = s_cmd_valid && (cmd_create || cmd_modify);
  wire             cmd_watch = cmd_qp && (cmd_create || cmd_to_reset || cmd_to_error) &&
      cmd_arg0 < `DN_NUM_QP;

  // ==========================================================================
  // Error bit pipeline
  // ==========================================================================
  wire other_room;
  wire rsp_room;
  wire known_room;
  wire park_room;
  wire error_open;
  wire e_cmd_go;
  wire e_rel_go;
  wire e_rsp_go;
  wire e_dma_go;
  reg e0_valid;
  reg e0_set;
  reg [QPN_W-1:0] e0_qpn;
  reg [7:0] e0_status;
  wire open = walk_done_reg & ~rst;
  wire flush_release;

  // Reliability and responder errors are taken by the completion intake.
  // Neither waits for the command or the other work queue, because notices
  // that free the error entries may wait behind them, in the responder or
  // in reliability, whose event stage stops while its hold queue holds an
  // error. A reliability error that finds no room there is parked (below).
  wire rsperr_bare = s_rsperr_data[`DN_CPL_OPCODE] == 8'd0;

  assign error_open  = open & ~cmd_pending_reg & other_room;
  assign relerr_open = open & ~e_cmd_go & park_room;
  assign rsperr_open = open & ~e_cmd_go & rsp_room & (~rsperr_bare | known_room);
  assign e_cmd_go    = open & cmd_pending_reg & (~cmd_set_reg | other_room);
  assign e_rel_go    = relerr_take;
  assign e_rsp_go    = rsperr_take;
  assign e_dma_go    = error_open & ~relerr_take & ~rsperr_take & dmaerr_valid;
  assign dmaerr_pop  = e_dma_go;

  always @(posedge clk) begin
    if (rst) begin
      cmd_pending_reg <= 1'b0;
    end else if (cmd_watch) begin
      cmd_pending_reg <= 1'b1;
    end else if (e_cmd_go) begin
      cmd_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cmd_watch) begin
      cmd_set_reg <= cmd_to_error;
      cmd_qpn_reg <= cmd_arg0[QPN_W-1:0];
    end
  end

  // A watched command is answered only once the pipeline has taken it, so
  // the command register stays busy and no later QP command can replace one
  // that waits for room. Other QP commands are answered at once.
  always @(posedge clk) begin
    if (rst) begin
      cmd_done <= 1'b0;
    end else begin
      cmd_done <= e_cmd_go | (cmd_qp & ~cmd_watch);
    end
  end

  always @* begin
    e0_valid  = e_cmd_go | e_rel_go | e_rsp_go | e_dma_go;
    e0_set    = 1'b1;
    e0_qpn    = dmaerr_qpn;
    e0_status = `DN_CQS_LOC_ACCESS_ERR;
    if (e_cmd_go) begin
      e0_set    = cmd_set_reg;
      e0_qpn    = cmd_qpn_reg;
      e0_status = `DN_CQS_WR_FLUSH_ERR;
    end else if (e_rel_go) begin
      e0_qpn    = s_relerr_data[`DN_CPL_QPN];
      e0_status = s_relerr_data[`DN_CPL_STATUS];
    end else if (e_rsp_go) begin
      e0_qpn    = s_rsperr_data[`DN_CPL_QPN];
      e0_status = s_rsperr_data[`DN_CPL_STATUS];
    end
  end

  reg                  e1_valid_reg;
  reg                  e1_rsp_reg;
  reg                  e1_from_rsp_reg;
  reg                  e1_park_reg;
  reg                  e1_pop_reg;
  reg                  e1_set_reg;
  reg  [    QPN_W-1:0] e1_qpn_reg;
  reg  [          7:0] e1_status_reg;
  reg                  last_valid_reg;
  reg  [WORD_BITS-1:0] last_word_reg;
  reg  [        127:0] last_bits_reg;
  wire [        127:0] ram_bits;
  wire [        127:0] bits;
  wire [        127:0] bit_mask;
  wire [        127:0] bits_next;
  wire                 already;

  dn_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(128)
  ) u_error_bits (
      .clk    (clk),
      .wr_en  (~walk_done_reg | e1_valid_reg),
      .wr_addr(walk_done_reg ? e1_qpn_reg[QPN_W-1:7] : walk_word_reg),
      .wr_data(walk_done_reg ? bits_next : 128'd0),
      .rd_en  (e0_valid),
      .rd_addr(e0_qpn[QPN_W-1:7]),
      .rd_data(ram_bits)
  );

  always @(posedge clk) begin
    if (rst) begin
      e1_valid_reg   <= 1'b0;
      last_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg   <= e0_valid;
      last_valid_reg <= e1_valid_reg;
    end
  end

  always @(posedge clk) begin
    e1_rsp_reg      <= e_rsp_go & ~e_cmd_go & rsperr_bare;
    e1_from_rsp_reg <= e_rsp_go & ~e_cmd_go;
    e1_park_reg     <= e_rel_go & ~error_open;
    e1_pop_reg      <= e_dma_go;
    e1_set_reg      <= e0_set;
    e1_qpn_reg      <= e0_qpn;
    e1_status_reg   <= e0_status;
    last_word_reg   <= e1_qpn_reg[QPN_W-1:7];
    last_bits_reg   <= bits_next;
  end

  assign bits      = (last_valid_reg && last_word_reg == e1_qpn_reg[QPN_W-1:7]) ? last_bits_reg :
      ram_bits;
  assign bit_mask = 128'd1 << e1_qpn_reg[6:0];
  assign already = |(bits & bit_mask);
  assign bits_next = e1_set_reg ? (bits | bit_mask) : (bits & ~bit_mask);

  // ==========================================================================
  // Parked reliability errors
  // ==========================================================================
  // A reliability error that the other work queue has no room for sets its
  // QP's error bit as usual, keeps its status in the owed RAM and marks the
  // QP in the pending bitmap, so reliability's hold queue never waits for
  // the error entries. The bitmap's pop claims the owed status and starts
  // the transition although the bit is set. So does a responder error of
  // the QP, which keeps its transition in the responder's own work queue
  // and is never answered on rspknown ahead of the QP's notice. Every
  // transition clears the owed status, so a QP moves to ERROR once. The
  // park queue only waits for a cycle without a host memory error notice,
  // and the intake keeps room in it for each reliability error in the
  // pipeline.
  wire [ OWED_BITS-1:0] ram_owed;
  reg  [ OWED_BITS-1:0] last_owed_reg;
  wire [ OWED_BITS-1:0] owed_word;
  wire [ OWED_BITS-1:0] owed_mask;
  wire [ OWED_BITS-1:0] owed_word_next;
  wire [    OWED_W-1:0] owed_status;
  wire [    OWED_W-1:0] owed_status_next;
  wire [           8:0] owed_shift = {e1_qpn_reg[6:0], 2'b00};
  wire                  work_new;
  wire                  claim;
  wire                  park;
  wire [           1:0] park_count;

  dn_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(OWED_BITS)
  ) u_owed (
      .clk    (clk),
      .wr_en  (~walk_done_reg | e1_valid_reg),
      .wr_addr(walk_done_reg ? e1_qpn_reg[QPN_W-1:7] : walk_word_reg),
      .wr_data(walk_done_reg ? owed_word_next : {OWED_BITS{1'b0}}),
      .rd_en  (e0_valid),
      .rd_addr(e0_qpn[QPN_W-1:7]),
      .rd_data(ram_owed)
  );

  always @(posedge clk) begin
    last_owed_reg <= owed_word_next;
  end

  assign owed_word   = (last_valid_reg && last_word_reg == e1_qpn_reg[QPN_W-1:7]) ? last_owed_reg :
      ram_owed;
  // the QP's field, picked by mask as the error bit is
  function [OWED_W-1:0] field_or;
    input [OWED_BITS-1:0] word;
    integer field;
    begin
      field_or = {OWED_W{1'b0}};
      for (field = 0; field < 128; field = field + 1) begin
        field_or = field_or | word[field*OWED_W+:OWED_W];
      end
    end
  endfunction

  assign owed_mask   = {{(OWED_BITS - OWED_W) {1'b0}}, {OWED_W{1'b1}}} << owed_shift;
  assign owed_status = field_or(owed_word & owed_mask);
  assign claim       = (owed_status != {OWED_W{1'b0}}) & (e1_pop_reg | e1_from_rsp_reg);
  assign park        = work_new & e1_park_reg;

  assign owed_status_next = park ? e1_status_reg[OWED_W-1:0] :
      work_new ? {OWED_W{1'b0}} : owed_status;
  assign owed_word_next = (owed_word & ~owed_mask) |
      ({{(OWED_BITS - OWED_W) {1'b0}}, owed_status_next} << owed_shift);

  dn_fifo #(
      .WIDTH(QPN_W),
      .DEPTH(PARK_DEPTH)
  ) u_park (
      .clk    (clk),
      .rst    (rst),
      .s_valid(park),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (e1_qpn_reg),
      .m_valid(park_valid),
      .m_ready(park_pop),
      .m_data (park_qpn),
      .count  (park_count)
  );

  assign park_room = ({1'b0, park_count} + {2'b00, e1_valid_reg & e1_park_reg}) < PARK_DEPTH;

  // ==========================================================================
  // New errors: state change, then context lookup
  // ==========================================================================
  // Responder errors queue apart from the others, so that neither kind waits
  // for room that only the other's notices can free. Every new error takes a
  // ticket in the order the pipeline passes it, and the older of the two
  // queue heads goes first.
  reg  [TICKET_W-1:0] ticket_reg;
  wire                other_valid;
  wire [  WORK_W-1:0] other_work;
  wire                other_pop;
  wire [         1:0] other_count;
  wire                rsp_valid;
  wire [  WORK_W-1:0] rsp_work;
  wire                rsp_pop;
  wire [         5:0] rsp_count;
  wire                e1_other = e1_valid_reg & ~e1_from_rsp_reg & ~e1_park_reg;
  wire                e1_rsp = e1_valid_reg & e1_from_rsp_reg;
  wire                work_push = work_new & ~e1_park_reg;
  wire [         7:0] work_status = claim ? {{(8 - OWED_W) {1'b0}}, owed_status} : e1_status_reg;

  assign work_new   = e1_valid_reg & e1_set_reg & (~already | claim);
  assign other_room = ({1'b0, other_count} + {2'b00, e1_other}) < OTHER_DEPTH;
  assign rsp_room   = ({1'b0, rsp_count} + {6'd0, e1_rsp}) < RSP_DEPTH;

  always @(posedge clk) begin
    if (rst) begin
      ticket_reg <= {TICKET_W{1'b0}};
    end else if (work_push) begin
      ticket_reg <= ticket_reg + 1'b1;
    end
  end

  dn_fifo #(
      .WIDTH(WORK_W),
      .DEPTH(OTHER_DEPTH)
  ) u_work (
      .clk    (clk),
      .rst    (rst),
      .s_valid(work_push & ~e1_from_rsp_reg),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data ({ticket_reg, work_status, e1_qpn_reg}),
      .m_valid(other_valid),
      .m_ready(other_pop),
      .m_data (other_work),
      .count  (other_count)
  );

  dn_fifo #(
      .WIDTH(WORK_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_work (
      .clk    (clk),
      .rst    (rst),
      .s_valid(work_push & e1_from_rsp_reg),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data ({ticket_reg, work_status, e1_qpn_reg}),
      .m_valid(rsp_valid),
      .m_ready(rsp_pop),
      .m_data (rsp_work),
      .count  (rsp_count)
  );

  // The head is chosen a cycle ahead of its state change, so the change is
  // not swapped while it waits.
  reg               head_valid_reg;
  reg               head_rsp_reg;
  reg               qpst_sent_reg;
  wire              work_valid;
  wire [WORK_W-1:0] work;
  wire              work_pop;

  always @(posedge clk) begin
    if (rst) begin
      head_valid_reg <= 1'b0;
    end else if (work_pop) begin
      head_valid_reg <= 1'b0;
    end else if (!head_valid_reg && (other_valid || rsp_valid)) begin
      head_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!head_valid_reg) begin
      head_rsp_reg <= rsp_valid & (~other_valid | earlier(rsp_work[WORK_W-1-:TICKET_W],
                                                          other_work[WORK_W-1-:TICKET_W]));
    end
  end

  assign work_valid = head_valid_reg;
  assign work       = head_rsp_reg ? rsp_work : other_work;
  assign other_pop  = work_pop & ~head_rsp_reg;
  assign rsp_pop    = work_pop & head_rsp_reg;

  always @(posedge clk) begin
    if (rst) begin
      qpst_sent_reg <= 1'b0;
    end else if (work_pop) begin
      qpst_sent_reg <= 1'b0;
    end else if (m_qpst_valid && m_qpst_ready) begin
      qpst_sent_reg <= 1'b1;
    end
  end

  assign m_qpst_valid                = work_valid & ~qpst_sent_reg;
  assign m_qpst_data[`DN_QPST_QPN]   = work[QPN_W-1:0];
  assign m_qpst_data[`DN_QPST_STATE] = `DN_QPS_ERROR;

  // ==========================================================================
  // Receive flush notices
  // ==========================================================================
  wire               rqfl_valid;
  wire [FLUSH_W-1:0] rqfl;
  wire               rqfl_pop;

  dn_fifo #(
      .WIDTH(FLUSH_W),
      .DEPTH(8)
  ) u_rqflush_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_rqflush_valid),
      .s_ready(s_rqflush_ready),
      .s_data (s_rqflush_data),
      .m_valid(rqfl_valid),
      .m_ready(rqfl_pop),
      .m_data (rqfl),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // ==========================================================================
  // Context lookups
  // ==========================================================================
  // Entries 0 to 3 serve errors in any order. Entries 4 to 7 serve flushes
  // as a ring, released in arrival order even when a retry reorders the
  // answers, so flush CQEs keep post order.
  reg     [               2:0] state_reg                                       [0:2*ENTRIES-1];
  reg     [         QPN_W-1:0] qpn_reg                                         [0:2*ENTRIES-1];
  reg     [               7:0] status_reg                                      [  0:ENTRIES-1];
  reg     [      TICKET_W-1:0] entry_ticket_reg                                [  0:ENTRIES-1];
  reg     [         IDX_W-1:0] ci_reg                                          [  0:ENTRIES-1];
  reg     [         IDX_W-1:0] pi_reg                                          [  0:ENTRIES-1];
  reg     [       ENTRIES-1:0] failed_reg;
  reg     [     `DN_CQN_W-1:0] cqn_reg                                         [  0:ENTRIES-1];
  reg     [       ENTRIES-1:0] drop_reg;
  reg     [               1:0] ring_head_reg;
  reg     [               1:0] ring_tail_reg;
  reg     [               2:0] err_pick;
  reg                          err_free;
  reg     [               2:0] issue_pick;
  reg                          issue_any;
  wire                         err_alloc;
  wire                         flush_alloc;
  wire                         rsp_take = s_cctx_rsp_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [               7:0] rsp_tag_field = s_cctx_rsp_data[`DN_CTXRSP_TAG];
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [               2:0] rsp_tag = rsp_tag_field[2:0];
  wire    [               1:0] rsp_status = s_cctx_rsp_data[`DN_CTXRSP_STATUS];
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [`DN_QPC_CONN_W-1:0] rsp_conn = s_cctx_rsp_data[`DN_CTXRSP_CONN];
  /* verilator lint_on UNUSEDSIGNAL */
  integer                      k;

  always @* begin
    err_pick = 3'd0;
    err_free = 1'b0;
    for (k = ENTRIES - 1; k >= 0; k = k - 1) begin
      if (state_reg[k] == E_FREE) begin
        err_pick = k[2:0];
        err_free = 1'b1;
      end
    end
    issue_pick = 3'd0;
    issue_any  = 1'b0;
    for (k = 2 * ENTRIES - 1; k >= 0; k = k - 1) begin
      if (state_reg[k] == E_ISSUE) begin
        issue_pick = k[2:0];
        issue_any  = 1'b1;
      end
    end
  end

  assign err_alloc   = work_valid & qpst_sent_reg & err_free;
  assign work_pop    = err_alloc;
  assign flush_alloc = rqfl_valid & (state_reg[{1'b1, ring_tail_reg}] == E_FREE);
  assign rqfl_pop    = flush_alloc;

  reg                     cctx_valid_reg;
  reg  [`DN_CTXREQ_W-1:0] cctx_data_reg;
  wire                    cctx_load = issue_any & (~cctx_valid_reg | m_cctx_ready);

  always @(posedge clk) begin
    if (rst) begin
      cctx_valid_reg <= 1'b0;
    end else if (cctx_load) begin
      cctx_valid_reg <= 1'b1;
    end else if (m_cctx_ready) begin
      cctx_valid_reg <= 1'b0;
    end
  end

  // An error's lookup pins the line, so the slot that its notice names still
  // holds the QP when the receive commit stage reads it. The commit stage
  // releases the pin once it has read the slot for the notice.
  always @(posedge clk) begin
    if (cctx_load) begin
      cctx_data_reg[`DN_CTXREQ_QPN] <= qpn_reg[issue_pick];
      cctx_data_reg[`DN_CTXREQ_PIN] <= issue_pick[2] ? `DN_PIN_NONE : `DN_PIN_SHORT;
      cctx_data_reg[`DN_CTXREQ_TAG] <= {5'd0, issue_pick};
    end
  end

  assign m_cctx_valid = cctx_valid_reg;
  assign m_cctx_data  = cctx_data_reg;

  // ==========================================================================
  // Error answers: broadcast and event
  // ==========================================================================
  // An answered error entry stays allocated until its event goes out, and
  // notices leave at most one every QPERR_GAP cycles. So at most ENTRIES
  // notices wait here, and each qperr receiver sees at most one notice in
  // any QPERR_GAP cycles. A receiver that queues notices may hold them
  // longer than that, so a notice also waits for room in every such queue
  // (doorbell manager, scheduler, receive commit, responder, reliability).
  // The gap is longer than the path to those queues, so their room is
  // current when it is read.
  //
  // The doorbell manager answers every notice with one receive flush range
  // of the QP, so the entry then holds its event until that range has left
  // as flush completions. The event enters the completion intake behind
  // them and behind the QP's error CQE. A QP whose context lookup failed
  // gets no notice and sends its event at once.
  reg                    qperr_valid_reg;
  reg  [`DN_QPERR_W-1:0] qperr_data_reg;
  reg  [      GAP_W-1:0] gap_reg;
  reg  [    ENTRIES-1:0] answer_ok_reg;
  reg  [    CSLOT_W-1:0] answer_cslot_reg[0:ENTRIES-1];
  reg  [  `DN_CQN_W-1:0] answer_rcqn_reg [0:ENTRIES-1];
  reg  [ `DN_SRQN_W-1:0] answer_srqn_reg [0:ENTRIES-1];
  reg  [            2:0] answer_pmtu_reg [0:ENTRIES-1];
  reg  [            1:0] notify_pick;
  reg                    notify_any;
  wire                   notify_go;
  wire                   err_answer;

  assign err_answer = rsp_take & ~rsp_tag[2] & (rsp_status != `DN_CTXS_RETRY);

  // answered entries take turns from a rotating start, so none waits forever
  reg [1:0] notify_start_reg;
  reg [1:0] notify_slot;

  always @* begin
    notify_pick = 2'd0;
    notify_any  = 1'b0;
    for (k = ENTRIES - 1; k >= 0; k = k - 1) begin
      notify_slot = notify_start_reg + k[1:0];
      if (state_reg[{1'b0, notify_slot}] == E_DONE) begin
        notify_pick = notify_slot;
        notify_any  = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      notify_start_reg <= 2'd0;
    end else if (notify_go) begin
      notify_start_reg <= notify_pick + 2'd1;
    end
  end

  reg                 qpev_valid_reg;
  reg [`DN_CPL_W-1:0] qpev_data_reg;

  assign notify_go = notify_any & (gap_reg == {GAP_W{1'b0}}) & qperr_room;

  // flush ranges finished this cycle: the last CQE of a range, and a range
  // that is empty or dropped when it is released
  wire               range_finish;
  wire [  QPN_W-1:0] range_finish_qpn;
  wire               empty_finish;
  wire [  QPN_W-1:0] empty_finish_qpn;
  reg  [ENTRIES-1:0] flushed;

  always @* begin
    for (k = 0; k < ENTRIES; k = k + 1) begin
      flushed[k] = state_reg[k] == E_HELD &&
          ((range_finish && qpn_reg[k] == range_finish_qpn) ||
           (empty_finish && qpn_reg[k] == empty_finish_qpn));
    end
  end

  // events leave lowest entry first
  reg  [1:0] event_pick;
  reg        event_any;
  wire       event_go;

  always @* begin
    event_pick = 2'd0;
    event_any  = 1'b0;
    for (k = ENTRIES - 1; k >= 0; k = k - 1) begin
      if (state_reg[k] == E_EVENT) begin
        event_pick = k[1:0];
        event_any  = 1'b1;
      end
    end
  end

  assign event_go = event_any & (~qpev_valid_reg | m_qpev_ready);

  always @(posedge clk) begin
    if (rst) begin
      qpev_valid_reg <= 1'b0;
    end else if (event_go) begin
      qpev_valid_reg <= 1'b1;
    end else if (m_qpev_ready) begin
      qpev_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (event_go) begin
      qpev_data_reg                 <= {`DN_CPL_W{1'b0}};
      qpev_data_reg[`DN_CPL_QPN]    <= qpn_reg[{1'b0, event_pick}];
      qpev_data_reg[`DN_CPL_OPCODE] <= `DN_CPL_OP_EVENT;
      qpev_data_reg[`DN_CPL_STATUS] <= status_reg[event_pick];
    end
  end

  assign m_qpev_valid = qpev_valid_reg;
  assign m_qpev_data  = qpev_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      gap_reg <= {GAP_W{1'b0}};
    end else if (notify_go) begin
      gap_reg <= QPERR_GAP - 1;
    end else if (gap_reg != {GAP_W{1'b0}}) begin
      gap_reg <= gap_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (err_answer) begin
      answer_ok_reg[rsp_tag[1:0]]    <= rsp_status == `DN_CTXS_OK;
      answer_cslot_reg[rsp_tag[1:0]] <= s_cctx_rsp_data[`DN_CTXRSP_CSLOT];
      answer_rcqn_reg[rsp_tag[1:0]]  <= rsp_conn[`DN_QPC_RCQN];
      answer_srqn_reg[rsp_tag[1:0]]  <= rsp_conn[`DN_QPC_SRQN];
      answer_pmtu_reg[rsp_tag[1:0]]  <= rsp_conn[`DN_QPC_PMTU];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (k = 0; k < 2 * ENTRIES; k = k + 1) begin
        state_reg[k] <= E_FREE;
      end
      ring_head_reg   <= 2'd0;
      ring_tail_reg   <= 2'd0;
      qperr_valid_reg <= 1'b0;
    end else begin
      qperr_valid_reg <= notify_go & answer_ok_reg[notify_pick];
      if (err_alloc) begin
        state_reg[err_pick] <= E_ISSUE;
      end
      if (flush_alloc) begin
        state_reg[{1'b1, ring_tail_reg}] <= E_ISSUE;
        ring_tail_reg                    <= ring_tail_reg + 2'd1;
      end
      if (cctx_load) begin
        state_reg[issue_pick] <= E_WAIT;
      end
      if (rsp_take) begin
        if (rsp_status == `DN_CTXS_RETRY) begin
          state_reg[rsp_tag] <= E_ISSUE;
        end else begin
          state_reg[rsp_tag] <= E_DONE;
        end
      end
      if (notify_go) begin
        state_reg[{1'b0, notify_pick}] <= answer_ok_reg[notify_pick] ? E_HELD : E_EVENT;
      end
      for (k = 0; k < ENTRIES; k = k + 1) begin
        if (flushed[k]) begin
          state_reg[k] <= E_EVENT;
        end
      end
      if (event_go) begin
        state_reg[{1'b0, event_pick}] <= E_FREE;
      end
      if (flush_release) begin
        state_reg[{1'b1, ring_head_reg}] <= E_FREE;
        ring_head_reg                    <= ring_head_reg + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (notify_go) begin
      qperr_data_reg[`DN_QPERR_QPN]   <= qpn_reg[{1'b0, notify_pick}];
      qperr_data_reg[`DN_QPERR_CSLOT] <= answer_cslot_reg[notify_pick];
      qperr_data_reg[`DN_QPERR_RCQN]  <= answer_rcqn_reg[notify_pick];
      qperr_data_reg[`DN_QPERR_SRQN]  <= answer_srqn_reg[notify_pick];
      qperr_data_reg[`DN_QPERR_PMTU]  <= answer_pmtu_reg[notify_pick];
    end
  end

  always @(posedge clk) begin
    if (err_alloc) begin
      qpn_reg[err_pick]               <= work[QPN_W-1:0];
      status_reg[err_pick[1:0]]       <= work[QPN_W+:8];
      entry_ticket_reg[err_pick[1:0]] <= work[WORK_W-1-:TICKET_W];
    end
    if (flush_alloc) begin
      qpn_reg[{1'b1, ring_tail_reg}] <= rqfl[`DN_RQFL_QPN];
      ci_reg[ring_tail_reg]          <= rqfl[`DN_RQFL_CI];
      pi_reg[ring_tail_reg]          <= rqfl[`DN_RQFL_PI];
      failed_reg[ring_tail_reg]      <= rqfl[`DN_RQFL_FAILED];
    end
    if (rsp_take && rsp_tag[2]) begin
      cqn_reg[rsp_tag[1:0]]  <= rsp_conn[`DN_QPC_RCQN];
      drop_reg[rsp_tag[1:0]] <= rsp_status != `DN_CTXS_OK;
    end
  end

  assign m_qperr_valid = qperr_valid_reg;
  assign m_qperr_data  = qperr_data_reg;

  // ==========================================================================
  // Flush completions, one receive WQE a cycle
  // ==========================================================================
  reg                  range_valid_reg;
  reg  [    QPN_W-1:0] range_qpn_reg;
  reg  [`DN_CQN_W-1:0] range_cqn_reg;
  reg  [    IDX_W-1:0] range_ci_reg;
  reg  [    IDX_W-1:0] range_pi_reg;
  reg                  range_failed_reg;
  wire                 range_last;

  assign range_last = m_flush_valid & m_flush_ready & (range_ci_reg + 1'b1 == range_pi_reg);
  assign flush_release = (state_reg[{1'b1, ring_head_reg}] == E_DONE) &
      (~range_valid_reg | range_last);

  assign range_finish = range_last;
  assign range_finish_qpn = range_qpn_reg;
  assign empty_finish     = flush_release &
      (drop_reg[ring_head_reg] | (ci_reg[ring_head_reg] == pi_reg[ring_head_reg]));
  assign empty_finish_qpn = qpn_reg[{1'b1, ring_head_reg}];

  always @(posedge clk) begin
    if (rst) begin
      range_valid_reg <= 1'b0;
    end else if (flush_release) begin
      range_valid_reg <= ~drop_reg[ring_head_reg] && ci_reg[ring_head_reg] != pi_reg[ring_head_reg];
    end else if (range_last) begin
      range_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (flush_release) begin
      range_qpn_reg    <= qpn_reg[{1'b1, ring_head_reg}];
      range_cqn_reg    <= cqn_reg[ring_head_reg];
      range_ci_reg     <= ci_reg[ring_head_reg];
      range_pi_reg     <= pi_reg[ring_head_reg];
      range_failed_reg <= failed_reg[ring_head_reg];
    end else if (m_flush_valid && m_flush_ready) begin
      range_ci_reg     <= range_ci_reg + 1'b1;
      range_failed_reg <= 1'b0;
    end
  end

  reg [`DN_CPL_W-1:0] flush_cpl;

  always @* begin
    flush_cpl                 = {`DN_CPL_W{1'b0}};
    flush_cpl[`DN_CPL_QPN]    = range_qpn_reg;
    flush_cpl[`DN_CPL_CQN]    = range_cqn_reg;
    flush_cpl[`DN_CPL_OPCODE] = `DN_CQE_OP_RECV;
    flush_cpl[`DN_CPL_STATUS] = range_failed_reg ? `DN_CQS_LOC_ACCESS_ERR : `DN_CQS_WR_FLUSH_ERR;
    flush_cpl[`DN_CPL_INDEX]  = range_ci_reg;
  end

  assign m_flush_valid = range_valid_reg;
  assign m_flush_data  = flush_cpl;

  // ==========================================================================
  // Responder errors of QPs already in ERROR
  // ==========================================================================
  // Such an error gets no notice, so the responder is told of it on
  // rspknown instead, once no error with an earlier ticket still waits to
  // send its notice or to find its context. The answers wait in a queue of
  // their own, so errors behind them are still taken. An answer for a QP
  // that already waits there is merged into it with the later ticket, which
  // keeps one answer for each QP.
  reg  [      KNOWNS-1:0] known_valid_reg;
  reg  [       QPN_W-1:0] known_qpn_reg                                   [0:KNOWNS-1];
  reg  [    TICKET_W-1:0] known_ticket_reg                                [0:KNOWNS-1];
  reg  [             2:0] known_head_reg;
  reg  [             2:0] known_tail_reg;
  reg  [             3:0] known_count_reg;
  reg  [      KNOWNS-1:0] known_hit;
  reg                     known_waits;
  wire [    TICKET_W-1:0] known_mark = known_ticket_reg[known_head_reg];
  wire                    known_set = e1_valid_reg & e1_rsp_reg & already & ~claim;
  wire                    known_go;
  wire                    known_merge;
  wire                    known_push;

  always @* begin
    for (k = 0; k < KNOWNS; k = k + 1) begin
      known_hit[k] = known_valid_reg[k] && known_qpn_reg[k] == e1_qpn_reg &&
          !(known_go && k[2:0] == known_head_reg);
    end
  end

  always @* begin
    known_waits = (other_valid & earlier(other_work[WORK_W-1-:TICKET_W], known_mark)) |
        (rsp_valid & earlier(rsp_work[WORK_W-1-:TICKET_W], known_mark));
    for (k = 0; k < ENTRIES; k = k + 1) begin
      if ((state_reg[k] == E_ISSUE || state_reg[k] == E_WAIT || state_reg[k] == E_DONE) &&
          earlier(entry_ticket_reg[k], known_mark)) begin
        known_waits = 1'b1;
      end
    end
  end

  assign known_go    = known_valid_reg[known_head_reg] & ~known_waits;
  assign known_merge = known_set & (|known_hit);
  assign known_push  = known_set & ~(|known_hit);
  assign known_room  = (known_count_reg + {3'd0, e1_valid_reg & e1_rsp_reg}) < KNOWNS;

  always @(posedge clk) begin
    if (rst) begin
      known_valid_reg <= {KNOWNS{1'b0}};
      known_head_reg  <= 3'd0;
      known_tail_reg  <= 3'd0;
      known_count_reg <= 4'd0;
      m_known_valid   <= 1'b0;
    end else begin
      m_known_valid   <= known_go;
      known_count_reg <= known_count_reg + {3'd0, known_push} - {3'd0, known_go};
      if (known_go) begin
        known_valid_reg[known_head_reg] <= 1'b0;
        known_head_reg                  <= known_head_reg + 3'd1;
      end
      if (known_push) begin
        known_valid_reg[known_tail_reg] <= 1'b1;
        known_tail_reg                  <= known_tail_reg + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (known_go) begin
      m_known_qpn <= known_qpn_reg[known_head_reg];
    end
    if (known_push) begin
      known_qpn_reg[known_tail_reg]    <= e1_qpn_reg;
      known_ticket_reg[known_tail_reg] <= ticket_reg;
    end
    for (k = 0; k < KNOWNS; k = k + 1) begin
      if (known_merge && known_hit[k]) begin
        known_ticket_reg[k] <= ticket_reg;
      end
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  dn_cqe_event u_event (
      .clk          (clk),
      .rst          (rst),
      .fatal_valid  (dma_fatal & ~fatal_reg),
      .s_cqerr_valid(s_cqerr_valid),
      .s_cqerr_cqn  (s_cqerr_cqn),
      .cqerr_room   (cqerr_room),
      .m_event_valid(m_event_valid),
      .m_event_ready(m_event_ready),
      .m_event_data (m_event_data)
  );

endmodule
