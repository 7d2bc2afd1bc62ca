// ----------------------------------------------------------------------------
// dn_cqe.v
// Completion engine
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_cqe (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [   `DN_CFG_W-1:0] cfg,
    output wire                    init_done,
    output wire [ `DN_NUM_CNT-1:0] cnt_event,
    // slang lint_off unused-port
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `DN_WRNUM_W-1:0] wr_issued,
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-port
    input  wire [ `DN_WRNUM_W-1:0] wr_done,
    input  wire                    s_scpl_valid,
    output wire                    s_scpl_ready,
    input  wire [   `DN_CPL_W-1:0] s_scpl_data,
    input  wire                    s_rcpl_valid,
    output wire                    s_rcpl_ready,
    input  wire [   `DN_CPL_W-1:0] s_rcpl_data,
    input  wire                    s_relerr_valid,
    output wire                    s_relerr_ready,
    input  wire [   `DN_CPL_W-1:0] s_relerr_data,
    input  wire                    s_rsperr_valid,
    output wire                    s_rsperr_ready,
    input  wire [   `DN_CPL_W-1:0] s_rsperr_data,
    input  wire                    s_dmaerr_valid,
    output wire                    s_dmaerr_ready,
    input  wire [`DN_DMAERR_W-1:0] s_dmaerr_data,
    output wire                    fatal,
    input  wire                    s_rqflush_valid,
    output wire                    s_rqflush_ready,
    input  wire [  `DN_RQFL_W-1:0] s_rqflush_data,
    input  wire                    s_cqdb_valid,
    output wire                    s_cqdb_ready,
    input  wire [  `DN_CQDB_W-1:0] s_cqdb_data,
    input  wire                    s_cmd_valid,
    input  wire [   `DN_CMD_W-1:0] s_cmd_data,
    output wire                    cmd_done,
    output wire [             7:0] cmd_status,
    output wire                    m_cctx_valid,
    input  wire                    m_cctx_ready,
    output wire [`DN_CTXREQ_W-1:0] m_cctx_data,
    input  wire                    s_cctx_rsp_valid,
    input  wire [`DN_CTXRSP_W-1:0] s_cctx_rsp_data,
    output wire                    m_cunpin_valid,
    output wire [ `DN_UNPIN_W-1:0] m_cunpin_data,
    output wire                    m_qpst_valid,
    input  wire                    m_qpst_ready,
    output wire [  `DN_QPST_W-1:0] m_qpst_data,
    output wire                    m_qperr_valid,
    output wire [ `DN_QPERR_W-1:0] m_qperr_data,
    input  wire                    qperr_room,
    output wire                    m_rspknown_valid,
    output wire [   `DN_QPN_W-1:0] m_rspknown_data,
    output wire                    m_cqewr_valid,
    input  wire                    m_cqewr_ready,
    output wire [`DN_WRBEAT_W-1:0] m_cqewr_data,
    input  wire                    s_cqewr_rsp_valid,
    // slang lint_off unused-port
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_WRDONE_W-1:0] s_cqewr_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-port
    output wire                    m_vec_valid,
    input  wire                    m_vec_ready,
    output wire [   `DN_VEC_W-1:0] m_vec_data,
    input  wire                    s_vec_rsp_valid,
    input  wire [`DN_VECRSP_W-1:0] s_vec_rsp_data
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam CPL_W = `DN_CPL_W;
  localparam NUM_W = `DN_WRNUM_W;
  localparam HOLD_DEPTH = 16;
  localparam OUT_W = 600;
  localparam OUT_DEPTH = 8;
  localparam [3:0] OUT_ROOM = OUT_DEPTH - 2;

  // The receive commit stage releases an error's pin, so no unpin is sent here
  assign m_cunpin_valid = 1'b0;
  assign m_cunpin_data  = {`DN_UNPIN_W{1'b0}};

  // ==========================================================================
  // Timer ticks
  // ==========================================================================
  reg  [15:0] tick_cycles_reg;
  reg  [15:0] now_tick_reg;
  wire [15:0] tick_length = cfg[`DN_CFG_TIMER_TICK];

  always @(posedge clk) begin
    if (rst) begin
      tick_cycles_reg <= 16'd0;
      now_tick_reg    <= 16'd0;
    end else if (tick_cycles_reg + 16'd1 >= tick_length) begin
      tick_cycles_reg <= 16'd0;
      now_tick_reg    <= now_tick_reg + 16'd1;
    end else begin
      tick_cycles_reg <= tick_cycles_reg + 16'd1;
    end
  end

  // ==========================================================================
  // Completion intake
  // ==========================================================================
  // Each completion records the write number current when it arrives and
  // waits until every write issued before it has its response. The numbers
  // rise in arrival order, so one queue in arrival order loses nothing.
  //
  // The completion of a WQE that failed comes with its error and enters the
  // queue here, ahead of the flushes that the error transition starts. Its
  // source never offers it beside an earlier completion of the same QP. A
  // responder error whose packet took no receive WQE carries opcode 0 and
  // writes no CQE. A QP error event enters last, so it follows the QP's
  // error CQE.
  wire             flush_valid;
  wire             flush_ready;
  wire [CPL_W-1:0] flush_data;
  wire             relerr_open;
  wire             rsperr_open;
  wire             relerr_take;
  wire             rsperr_take;
  wire             rsperr_write;
  wire             qpev_valid;
  wire             qpev_ready;
  wire [CPL_W-1:0] qpev_data;
  wire [      5:0] intake_request;
  wire [      5:0] intake_grant;
  // the grant vector selects, so the index is left unread
  // slang lint_off unused-but-set-net
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      2:0] intake_index;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-net
  wire             intake_valid;
  wire             intake_write;
  wire             hold_ready;
  wire             intake_take;
  wire [CPL_W-1:0] intake_data;

  assign rsperr_write = s_rsperr_data[`DN_CPL_OPCODE] != 8'd0;
  assign intake_request = {
    qpev_valid,
    s_rsperr_valid & rsperr_open,
    s_relerr_valid & relerr_open,
    flush_valid,
    s_rcpl_valid,
    s_scpl_valid
  } & {6{init_done & ~rst}};

  dn_rr_arb #(
      .N(6)
  ) u_intake_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (intake_request),
      .advance    (intake_take),
      .grant      (intake_grant),
      .grant_index(intake_index),
      .grant_valid(intake_valid)
  );

  assign intake_write = ~intake_grant[4] | rsperr_write;
  assign intake_take = intake_valid & (hold_ready | ~intake_write);
  assign s_scpl_ready = intake_grant[0] & hold_ready;
  assign s_rcpl_ready = intake_grant[1] & hold_ready;
  assign flush_ready = intake_grant[2] & hold_ready;
  assign relerr_take = intake_grant[3] & hold_ready;
  assign qpev_ready = intake_grant[5] & hold_ready;
  assign rsperr_take = intake_grant[4] & (hold_ready | ~rsperr_write);
  assign s_relerr_ready = relerr_take;
  assign s_rsperr_ready = rsperr_take;

  assign intake_data    = intake_grant[0] ? s_scpl_data : intake_grant[1] ? s_rcpl_data :
      intake_grant[3] ? s_relerr_data : intake_grant[4] ? s_rsperr_data :
      intake_grant[5] ? qpev_data : flush_data;

  wire                   hold_valid;
  wire [NUM_W+CPL_W-1:0] hold_head;
  wire                   hold_pop;
  wire [      NUM_W-1:0] hold_margin;

  dn_fifo #(
      .WIDTH(NUM_W + CPL_W),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .clk    (clk),
      .rst    (rst),
      .s_valid(intake_take & intake_write),
      .s_ready(hold_ready),
      .s_data ({wr_issued, intake_data}),
      .m_valid(hold_valid),
      .m_ready(hold_pop),
      .m_data (hold_head),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  assign hold_margin = wr_done - hold_head[CPL_W+:NUM_W];

  // ==========================================================================
  // Commands
  // ==========================================================================
  reg cmd_pending_reg;
  reg [`DN_CMD_W-1:0] cmd_data_reg;
  reg reject_reg;
  wire cmd_ready;
  wire table_done;
  wire [7:0] table_status;
  wire qp_cmd_done;
  wire [31:0] cmd_arg0 = s_cmd_data[`DN_CMD_ARG0];
  wire             cmd_mine = s_cmd_valid && (s_cmd_data[`DN_CMD_OP] == `DN_CMD_CQ_CREATE ||
      s_cmd_data[`DN_CMD_OP] == `DN_CMD_CQ_DESTROY);

  always @(posedge clk) begin
    if (rst) begin
      cmd_pending_reg <= 1'b0;
      reject_reg      <= 1'b0;
    end else begin
      reject_reg <= cmd_mine && cmd_arg0 >= `DN_NUM_CQ;
      if (cmd_mine && cmd_arg0 < `DN_NUM_CQ) begin
        cmd_pending_reg <= 1'b1;
      end else if (cmd_ready) begin
        cmd_pending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_mine) begin
      cmd_data_reg <= s_cmd_data;
    end
  end

  // QP_CREATE and QP_MODIFY are answered by the error unit with status 0
  assign cmd_done   = table_done | reject_reg | qp_cmd_done;
  assign cmd_status = reject_reg ? `DN_CMDS_BAD_ARG : table_done ? table_status : `DN_CMDS_OK;

  // ==========================================================================
  // CQ table
  // ==========================================================================
  wire                 table_init_done;
  wire                 out_valid;
  wire [    OUT_W-1:0] out_data;
  wire [          3:0] out_count;
  wire                 cqerr_valid;
  wire [`DN_CQN_W-1:0] cqerr_cqn;
  wire                 cqerr_room;
  wire                 overflow;

  dn_cqe_table u_table (
      .clk          (clk),
      .rst          (rst),
      .init_done    (table_init_done),
      .now_tick     (now_tick_reg),
      .s_alloc_valid(hold_valid & ~hold_margin[NUM_W-1]),
      .s_alloc_ready(hold_pop),
      .s_alloc_data (hold_head[CPL_W-1:0]),
      .s_cqdb_valid (s_cqdb_valid),
      .s_cqdb_ready (s_cqdb_ready),
      .s_cqdb_data  (s_cqdb_data),
      .s_cmd_valid  (cmd_pending_reg),
      .s_cmd_ready  (cmd_ready),
      .s_cmd_data   (cmd_data_reg),
      .cmd_done     (table_done),
      .cmd_status   (table_status),
      .out_room     (out_count < OUT_ROOM),
      .event_room   (cqerr_room),
      .m_out_valid  (out_valid),
      .m_out_data   (out_data),
      .m_cqerr_valid(cqerr_valid),
      .m_cqerr_cqn  (cqerr_cqn),
      .overflow     (overflow)
  );

  // ==========================================================================
  // Writes
  // ==========================================================================
  wire             queued_valid;
  wire             queued_ready;
  wire [OUT_W-1:0] queued;
  wire             event_valid;
  wire             event_ready;
  wire [     39:0] event_data;
  wire             cqe_written;
  wire             interrupt_sent;

  dn_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(out_valid),
      // room is checked before each table operation
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (out_data),
      .m_valid(queued_valid),
      .m_ready(queued_ready),
      .m_data (queued),
      .count  (out_count)
  );

  dn_cqe_write u_write (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .s_cqe_valid      (queued_valid),
      .s_cqe_ready      (queued_ready),
      .s_cqe_data       (queued),
      .s_event_valid    (event_valid),
      .s_event_ready    (event_ready),
      .s_event_data     (event_data),
      .m_cqewr_valid    (m_cqewr_valid),
      .m_cqewr_ready    (m_cqewr_ready),
      .m_cqewr_data     (m_cqewr_data),
      .s_cqewr_rsp_valid(s_cqewr_rsp_valid),
      .m_vec_valid      (m_vec_valid),
      .m_vec_ready      (m_vec_ready),
      .m_vec_data       (m_vec_data),
      .s_vec_rsp_valid  (s_vec_rsp_valid),
      .s_vec_rsp_data   (s_vec_rsp_data),
      .cqe_written      (cqe_written),
      .interrupt_sent   (interrupt_sent)
  );

  // ==========================================================================
  // Errors, flushes and events
  // ==========================================================================
  wire error_init_done;

  dn_cqe_error u_error (
      .clk             (clk),
      .rst             (rst),
      .init_done       (error_init_done),
      .relerr_open     (relerr_open),
      .rsperr_open     (rsperr_open),
      .relerr_take     (relerr_take),
      .s_relerr_data   (s_relerr_data),
      .rsperr_take     (rsperr_take),
      .s_rsperr_data   (s_rsperr_data),
      .s_dmaerr_valid  (s_dmaerr_valid),
      .s_dmaerr_ready  (s_dmaerr_ready),
      .s_dmaerr_data   (s_dmaerr_data),
      .fatal           (fatal),
      .s_rqflush_valid (s_rqflush_valid),
      .s_rqflush_ready (s_rqflush_ready),
      .s_rqflush_data  (s_rqflush_data),
      .s_cmd_valid     (s_cmd_valid),
      .s_cmd_data      (s_cmd_data),
      .cmd_done        (qp_cmd_done),
      .s_cqerr_valid   (cqerr_valid),
      .s_cqerr_cqn     (cqerr_cqn),
      .cqerr_room      (cqerr_room),
      .m_cctx_valid    (m_cctx_valid),
      .m_cctx_ready    (m_cctx_ready),
      .m_cctx_data     (m_cctx_data),
      .s_cctx_rsp_valid(s_cctx_rsp_valid),
      .s_cctx_rsp_data (s_cctx_rsp_data),
      .m_qpst_valid    (m_qpst_valid),
      .m_qpst_ready    (m_qpst_ready),
      .m_qpst_data     (m_qpst_data),
      .m_qperr_valid   (m_qperr_valid),
      .m_qperr_data    (m_qperr_data),
      .qperr_room      (qperr_room),
      .m_known_valid   (m_rspknown_valid),
      .m_known_qpn     (m_rspknown_data),
      .m_flush_valid   (flush_valid),
      .m_flush_ready   (flush_ready),
      .m_flush_data    (flush_data),
      .m_qpev_valid    (qpev_valid),
      .m_qpev_ready    (qpev_ready),
      .m_qpev_data     (qpev_data),
      .m_event_valid   (event_valid),
      .m_event_ready   (event_ready),
      .m_event_data    (event_data)
  );

  assign init_done = table_init_done & error_init_done;

  // ==========================================================================
  // Counters
  // ==========================================================================
  reg [`DN_NUM_CNT-1:0] cnt_bits;

  always @* begin
    cnt_bits                      = {`DN_NUM_CNT{1'b0}};
    cnt_bits[`DN_CNT_CQ_OVERFLOW] = overflow;
    cnt_bits[`DN_CNT_CQE]         = cqe_written;
    cnt_bits[`DN_CNT_INTERRUPT]   = interrupt_sent;
  end

  assign cnt_event = cnt_bits;

endmodule
