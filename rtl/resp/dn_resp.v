// ----------------------------------------------------------------------------
// dn_resp.v
// Responder placement, resource ring and response jobs
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp #(
    // atomics are not executed by this build of the responder
    // slang lint_off unused-parameter
    /* verilator lint_off UNUSEDPARAM */
    parameter ATOMIC_EN = `DN_ATOMIC_EN,
    /* verilator lint_on UNUSEDPARAM */
    // slang lint_on unused-parameter
    parameter SRQ_EN    = `DN_SRQ_EN
) (
    input  wire                 clk,
    input  wire                 rst,
    // only the resource ring base is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                 init_done,

    // commands
    input  wire                 s_cmd_valid,
    // the SRQ commands use the first four arguments
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_CMD_W-1:0] s_cmd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                  cmd_done,
    output reg  [          7:0] cmd_status,

    // committed requests and response events
    input  wire                   s_rxreq_valid,
    output wire                   s_rxreq_ready,
    input  wire [`DN_RXPKT_W-1:0] s_rxreq_data,
    input  wire                   s_rspev_valid,
    output wire                   s_rspev_ready,
    input  wire [`DN_RSPEV_W-1:0] s_rspev_data,

    // RX buffer rows and release
    output wire                    m_rxrd_resp_valid,
    input  wire                    m_rxrd_resp_ready,
    output wire [  `DN_RXRD_W-1:0] m_rxrd_resp_data,
    input  wire                    s_rxrd_resp_rsp_valid,
    input  wire [  `DN_DATA_W-1:0] s_rxrd_resp_rsp_data,
    output wire                    m_rxdone_resp_valid,
    output reg  [`DN_RXDONE_W-1:0] m_rxdone_resp_data,

    // connection segment, fixed latency 2
    output wire                      m_rconn_valid,
    input  wire                      m_rconn_ready,
    output wire [ `DN_SLOTREQ_W-1:0] m_rconn_data,
    input  wire                      s_rconn_rsp_valid,
    input  wire [`DN_QPC_CONN_W-1:0] s_rconn_rsp_data,

    // key checks
    output wire                  m_pkey_valid,
    input  wire                  m_pkey_ready,
    output wire [`DN_KREQ_W-1:0] m_pkey_data,
    input  wire                  s_pkey_rsp_valid,
    input  wire [`DN_KRSP_W-1:0] s_pkey_rsp_data,

    // host reads
    output wire                   m_rsprd_valid,
    input  wire                   m_rsprd_ready,
    output wire [`DN_RDREQ_W-1:0] m_rsprd_data,
    input  wire                   s_rsprd_rsp_valid,
    // every read is one beat, so the beat number and last flag carry nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_RDDAT_W-1:0] s_rsprd_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // host writes
    output wire                    m_rspwr_valid,
    input  wire                    m_rspwr_ready,
    output wire [`DN_WRBEAT_W-1:0] m_rspwr_data,
    // write completion is tracked by the write numbers
    // slang lint_off unused-port
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                    s_rspwr_rsp_valid,
    input  wire [`DN_WRDONE_W-1:0] s_rspwr_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-port
    input  wire [ `DN_WRNUM_W-1:0] wr_issued,
    input  wire [ `DN_WRNUM_W-1:0] wr_done,

    // pin release
    output wire                   m_punpin_valid,
    output reg  [`DN_UNPIN_W-1:0] m_punpin_data,

    // QP error notice
    // work is dropped by QPN, the slot is not needed
    input wire                   s_qperr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DN_QPERR_W-1:0] s_qperr_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // response jobs
    output wire                    m_rjob_valid,
    input  wire                    m_rjob_ready,
    output wire [  `DN_RJOB_W-1:0] m_rjob_data,
    // Jobs leave in PSN order from one queue, so the hand-over notice carries
    // nothing the responder has to wait for.
    // slang lint_off unused-port
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                    s_rjdone_valid,
    input  wire [`DN_RJDONE_W-1:0] s_rjdone_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-port

    // completions and errors
    output wire                 m_rcpl_valid,
    input  wire                 m_rcpl_ready,
    output wire [`DN_CPL_W-1:0] m_rcpl_data,
    output wire                 m_rsperr_valid,
    input  wire                 m_rsperr_ready,
    output wire [`DN_CPL_W-1:0] m_rsperr_data
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam SEQ_W = `DN_WRNUM_W;
  localparam RRE_LINES = `DN_RRE_CACHE;
  localparam RRE_LINE_W = 9;
  localparam RRE_TAG_W = `DN_QPN_W - 5;
  localparam JOB_DEPTH = 16;
  localparam RRE_USED_LOW = 64;
  localparam RRE_USED_W = `DN_RRE_W - RRE_USED_LOW;
  localparam CACHE_W = RRE_USED_W + RRE_TAG_W;
  localparam ERR_SLOTS = 8;
  localparam DRAIN_W = 6;
  localparam SRQ_ADDR_W = `DN_HADDR_W - 6;
  localparam SRQ_ENTRY_W = SRQ_ADDR_W + 4;

  localparam ERROR_NONE = 2'd0;
  localparam ERROR_LENGTH = 2'd1;
  localparam ERROR_ACCESS = 2'd2;

  localparam JOB_READY = 2'd0;
  localparam JOB_CHECK = 2'd1;
  localparam JOB_FETCH = 2'd2;
  localparam JOB_AWAIT = 2'd3;

  localparam FETCH_WQE = 1'b0;
  localparam FETCH_RING = 1'b1;

  assign init_done = 1'b1;

  // ==========================================================================
  // Outputs held low in reset
  // ==========================================================================
  wire rxrd_resp_valid_out;
  wire rconn_valid_out;
  wire pkey_valid_out;
  wire rsprd_valid_out;
  wire rspwr_valid_out;
  wire rjob_valid_out;
  wire rcpl_valid_out;
  wire rsperr_valid_out;
  reg  rxdone_valid_reg;
  reg  punpin_valid_reg;

  assign m_rxrd_resp_valid   = rxrd_resp_valid_out & ~rst;
  assign m_rconn_valid       = rconn_valid_out & ~rst;
  assign m_pkey_valid        = pkey_valid_out & ~rst;
  assign m_rsprd_valid       = rsprd_valid_out & ~rst;
  assign m_rspwr_valid       = rspwr_valid_out & ~rst;
  assign m_rjob_valid        = rjob_valid_out & ~rst;
  assign m_rcpl_valid        = rcpl_valid_out & ~rst;
  assign m_rsperr_valid      = rsperr_valid_out & ~rst;
  assign m_rxdone_resp_valid = rxdone_valid_reg & ~rst;
  assign m_punpin_valid      = punpin_valid_reg & ~rst;

  // ==========================================================================
  // Commands: shared receive queue table
  // ==========================================================================
  wire [`DN_CMD_OP_W-1:0] cmd_op = s_cmd_data[`DN_CMD_OP];
  // SRQN, log size and the ring base above its 64-byte alignment
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] cmd_arg0 = s_cmd_data[`DN_CMD_ARG0];
  wire [31:0] cmd_arg1 = s_cmd_data[`DN_CMD_ARG1];
  wire [31:0] cmd_arg3 = s_cmd_data[`DN_CMD_ARG3];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`DN_SRQN_W-1:0] cmd_srqn = cmd_arg0[`DN_SRQN_W-1:0];
  wire [3:0] cmd_log = cmd_arg3[3:0];
  wire srq_command = (cmd_op == `DN_CMD_SRQ_CREATE) | (cmd_op == `DN_CMD_SRQ_DESTROY);
  wire srq_create = s_cmd_valid & (cmd_op == `DN_CMD_SRQ_CREATE) & (SRQ_EN != 0);

  always @(posedge clk) begin
    if (rst) begin
      cmd_done   <= 1'b0;
      cmd_status <= `DN_CMDS_OK;
    end else begin
      cmd_done   <= s_cmd_valid;
      cmd_status <= (s_cmd_valid & srq_command & (SRQ_EN == 0)) ? `DN_CMDS_BAD_OP : `DN_CMDS_OK;
    end
  end

  wire                   srq_read;
  wire [ `DN_SRQN_W-1:0] srq_number;
  wire [SRQ_ENTRY_W-1:0] srq_entry;

  dn_ram_1r1w #(
      .DEPTH(`DN_NUM_SRQ),
      .WIDTH(SRQ_ENTRY_W)
  ) u_srq_table (
      .clk    (clk),
      .wr_en  (srq_create),
      .wr_addr(cmd_srqn),
      .wr_data({cmd_log, s_cmd_data[`DN_CMD_ARG2], cmd_arg1[31:6]}),
      .rd_en  (srq_read),
      .rd_addr(srq_number),
      .rd_data(srq_entry)
  );

  // ==========================================================================
  // Request intake
  // ==========================================================================
  wire                   request_valid;
  wire [`DN_RXPKT_W-1:0] request;
  wire                   request_pop;

  dn_fifo #(
      .WIDTH(`DN_RXPKT_W),
      .DEPTH(8)
  ) u_request_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_rxreq_valid),
      .s_ready(s_rxreq_ready),
      .s_data (s_rxreq_data),
      .m_valid(request_valid),
      .m_ready(request_pop),
      .m_data (request),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // requests taken and requests released, in commit order
  reg [SEQ_W-1:0] received_reg;
  reg [SEQ_W-1:0] placed_reg;

  always @(posedge clk) begin
    if (rst) begin
      received_reg <= {SEQ_W{1'b0}};
    end else if (s_rxreq_valid & s_rxreq_ready) begin
      received_reg <= received_reg + 1'b1;
    end
  end

  wire [7:0] op = request[`DN_RXPKT_OPCODE];
  wire op_send = (op <= `DN_OP_SEND_ONLY_IMM);
  wire op_send_imm = (op == `DN_OP_SEND_LAST_IMM) | (op == `DN_OP_SEND_ONLY_IMM);
  wire op_write_imm = (op == `DN_OP_WRITE_LAST_IMM) | (op == `DN_OP_WRITE_ONLY_IMM);
  wire op_read = (op == `DN_OP_READ_REQ);
  wire is_new = (request[`DN_RXPKT_CLASS] == `DN_RXC_NEW);
  wire [12:0] payload = request[`DN_RXPKT_PAYLOAD_LEN];
  wire [`DN_QPN_W-1:0] request_qpn = request[`DN_RXPKT_QPN];

  // ==========================================================================
  // QPs whose work is dropped
  // ==========================================================================
  // A QP enters on a local error at release or on a QP error notice. A local
  // entry stays until the error notice, so nothing more of the QP is placed
  // while the error travels. After the notice the entry drains: it leaves once
  // every request taken before the notice is released and the commit stage's
  // output queue has had time to empty.
  reg [ERR_SLOTS-1:0] err_valid_reg;
  reg [ERR_SLOTS-1:0] err_local_reg;
  reg [`DN_QPN_W-1:0] err_qpn_reg[0:ERR_SLOTS-1];
  reg [SEQ_W-1:0] err_mark_reg[0:ERR_SLOTS-1];
  reg [DRAIN_W-1:0] err_drain_reg[0:ERR_SLOTS-1];

  wire [`DN_QPN_W-1:0] event_qpn;
  wire [`DN_QPN_W-1:0] hold_qpn;
  wire [`DN_QPN_W-1:0] error_qpn = s_qperr_data[`DN_QPERR_QPN];
  reg [ERR_SLOTS-1:0] err_request_hit;
  reg [ERR_SLOTS-1:0] err_event_hit;
  reg [ERR_SLOTS-1:0] err_hold_hit;
  reg [ERR_SLOTS-1:0] err_notice_hit;
  reg [ERR_SLOTS-1:0] err_retire;
  integer slot;

  always @* begin
    for (slot = 0; slot < ERR_SLOTS; slot = slot + 1) begin
      err_request_hit[slot] = err_valid_reg[slot] & (err_qpn_reg[slot] == request_qpn);
      err_event_hit[slot] = err_valid_reg[slot] & (err_qpn_reg[slot] == event_qpn);
      err_hold_hit[slot] = err_valid_reg[slot] & (err_qpn_reg[slot] == hold_qpn);
      err_notice_hit[slot] = err_valid_reg[slot] & (err_qpn_reg[slot] == error_qpn);
      err_retire[slot]      = err_valid_reg[slot] & ~err_local_reg[slot] &
                              (err_drain_reg[slot] == {DRAIN_W{1'b0}}) &
                              ~placed_lag(placed_reg, err_mark_reg[slot]);
    end
  end

  function placed_lag;
    input [SEQ_W-1:0] placed;
    input [SEQ_W-1:0] mark;
    reg [SEQ_W-1:0] difference;
    begin
      difference = placed - mark;
      placed_lag = difference[SEQ_W-1];
    end
  endfunction

  wire                 request_dropped = |err_request_hit;
  wire                 event_errored = |err_event_hit;
  wire                 hold_errored = |err_hold_hit;
  wire                 notice_known = |err_notice_hit;

  // first free entry
  reg  [ERR_SLOTS-1:0] err_free_first;
  reg                  err_free_found;

  always @* begin
    err_free_first = {ERR_SLOTS{1'b0}};
    err_free_found = 1'b0;
    for (slot = 0; slot < ERR_SLOTS; slot = slot + 1) begin
      if (!err_valid_reg[slot] && !err_free_found) begin
        err_free_first[slot] = 1'b1;
        err_free_found       = 1'b1;
      end
    end
  end

  wire release_fire;
  wire release_local_error;
  wire error_enter = release_fire & release_local_error & ~request_dropped;
  wire notice_enter = s_qperr_valid & ~notice_known & ~error_enter;

  always @(posedge clk) begin
    if (rst) begin
      err_valid_reg <= {ERR_SLOTS{1'b0}};
      err_local_reg <= {ERR_SLOTS{1'b0}};
    end else begin
      for (slot = 0; slot < ERR_SLOTS; slot = slot + 1) begin
        if (err_retire[slot]) begin
          err_valid_reg[slot] <= 1'b0;
        end
        if (s_qperr_valid & err_notice_hit[slot]) begin
          err_local_reg[slot] <= 1'b0;
        end
        if ((error_enter | notice_enter) & err_free_first[slot]) begin
          err_valid_reg[slot] <= 1'b1;
          err_local_reg[slot] <= error_enter;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < ERR_SLOTS; slot = slot + 1) begin
      if (s_qperr_valid & (err_notice_hit[slot] | (notice_enter & err_free_first[slot]))) begin
        err_mark_reg[slot]  <= received_reg;
        err_drain_reg[slot] <= {DRAIN_W{1'b1}};
      end else if (err_drain_reg[slot] != {DRAIN_W{1'b0}}) begin
        err_drain_reg[slot] <= err_drain_reg[slot] - 1'b1;
      end
      if (error_enter & err_free_first[slot]) begin
        err_qpn_reg[slot] <= request_qpn;
      end else if (notice_enter & err_free_first[slot]) begin
        err_qpn_reg[slot] <= error_qpn;
      end
    end
  end

  // ==========================================================================
  // Placement
  // ==========================================================================
  wire                    fetch_valid;
  wire                    fetch_ready;
  wire [ `DN_HADDR_W-1:7] fetch_line;
  wire                    fetch_rsp_valid;
  wire                    piece_valid;
  wire                    piece_ready;
  wire [`DN_RX_PID_W-1:0] piece_pid;
  wire [            12:0] piece_source;
  wire [ `DN_HADDR_W-1:0] piece_address;
  wire [            12:0] piece_length;
  wire                    ring_write;
  wire                    ring_ready;
  wire                    release_valid;
  wire                    release_ready;
  wire                    release_dropped;
  wire [             1:0] release_error;
  wire [   `DN_CQN_W-1:0] release_cqn;
  wire                    beat_valid;
  wire                    beat_ready;
  wire [`DN_WRBEAT_W-1:0] beat_data;

  dn_resp_place #(
      .SRQ_EN(SRQ_EN)
  ) u_place (
      .clk              (clk),
      .rst              (rst),
      .s_request_valid  (request_valid),
      .s_request_data   (request),
      .s_request_drop   (request_dropped),
      .m_rconn_valid    (rconn_valid_out),
      .m_rconn_ready    (m_rconn_ready),
      .m_rconn_data     (m_rconn_data),
      .s_rconn_rsp_valid(s_rconn_rsp_valid),
      .s_rconn_rsp_data (s_rconn_rsp_data),
      .srq_read         (srq_read),
      .srq_number       (srq_number),
      .srq_base         (srq_entry[SRQ_ADDR_W-1:0]),
      .srq_log          (srq_entry[SRQ_ENTRY_W-1:SRQ_ADDR_W]),
      .m_pkey_valid     (pkey_valid_out),
      .m_pkey_ready     (m_pkey_ready),
      .m_pkey_data      (m_pkey_data),
      .s_pkey_rsp_valid (s_pkey_rsp_valid),
      .s_pkey_rsp_data  (s_pkey_rsp_data),
      .m_fetch_valid    (fetch_valid),
      .m_fetch_ready    (fetch_ready),
      .m_fetch_line     (fetch_line),
      .s_fetch_valid    (fetch_rsp_valid),
      .s_fetch_data     (s_rsprd_rsp_data[`DN_RDDAT_DATA]),
      .s_fetch_error    (s_rsprd_rsp_data[`DN_RDDAT_ERR]),
      .m_piece_valid    (piece_valid),
      .m_piece_ready    (piece_ready),
      .m_piece_pid      (piece_pid),
      .m_piece_source   (piece_source),
      .m_piece_address  (piece_address),
      .m_piece_length   (piece_length),
      .writer_idle      (piece_ready),
      .m_ring_valid     (ring_write),
      .m_ring_ready     (ring_ready),
      .m_release_valid  (release_valid),
      .m_release_ready  (release_ready),
      .m_release_dropped(release_dropped),
      .m_release_error  (release_error),
      .m_release_cqn    (release_cqn)
  );

  dn_resp_write u_write (
      .clk                  (clk),
      .rst                  (rst),
      .s_piece_valid        (piece_valid),
      .s_piece_ready        (piece_ready),
      .s_piece_pid          (piece_pid),
      .s_piece_source       (piece_source),
      .s_piece_address      (piece_address),
      .s_piece_length       (piece_length),
      .m_rxrd_resp_valid    (rxrd_resp_valid_out),
      .m_rxrd_resp_ready    (m_rxrd_resp_ready),
      .m_rxrd_resp_data     (m_rxrd_resp_data),
      .s_rxrd_resp_rsp_valid(s_rxrd_resp_rsp_valid),
      .s_rxrd_resp_rsp_data (s_rxrd_resp_rsp_data),
      .m_beat_valid         (beat_valid),
      .m_beat_ready         (beat_ready),
      .m_beat_data          (beat_data)
  );

  // ==========================================================================
  // Responder resource entries: host ring and on-chip cache
  // ==========================================================================
  wire [`DN_RRE_IDX_W-1:0] request_rre = request[`DN_RXPKT_RRE_INDEX];
  reg  [    `DN_RRE_W-1:0] ring_entry;

  always @* begin
    ring_entry = {`DN_RRE_W{1'b0}};
    ring_entry[`DN_RRE_TYPE] = op_read ? `DN_RRE_READ :
                               (op == `DN_OP_CMP_SWAP) ? `DN_RRE_CMP_SWAP : `DN_RRE_FETCH_ADD;
    ring_entry[`DN_RRE_FLAGS] = 8'd1 << `DN_RREF_VALID;
    ring_entry[`DN_RRE_PSN] = request[`DN_RXPKT_PSN];
    ring_entry[`DN_RRE_VA] = request[`DN_RXPKT_RADDR];
    ring_entry[`DN_RRE_RKEY] = request[`DN_RXPKT_RKEY];
    ring_entry[`DN_RRE_LEN] = request[`DN_RXPKT_DMALEN];
  end

  function [`DN_HADDR_W-1:0] ring_address;
    input [`DN_HADDR_W-1:0] base;
    input [`DN_QPN_W-1:0] qpn;
    input [`DN_RRE_IDX_W-1:0] index;
    begin
      ring_address = base + {{(`DN_HADDR_W - `DN_QPN_W - 9) {1'b0}}, qpn, 9'd0} +
                     {{(`DN_HADDR_W - `DN_RRE_IDX_W - 5) {1'b0}}, index, 5'd0};
    end
  endfunction

  wire [`DN_HADDR_W-1:0] write_ring_address = ring_address(
      cfg[`DN_CFG_RRE_BASE], request_qpn, request_rre
  );
  reg [`DN_WRBEAT_W-1:0] ring_beat;

  always @* begin
    ring_beat = {`DN_WRBEAT_W{1'b0}};
    ring_beat[`DN_WRBEAT_DATA] = {4{ring_entry}};
    ring_beat[`DN_WRBEAT_STRB]  = {{(`DN_KEEP_W - 32) {1'b0}}, 32'hffff_ffff} <<
                                  write_ring_address[6:0];
    ring_beat[`DN_WRBEAT_ADDR] = {write_ring_address[`DN_HADDR_W-1:7], 7'd0};
    ring_beat[`DN_WRBEAT_BEATS] = 3'd1;
    ring_beat[`DN_WRBEAT_LAST] = 1'b1;
  end

  // Lines are direct mapped by QP and index and carry the rest of the QPN as
  // a tag, so a QP that maps onto another's line never reads its entry.
  wire                  ring_fill = ring_write & ring_ready;
  wire [RRE_LINE_W-1:0] ring_line = {request_qpn[4:0], request_rre};
  wire                  job_line_read;
  wire [RRE_LINE_W-1:0] job_line;
  wire [   CACHE_W-1:0] cache_rdata;
  reg  [ RRE_LINES-1:0] line_valid_reg;

  dn_ram_1r1w #(
      .DEPTH(RRE_LINES),
      .WIDTH(CACHE_W)
  ) u_rre_cache (
      .clk    (clk),
      .wr_en  (ring_fill),
      .wr_addr(ring_line),
      .wr_data({request_qpn[`DN_QPN_W-1:5], ring_entry[`DN_RRE_W-1:RRE_USED_LOW]}),
      .rd_en  (job_line_read),
      .rd_addr(job_line),
      .rd_data(cache_rdata)
  );

  always @(posedge clk) begin
    if (rst) begin
      line_valid_reg <= {RRE_LINES{1'b0}};
    end else if (ring_fill) begin
      line_valid_reg[ring_line] <= 1'b1;
    end
  end

  // ==========================================================================
  // Host writes: placement beats and ring entries
  // ==========================================================================
  assign rspwr_valid_out = beat_valid | ring_write;
  assign m_rspwr_data  = beat_valid ? beat_data : ring_beat;
  assign beat_ready    = m_rspwr_ready;
  assign ring_ready    = m_rspwr_ready & ~beat_valid;

  // ==========================================================================
  // Release of a placed packet
  // ==========================================================================
  wire cpl_room;
  wire error_room;
  reg  local_pending_reg;

  wire request_last = request[`DN_RXPKT_MSG_LAST];
  wire takes_rwqe = op_send | op_write_imm;
  wire completes = is_new & request_last & takes_rwqe;

  assign release_local_error = (release_error != ERROR_NONE);
  assign release_ready = cpl_room & ~local_pending_reg &
                         (~release_local_error | (error_room & err_free_found));
  assign release_fire = release_valid & release_ready;
  assign request_pop = release_fire;

  always @(posedge clk) begin
    if (rst) begin
      placed_reg       <= {SEQ_W{1'b0}};
      rxdone_valid_reg <= 1'b0;
      punpin_valid_reg <= 1'b0;
    end else begin
      rxdone_valid_reg <= release_fire;
      punpin_valid_reg <= release_fire;
      if (release_fire) begin
        placed_reg <= placed_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    m_rxdone_resp_data <= request[`DN_RXPKT_PID];
    m_punpin_data      <= {`DN_PIN_SHORT, request[`DN_RXPKT_CSLOT]};
  end

  // ==========================================================================
  // Receive completions after their data writes are done
  // ==========================================================================
  wire [7:0] receive_opcode = op_write_imm ? `DN_CQE_OP_RECV_WRITE_IMM :
                              op_send_imm ? `DN_CQE_OP_RECV_IMM : `DN_CQE_OP_RECV;
  wire [7:0] receive_flags = ({7'd0, op_send_imm | op_write_imm} << `DN_CQEF_IMM) |
                             ({7'd0, request[`DN_RXPKT_SRQ]} << `DN_CQEF_SRQ);
  wire cpl_push = release_fire & completes & ~release_local_error & ~release_dropped &
                  ~request_dropped;
  reg [`DN_CPL_W-1:0] cpl_in;
  wire cpl_valid;
  wire [`DN_CPL_W+SEQ_W-1:0] cpl_out;

  always @* begin
    cpl_in                   = {`DN_CPL_W{1'b0}};
    cpl_in[`DN_CPL_QPN]      = request_qpn;
    cpl_in[`DN_CPL_CQN]      = release_cqn;
    cpl_in[`DN_CPL_OPCODE]   = receive_opcode;
    cpl_in[`DN_CPL_STATUS]   = `DN_CQS_SUCCESS;
    cpl_in[`DN_CPL_INDEX]    = request[`DN_RXPKT_RQ_INDEX];
    cpl_in[`DN_CPL_FLAGS]    = receive_flags;
    cpl_in[`DN_CPL_BYTE_LEN] = request[`DN_RXPKT_MSG_OFFSET] + {19'd0, payload};
    cpl_in[`DN_CPL_IMM]      = request[`DN_RXPKT_IMM];
  end

  // the write number is taken after the packet's last beat has been issued
  dn_fifo #(
      .WIDTH(`DN_CPL_W + SEQ_W),
      .DEPTH(16)
  ) u_cpl_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cpl_push),
      .s_ready(cpl_room),
      .s_data ({wr_issued, cpl_in}),
      .m_valid(cpl_valid),
      .m_ready(rcpl_valid_out & m_rcpl_ready),
      .m_data (cpl_out),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  wire [SEQ_W-1:0] cpl_number = cpl_out[`DN_CPL_W+:SEQ_W];
  wire [SEQ_W-1:0] cpl_wait = wr_done - cpl_number;

  assign rcpl_valid_out = cpl_valid & ~cpl_wait[SEQ_W-1];
  assign m_rcpl_data = cpl_out[`DN_CPL_W-1:0];

  // ==========================================================================
  // Errors after commit: the QP goes to ERROR with a NAK
  // ==========================================================================
  reg [`DN_CQS_W-1:0] error_status;
  reg [          4:0] error_nak;

  always @* begin
    case (release_error)
      ERROR_LENGTH: begin
        error_status = `DN_CQS_LOC_LEN_ERR;
        error_nak    = `DN_NAK_INV_REQ;
      end
      ERROR_ACCESS: begin
        error_status = op_send ? `DN_CQS_LOC_PROT_ERR : `DN_CQS_REM_ACCESS_ERR;
        error_nak    = `DN_NAK_REM_ACCESS;
      end
      default: begin
        error_status = `DN_CQS_LOC_ACCESS_ERR;
        error_nak    = `DN_NAK_REM_OP;
      end
    endcase
  end

  // the opcode names the receive WQE when the packet took one
  reg [`DN_CPL_W-1:0] error_in;

  always @* begin
    error_in                 = {`DN_CPL_W{1'b0}};
    error_in[`DN_CPL_QPN]    = request_qpn;
    error_in[`DN_CPL_CQN]    = release_cqn;
    error_in[`DN_CPL_OPCODE] = takes_rwqe ? receive_opcode : 8'd0;
    error_in[`DN_CPL_STATUS] = error_status;
    error_in[`DN_CPL_INDEX]  = request[`DN_RXPKT_RQ_INDEX];
    error_in[`DN_CPL_FLAGS]  = receive_flags;
  end

  dn_fifo #(
      .WIDTH(`DN_CPL_W),
      .DEPTH(4)
  ) u_error_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(error_enter),
      .s_ready(error_room),
      .s_data (error_in),
      .m_valid(rsperr_valid_out),
      .m_ready(m_rsperr_ready),
      .m_data (m_rsperr_data),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // the NAK joins the event queue behind everything already committed
  reg  [`DN_RSPEV_W-1:0] local_event_reg;
  reg  [      SEQ_W-1:0] local_target_reg;
  wire                   event_in_ready;

  always @(posedge clk) begin
    if (rst) begin
      local_pending_reg <= 1'b0;
    end else if (error_enter) begin
      local_pending_reg <= 1'b1;
    end else if (event_in_ready) begin
      local_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (error_enter) begin
      local_event_reg                     <= {`DN_RSPEV_W{1'b0}};
      local_event_reg[`DN_RSPEV_QPN]      <= request_qpn;
      local_event_reg[`DN_RSPEV_CSLOT]    <= request[`DN_RXPKT_CSLOT];
      local_event_reg[`DN_RSPEV_KIND]     <= `DN_RSPK_NAK;
      local_event_reg[`DN_RSPEV_PSN]      <= request[`DN_RXPKT_PSN];
      local_event_reg[`DN_RSPEV_SYNDROME] <= {`DN_AETH_NAK, error_nak};
      local_target_reg                    <= placed_reg + 1'b1;
    end
  end

  // ==========================================================================
  // Response events: wait for placement, then for the write number
  // ==========================================================================
  // An event waits until every request committed before it has been placed.
  // A READ then waits for the writes issued before it, and any later event of
  // a QP that has a READ waiting queues behind it.
  localparam EVENT_W = 1 + SEQ_W + `DN_RSPEV_W;

  wire               event_valid;
  wire [EVENT_W-1:0] event_out;
  wire               event_move;
  wire               hold_pop;

  assign s_rspev_ready = event_in_ready & ~local_pending_reg;

  dn_fifo #(
      .WIDTH(EVENT_W),
      .DEPTH(8)
  ) u_event_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(local_pending_reg | s_rspev_valid),
      .s_ready(event_in_ready),
      .s_data (local_pending_reg ? {1'b1, local_target_reg, local_event_reg}
                                 : {1'b0, received_reg, s_rspev_data}),
      .m_valid(event_valid),
      .m_ready(event_move),
      .m_data(event_out),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  wire event_local = event_out[EVENT_W-1];
  wire [`DN_RSPEV_W-1:0] event_data = event_out[`DN_RSPEV_W-1:0];
  wire [SEQ_W-1:0] event_target = event_out[`DN_RSPEV_W+:SEQ_W];
  wire [SEQ_W-1:0] event_lag = placed_reg - event_target;
  wire event_placed = event_valid & ~event_lag[SEQ_W-1];
  wire [2:0] event_kind = event_data[`DN_RSPEV_KIND];
  wire event_job = (event_kind == `DN_RSPK_READ) | (event_kind == `DN_RSPK_ATOMIC);
  wire event_drop = event_errored & ~event_local;

  assign event_qpn = event_data[`DN_RSPEV_QPN];

  // jobs waiting for their write number, with the QPs they hold
  reg     [JOB_DEPTH-1:0] hold_valid_reg;
  reg     [`DN_QPN_W-1:0] hold_qpn_reg   [0:JOB_DEPTH-1];
  reg                     qp_held;
  integer                 entry;

  always @* begin
    qp_held = 1'b0;
    for (entry = 0; entry < JOB_DEPTH; entry = entry + 1) begin
      if (hold_valid_reg[entry] && hold_qpn_reg[entry] == event_qpn) begin
        qp_held = 1'b1;
      end
    end
  end

  wire to_hold = event_job | qp_held;
  wire hold_ready;
  wire direct_ready;
  assign event_move = event_placed & (event_drop | (to_hold ? hold_ready : direct_ready));
  wire hold_push = event_move & ~event_drop & to_hold;
  wire direct_take = event_move & ~event_drop & ~to_hold;

  localparam HOLD_W = 2 + SEQ_W + `DN_RSPEV_W;

  wire              hold_valid;
  wire [HOLD_W-1:0] hold_out;
  reg  [       3:0] hold_tail_reg;
  reg  [       3:0] hold_head_reg;

  dn_fifo #(
      .WIDTH(HOLD_W),
      .DEPTH(JOB_DEPTH)
  ) u_hold_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(hold_push),
      .s_ready(hold_ready),
      .s_data ({event_local, event_job, wr_issued, event_data}),
      .m_valid(hold_valid),
      .m_ready(hold_pop),
      .m_data (hold_out),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // mirror of the hold queue's QPs for the ordering check
  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= {JOB_DEPTH{1'b0}};
      hold_tail_reg  <= 4'd0;
      hold_head_reg  <= 4'd0;
    end else begin
      if (hold_push) begin
        hold_valid_reg[hold_tail_reg] <= 1'b1;
        hold_tail_reg                 <= hold_tail_reg + 1'b1;
      end
      if (hold_pop) begin
        hold_valid_reg[hold_head_reg] <= 1'b0;
        hold_head_reg                 <= hold_head_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (hold_push) begin
      hold_qpn_reg[hold_tail_reg] <= event_qpn;
    end
  end

  wire                   hold_local = hold_out[HOLD_W-1];
  wire                   hold_is_job = hold_out[HOLD_W-2];
  wire [      SEQ_W-1:0] hold_number = hold_out[`DN_RSPEV_W+:SEQ_W];
  wire [`DN_RSPEV_W-1:0] hold_event = hold_out[`DN_RSPEV_W-1:0];
  wire [      SEQ_W-1:0] hold_wait = wr_done - hold_number;
  wire                   hold_released = hold_valid & (~hold_is_job | ~hold_wait[SEQ_W-1]);
  wire                   hold_drop = hold_errored & ~hold_local;

  assign hold_qpn = hold_event[`DN_RSPEV_QPN];

  // ==========================================================================
  // Job stage: the ring entry from the cache, or from host memory on a miss
  // ==========================================================================
  reg                             job_valid_reg;
  reg  [                     1:0] job_state_reg;
  // spare bits above the last event field are kept with the rest
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [         `DN_RSPEV_W-1:0] job_event_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                             job_from_ring_reg;
  reg  [`DN_RRE_W-1:RRE_USED_LOW] entry_reg;
  wire                            job_stage_free;
  wire                            ring_fetch_ready;
  wire                            ring_fetch_done;
  wire [          `DN_DATA_W-1:0] ring_fetch_data;

  assign hold_pop = hold_released & (job_stage_free | hold_drop);
  wire hold_take = hold_pop & ~hold_drop;
  assign direct_ready  = job_stage_free & ~hold_released;

  assign job_line_read = hold_take;
  assign job_line      = {hold_qpn[4:0], hold_event[`DN_RSPEV_RRE_INDEX]};

  wire [`DN_QPN_W-1:0] job_qpn = job_event_reg[`DN_RSPEV_QPN];
  wire [`DN_RRE_IDX_W-1:0] job_rre = job_event_reg[`DN_RSPEV_RRE_INDEX];
  wire [RRE_LINE_W-1:0] check_line = {job_qpn[4:0], job_rre};
  wire                     cache_hit = line_valid_reg[check_line] &
                                       (cache_rdata[RRE_USED_W+:RRE_TAG_W] == job_qpn[`DN_QPN_W-1:5]);
  // entries are 32-byte aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_HADDR_W-1:0] job_ring_address = ring_address(cfg[`DN_CFG_RRE_BASE], job_qpn, job_rre);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      RRE_USED_W-1:0] ring_entry_fetched =
      ring_fetch_data[{job_ring_address[6:5], 8'd0}+RRE_USED_LOW+:RRE_USED_W];

  always @(posedge clk) begin
    if (rst) begin
      job_valid_reg <= 1'b0;
      job_state_reg <= JOB_READY;
    end else begin
      if (hold_take | direct_take) begin
        job_valid_reg <= 1'b1;
        job_state_reg <= (hold_take & hold_is_job) ? JOB_CHECK : JOB_READY;
      end else begin
        if (job_stage_free) begin
          job_valid_reg <= 1'b0;
        end
        case (job_state_reg)
          JOB_CHECK: job_state_reg <= cache_hit ? JOB_READY : JOB_FETCH;
          JOB_FETCH: job_state_reg <= ring_fetch_ready ? JOB_AWAIT : JOB_FETCH;
          JOB_AWAIT: job_state_reg <= ring_fetch_done ? JOB_READY : JOB_AWAIT;
          default:   job_state_reg <= JOB_READY;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (hold_take | direct_take) begin
      job_event_reg     <= hold_take ? hold_event : event_data;
      job_from_ring_reg <= hold_take & hold_is_job;
    end
    if (job_state_reg == JOB_CHECK) begin
      entry_reg <= cache_rdata[RRE_USED_W-1:0];
    end else if (job_state_reg == JOB_AWAIT && ring_fetch_done) begin
      entry_reg <= ring_entry_fetched;
    end
  end

  reg [`DN_RJOB_W-1:0] job;

  always @* begin
    job                     = {`DN_RJOB_W{1'b0}};
    job[`DN_RJOB_QPN]       = job_qpn;
    job[`DN_RJOB_CSLOT]     = job_event_reg[`DN_RSPEV_CSLOT];
    job[`DN_RJOB_KIND]      = job_event_reg[`DN_RSPEV_KIND];
    job[`DN_RJOB_PSN]       = job_event_reg[`DN_RSPEV_PSN];
    job[`DN_RJOB_AETH]      = {job_event_reg[`DN_RSPEV_SYNDROME], job_event_reg[`DN_RSPEV_MSN]};
    job[`DN_RJOB_RRE_INDEX] = job_rre;
    if (job_from_ring_reg) begin
      job[`DN_RJOB_VA]     = entry_reg[`DN_RRE_VA];
      job[`DN_RJOB_RKEY]   = entry_reg[`DN_RRE_RKEY];
      job[`DN_RJOB_LEN]    = entry_reg[`DN_RRE_LEN];
      job[`DN_RJOB_RESULT] = entry_reg[`DN_RRE_RESULT];
    end
  end

  assign rjob_valid_out   = job_valid_reg & (job_state_reg == JOB_READY);
  assign m_rjob_data    = job;
  assign job_stage_free = ~job_valid_reg | (rjob_valid_out & m_rjob_ready);

  // ==========================================================================
  // Host reads: receive WQEs and ring entries, answered in order
  // ==========================================================================
  wire ring_fetch_valid = (job_state_reg == JOB_FETCH);
  wire fetch_kind = ring_fetch_valid ? FETCH_RING : FETCH_WQE;
  wire [`DN_HADDR_W-1:7] read_line = ring_fetch_valid ? job_ring_address[`DN_HADDR_W-1:7]
                                                      : fetch_line;
  reg [`DN_RDREQ_W-1:0] read_request;

  always @* begin
    read_request                  = {`DN_RDREQ_W{1'b0}};
    read_request[`DN_RDREQ_ADDR]  = {read_line, 7'd0};
    read_request[`DN_RDREQ_BEATS] = 3'd1;
    read_request[`DN_RDREQ_USER]  = {23'd0, fetch_kind};
  end

  assign rsprd_valid_out  = ring_fetch_valid | fetch_valid;
  assign m_rsprd_data     = read_request;
  assign ring_fetch_ready = m_rsprd_ready;
  assign fetch_ready      = m_rsprd_ready & ~ring_fetch_valid;

  wire read_kind = s_rsprd_rsp_data[`DN_RDDAT_USER] == {23'd0, FETCH_RING};

  assign ring_fetch_done = s_rsprd_rsp_valid & read_kind;
  assign ring_fetch_data = s_rsprd_rsp_data[`DN_RDDAT_DATA];
  assign fetch_rsp_valid = s_rsprd_rsp_valid & ~read_kind;

endmodule
