// ----------------------------------------------------------------------------
// dn_db.v
// Doorbell and send-queue manager
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_db (
    input  wire                    clk,
    input  wire                    rst,
    // the unit has no configuration
    // slang lint_off unused-port
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-port
    output wire                    init_done,
    input  wire                    s_dbell_valid,
    output wire                    s_dbell_ready,
    input  wire [ `DN_DBELL_W-1:0] s_dbell_data,
    output wire                    m_act_valid,
    input  wire                    m_act_ready,
    output wire [   `DN_ACT_W-1:0] m_act_data,
    input  wire                    s_actreq_valid,
    output wire                    s_actreq_ready,
    input  wire [`DN_ACTREQ_W-1:0] s_actreq_data,
    input  wire                    s_rqpi_valid,
    output wire                    s_rqpi_ready,
    input  wire [ `DN_PIREQ_W-1:0] s_rqpi_data,
    output wire                    m_rqpi_rsp_valid,
    output wire [ `DN_PIRSP_W-1:0] m_rqpi_rsp_data,
    output wire                    m_rqflush_valid,
    input  wire                    m_rqflush_ready,
    output wire [  `DN_RQFL_W-1:0] m_rqflush_data,
    input  wire                    s_rqnote_valid,
    output wire                    s_rqnote_ready,
    input  wire [`DN_RQNOTE_W-1:0] s_rqnote_data,
    input  wire                    s_qperr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `DN_QPERR_W-1:0] s_qperr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                    qperr_room,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                    s_cmd_valid,
    input  wire [   `DN_CMD_W-1:0] s_cmd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                    cmd_done,
    output wire [             7:0] cmd_status,
    input  wire                    qpc_cmd_done,
    input  wire [             7:0] qpc_cmd_status,
    input  wire                    resp_cmd_done,
    input  wire [             7:0] resp_cmd_status
);

  localparam QPN_W = `DN_QPN_W;
  localparam ERR_SET_DEPTH = 4;

  // ==========================================================================
  // Commands
  // ==========================================================================
  // QP_CREATE resets the send and receive indices and clears the active bit,
  // SRQ_CREATE resets the SRQ's indices; other commands are not for this unit.
  // The reset waits for the unit that owns the object, the context cache or
  // the responder, and is skipped when that unit refuses the create.
  wire             cmd_qp_create;
  wire             cmd_srq_create;
  wire             cmd_in_range;
  wire [     31:0] cmd_arg0;
  reg              sq_create_pending_reg;
  reg              rq_create_pending_reg;
  reg              rq_create_srq_reg;
  reg  [QPN_W-1:0] create_qn_reg;
  reg              owner_wait_reg;
  reg              waiting_reg;
  reg              done_reg;
  reg  [      7:0] status_reg;
  wire             sq_create_ready;
  wire             rq_create_ready;
  wire             sq_create_idle;
  wire             rq_create_idle;

  assign cmd_arg0       = s_cmd_data[`DN_CMD_ARG0];
  assign cmd_qp_create  = s_cmd_valid && s_cmd_data[`DN_CMD_OP] == `DN_CMD_QP_CREATE;
  assign cmd_srq_create = s_cmd_valid && s_cmd_data[`DN_CMD_OP] == `DN_CMD_SRQ_CREATE;
  assign cmd_in_range   = cmd_qp_create ? (cmd_arg0 < `DN_NUM_QP) : (cmd_arg0 < `DN_NUM_SRQ);

  wire       owner_done = rq_create_srq_reg ? resp_cmd_done : qpc_cmd_done;
  wire [7:0] owner_status = rq_create_srq_reg ? resp_cmd_status : qpc_cmd_status;

  always @(posedge clk) begin
    if (rst) begin
      sq_create_pending_reg <= 1'b0;
      rq_create_pending_reg <= 1'b0;
      owner_wait_reg        <= 1'b0;
      waiting_reg           <= 1'b0;
      done_reg              <= 1'b0;
      status_reg            <= 8'd0;
    end else begin
      done_reg <= 1'b0;
      if ((cmd_qp_create || cmd_srq_create) && !cmd_in_range) begin
        done_reg   <= 1'b1;
        status_reg <= `DN_CMDS_BAD_ARG;
      end else if (cmd_qp_create || cmd_srq_create) begin
        owner_wait_reg <= 1'b1;
        status_reg     <= `DN_CMDS_OK;
      end else if (owner_wait_reg) begin
        if (owner_done) begin
          owner_wait_reg        <= 1'b0;
          sq_create_pending_reg <= !rq_create_srq_reg && owner_status == `DN_CMDS_OK;
          rq_create_pending_reg <= owner_status == `DN_CMDS_OK;
          waiting_reg           <= owner_status == `DN_CMDS_OK;
          done_reg              <= owner_status != `DN_CMDS_OK;
        end
      end else begin
        if (sq_create_ready) begin
          sq_create_pending_reg <= 1'b0;
        end
        if (rq_create_ready) begin
          rq_create_pending_reg <= 1'b0;
        end
        if (waiting_reg && !sq_create_pending_reg && !rq_create_pending_reg &&
            sq_create_idle && rq_create_idle) begin
          waiting_reg <= 1'b0;
          done_reg    <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_qp_create || cmd_srq_create) begin
      rq_create_srq_reg <= cmd_srq_create;
      create_qn_reg     <= cmd_arg0[QPN_W-1:0];
    end
  end

  assign cmd_done   = done_reg;
  assign cmd_status = status_reg;

  // ==========================================================================
  // QP state changes
  // ==========================================================================
  // QP_MODIFY is answered by the context cache alone. Its new state reaches
  // the fetch bits only once the cache has answered it, because a visit of
  // the QP that is answered after its fetch bit is set must already see the
  // new state. The cache writes the state on success and also when the
  // reload met a host memory error, so both answers set the bits. A QP
  // fetches in RTS, and in ERROR to flush.
  wire [`DN_QPS_W-1:0] modify_state;
  wire             cmd_qp_modify;
  // only the state bits are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     31:0] cmd_arg1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             mode_ready;
  wire             err_set_valid;
  reg              modify_wait_reg;
  reg              mode_pending_reg;
  reg  [QPN_W-1:0] modify_qpn_reg;
  reg              modify_fetch_reg;

  wire             state_written = qpc_cmd_status == `DN_CMDS_OK ||
                                   qpc_cmd_status == `DN_CMDS_HOST_ERR;

  assign cmd_arg1      = s_cmd_data[`DN_CMD_ARG1];
  assign modify_state  = cmd_arg1[`DN_QPS_W-1:0];
  assign cmd_qp_modify = s_cmd_valid && s_cmd_data[`DN_CMD_OP] == `DN_CMD_QP_MODIFY &&
                         cmd_arg0 < `DN_NUM_QP;

  always @(posedge clk) begin
    if (rst) begin
      modify_wait_reg  <= 1'b0;
      mode_pending_reg <= 1'b0;
    end else begin
      if (cmd_qp_modify) begin
        modify_wait_reg <= 1'b1;
      end else if (qpc_cmd_done) begin
        modify_wait_reg <= 1'b0;
      end
      if (modify_wait_reg && qpc_cmd_done && state_written) begin
        mode_pending_reg <= 1'b1;
      end else if (mode_ready && !err_set_valid) begin
        mode_pending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_qp_modify) begin
      modify_qpn_reg   <= cmd_arg0[QPN_W-1:0];
      modify_fetch_reg <= (modify_state == `DN_QPS_RTS) || (modify_state == `DN_QPS_ERROR);
    end
  end

  // ==========================================================================
  // Doorbell dispatch
  // ==========================================================================
  wire [1:0] dbell_kind;
  wire       dbell_sq;
  wire       dbell_rq;
  wire       sq_ready;
  wire       rq_ready;

  assign dbell_kind    = s_dbell_data[`DN_DBELL_KIND];
  assign dbell_sq      = (dbell_kind == `DN_DBK_SQ);
  assign dbell_rq      = (dbell_kind == `DN_DBK_RQ) || (dbell_kind == `DN_DBK_SRQ);
  // The kind is decoded only under valid, because the data is not held
  // known while the channel is idle.
  assign s_dbell_ready = s_dbell_valid & (dbell_sq ? sq_ready : dbell_rq ? rq_ready :
                                          (init_done & ~rst));

  // ==========================================================================
  // Fetch and active bits of a QP that enters ERROR
  // ==========================================================================
  // An error leaves the fetch bit of the QP's old state, so send WQEs rung
  // in INIT or RTR would wait for the next doorbell. The error notice sets
  // both bits as a modify to ERROR does, ahead of a modify's answer, and the
  // visit then finds the QP in ERROR and flushes them. The fetch bit keeps a
  // clear request of a visit that read the old state from undoing the set.
  // The completion engine sends a notice only while the queue has room.
  wire             sq_init_done;
  wire             rq_init_done;
  wire [QPN_W-1:0] err_set_qpn;
  wire             mode_valid;
  wire [QPN_W-1:0] mode_qpn;
  wire             mode_fetch;

  dn_fifo #(
      .WIDTH(QPN_W),
      .DEPTH(ERR_SET_DEPTH)
  ) u_err_set_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_qperr_valid & sq_init_done),
      .s_ready(qperr_room),
      .s_data (s_qperr_data[`DN_QPERR_QPN]),
      .m_valid(err_set_valid),
      .m_ready(mode_ready),
      .m_data (err_set_qpn),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  assign mode_valid = err_set_valid | mode_pending_reg;
  assign mode_qpn   = err_set_valid ? err_set_qpn : modify_qpn_reg;
  assign mode_fetch = err_set_valid | modify_fetch_reg;

  // ==========================================================================
  // Send queues and active bits
  // ==========================================================================
  dn_db_sq u_sq (
      .clk           (clk),
      .rst           (rst),
      .init_done     (sq_init_done),
      .s_sq_valid    (s_dbell_valid & dbell_sq),
      .s_sq_ready    (sq_ready),
      .s_sq_qpn      (s_dbell_data[`DN_DBELL_QN]),
      .s_sq_pi       (s_dbell_data[`DN_DBELL_PI]),
      .s_create_valid(sq_create_pending_reg),
      .s_create_ready(sq_create_ready),
      .s_create_qpn  (create_qn_reg),
      .create_idle   (sq_create_idle),
      .s_mode_valid  (mode_valid),
      .s_mode_ready  (mode_ready),
      .s_mode_qpn    (mode_qpn),
      .s_mode_fetch  (mode_fetch),
      .m_act_valid   (m_act_valid),
      .m_act_ready   (m_act_ready),
      .m_act_data    (m_act_data),
      .s_actreq_valid(s_actreq_valid),
      .s_actreq_ready(s_actreq_ready),
      .s_actreq_data (s_actreq_data)
  );

  // ==========================================================================
  // Receive queues and SRQs
  // ==========================================================================
  dn_db_rq u_rq (
      .clk             (clk),
      .rst             (rst),
      .init_done       (rq_init_done),
      .s_rqpi_valid    (s_rqpi_valid),
      .s_rqpi_ready    (s_rqpi_ready),
      .s_rqpi_data     (s_rqpi_data),
      .m_rqpi_rsp_valid(m_rqpi_rsp_valid),
      .m_rqpi_rsp_data (m_rqpi_rsp_data),
      .s_db_valid      (s_dbell_valid & dbell_rq),
      .s_db_ready      (rq_ready),
      .s_db_srq        (dbell_kind == `DN_DBK_SRQ),
      .s_db_qn         (s_dbell_data[`DN_DBELL_QN]),
      .s_db_pi         (s_dbell_data[`DN_DBELL_PI]),
      .s_note_valid    (s_rqnote_valid),
      .s_note_ready    (s_rqnote_ready),
      .s_note_data     (s_rqnote_data),
      .s_create_valid  (rq_create_pending_reg),
      .s_create_ready  (rq_create_ready),
      .s_create_srq    (rq_create_srq_reg),
      .s_create_qn     (create_qn_reg),
      .create_idle     (rq_create_idle),
      .m_rqflush_valid (m_rqflush_valid),
      .m_rqflush_ready (m_rqflush_ready),
      .m_rqflush_data  (m_rqflush_data)
  );

  assign init_done = sq_init_done & rq_init_done;

endmodule
