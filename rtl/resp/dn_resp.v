// ----------------------------------------------------------------------------
// dn_resp.v
// Responder placement, resource ring and response jobs
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp #(
    parameter ATOMIC_EN = `DN_ATOMIC_EN,
    parameter SRQ_EN    = `DN_SRQ_EN
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire [`DN_CFG_W-1:0] cfg,
    output wire                 init_done,

    // commands
    input  wire                 s_cmd_valid,
    input  wire [`DN_CMD_W-1:0] s_cmd_data,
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
    output reg                     m_rxdone_resp_valid,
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
    input  wire [`DN_RDDAT_W-1:0] s_rsprd_rsp_data,

    // host writes
    output wire                    m_rspwr_valid,
    input  wire                    m_rspwr_ready,
    output wire [`DN_WRBEAT_W-1:0] m_rspwr_data,
    input  wire                    s_rspwr_rsp_valid,
    input  wire [`DN_WRDONE_W-1:0] s_rspwr_rsp_data,
    input  wire [ `DN_WRNUM_W-1:0] wr_issued,
    input  wire [ `DN_WRNUM_W-1:0] wr_done,

    // pin release
    output reg                   m_punpin_valid,
    output reg [`DN_UNPIN_W-1:0] m_punpin_data,

    // QP error notice
    input wire                   s_qperr_valid,
    input wire [`DN_QPERR_W-1:0] s_qperr_data,

    // response jobs
    output wire                    m_rjob_valid,
    input  wire                    m_rjob_ready,
    output wire [  `DN_RJOB_W-1:0] m_rjob_data,
    input  wire                    s_rjdone_valid,
    input  wire [`DN_RJDONE_W-1:0] s_rjdone_data,

    // completions and errors
    output wire                 m_rcpl_valid,
    input  wire                 m_rcpl_ready,
    output wire [`DN_CPL_W-1:0] m_rcpl_data,
    output wire                 m_rsperr_valid,
    input  wire                 m_rsperr_ready,
    output wire [`DN_CPL_W-1:0] m_rsperr_data
);

  // ==========================================================================
  // Sizes and states
  // ==========================================================================
  localparam SEQ_W = 16;
  localparam RRE_LINES = `DN_RRE_CACHE;
  localparam RRE_LINE_W = 9;
  localparam RRE_TAG_W = `DN_QPN_W - 5;
  localparam JOB_DEPTH = 16;

  localparam STEP_IDLE = 3'd0;
  localparam STEP_CONN = 3'd1;
  localparam STEP_KEY = 3'd2;
  localparam STEP_WAIT = 3'd3;
  localparam STEP_WRITE = 3'd4;
  localparam STEP_RING = 3'd5;
  localparam STEP_RELEASE = 3'd6;

  assign init_done = 1'b1;

  // ==========================================================================
  // Commands: shared receive queue table
  // ==========================================================================
  reg  [ `DN_HADDR_W-1:0] srq_base_reg                        [0:`DN_NUM_SRQ-1];
  reg  [             3:0] srq_log_reg                         [0:`DN_NUM_SRQ-1];

  wire [`DN_CMD_OP_W-1:0] cmd_op = s_cmd_data[`DN_CMD_OP];
  wire [  `DN_SRQN_W-1:0] cmd_srqn = s_cmd_data[`DN_CMD_ARG0];

  always @(posedge clk) begin
    if (rst) begin
      cmd_done   <= 1'b0;
      cmd_status <= `DN_CMDS_OK;
    end else begin
      cmd_done   <= s_cmd_valid;
      cmd_status <= `DN_CMDS_OK;
      if (s_cmd_valid && (cmd_op == `DN_CMD_SRQ_CREATE || cmd_op == `DN_CMD_SRQ_DESTROY) &&
          SRQ_EN == 0) begin
        cmd_status <= `DN_CMDS_BAD_OP;
      end
    end
  end

  always @(posedge clk) begin
    if (s_cmd_valid && cmd_op == `DN_CMD_SRQ_CREATE && SRQ_EN != 0) begin
      srq_base_reg[cmd_srqn] <= {s_cmd_data[`DN_CMD_ARG2], s_cmd_data[`DN_CMD_ARG1]};
      srq_log_reg[cmd_srqn]  <= s_cmd_data[103:100];
    end
  end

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
      .count  ()
  );

  // requests taken and requests placed, in commit order
  reg [SEQ_W-1:0] received_reg;
  reg [SEQ_W-1:0] placed_reg;

  always @(posedge clk) begin
    if (rst) begin
      received_reg <= {SEQ_W{1'b0}};
    end else if (s_rxreq_valid & s_rxreq_ready) begin
      received_reg <= received_reg + 1'b1;
    end
  end

  // ==========================================================================
  // Placement sequencer, one packet in order
  // ==========================================================================
  reg [2:0] step_reg;
  reg [`DN_HADDR_W-1:0] va_reg;
  reg [12:0] left_reg;
  reg [12:0] source_reg;
  reg [`DN_PD_W-1:0] pd_reg;
  reg [`DN_CQN_W-1:0] cqn_reg;
  reg key_error_reg;
  reg [`DN_KRSP_W-1:0] key_answer_reg;
  reg conn_wait_reg;

  wire [7:0] op = request[`DN_RXPKT_OPCODE];
  wire       op_write = (op == `DN_OP_WRITE_FIRST) | (op == `DN_OP_WRITE_MIDDLE) |
                        (op == `DN_OP_WRITE_LAST) | (op == `DN_OP_WRITE_LAST_IMM) |
                        (op == `DN_OP_WRITE_ONLY) | (op == `DN_OP_WRITE_ONLY_IMM);
  wire op_write_imm = (op == `DN_OP_WRITE_LAST_IMM) | (op == `DN_OP_WRITE_ONLY_IMM);
  wire op_read = (op == `DN_OP_READ_REQ);
  wire op_atomic = (op == `DN_OP_CMP_SWAP) | (op == `DN_OP_FETCH_ADD);
  wire is_new = (request[`DN_RXPKT_CLASS] == `DN_RXC_NEW);
  wire [12:0] payload = request[`DN_RXPKT_PAYLOAD_LEN];

  // connection segment for the protection domain and the CQ
  assign m_rconn_valid = request_valid & (step_reg == STEP_IDLE);
  assign m_rconn_data  = request[`DN_RXPKT_CSLOT];

  // key check of the next piece
  reg [`DN_KREQ_W-1:0] key_request;

  always @* begin
    key_request                  = {`DN_KREQ_W{1'b0}};
    key_request[`DN_KREQ_KEY]    = request[`DN_RXPKT_RKEY];
    key_request[`DN_KREQ_VA]     = va_reg;
    key_request[`DN_KREQ_LEN]    = {19'd0, left_reg};
    key_request[`DN_KREQ_ACCESS] = 4'd1 << `DN_ACC_REM_WRITE;
    key_request[`DN_KREQ_PD]     = pd_reg;
    key_request[`DN_KREQ_TAG]    = {8'd0, request[`DN_RXPKT_PID]};
    key_request[`DN_KREQ_REMOTE] = 1'b1;
  end

  assign m_pkey_valid = (step_reg == STEP_KEY);
  assign m_pkey_data  = key_request;

  wire [`DN_HADDR_W-1:0] key_pa = key_answer_reg[`DN_KRSP_PA];
  wire [21:0] page_left = key_answer_reg[`DN_KRSP_PAGE_LEFT];
  wire [12:0] piece_length = ({9'd0, page_left} < {22'd0, left_reg}) ? page_left[12:0] : left_reg;

  wire piece_ready;
  wire piece_done;
  wire beat_valid;
  wire beat_ready;
  wire [`DN_WRBEAT_W-1:0] beat_data;
  wire ring_write;
  wire ring_ready;
  wire release_ready;
  wire cpl_full;

  // the write engine takes a piece when the sequencer offers it
  wire piece_offer = (step_reg == STEP_WRITE) & ~conn_wait_reg;

  always @(posedge clk) begin
    if (rst) begin
      step_reg      <= STEP_IDLE;
      conn_wait_reg <= 1'b0;
      key_error_reg <= 1'b0;
    end else begin
      case (step_reg)
        STEP_IDLE: begin
          if (request_valid & m_rconn_ready) begin
            step_reg <= STEP_CONN;
          end
        end
        STEP_CONN: begin
          if (s_rconn_rsp_valid) begin
            key_error_reg <= 1'b0;
            if (is_new & op_write & (payload != 13'd0)) begin
              step_reg <= STEP_KEY;
            end else if (is_new & (op_read | op_atomic)) begin
              step_reg <= STEP_RING;
            end else if (~is_new & op_read) begin
              step_reg <= STEP_RING;
            end else begin
              step_reg <= STEP_RELEASE;
            end
          end
        end
        STEP_KEY: begin
          if (m_pkey_ready) begin
            step_reg <= STEP_WAIT;
          end
        end
        STEP_WAIT: begin
          if (s_pkey_rsp_valid) begin
            if (s_pkey_rsp_data[`DN_KRSP_STATUS] == `DN_KS_RETRY) begin
              step_reg <= STEP_KEY;
            end else if (s_pkey_rsp_data[`DN_KRSP_STATUS] != `DN_KS_OK) begin
              key_error_reg <= 1'b1;
              step_reg      <= STEP_RELEASE;
            end else begin
              step_reg <= STEP_WRITE;
            end
          end
        end
        STEP_WRITE: begin
          if (piece_offer & piece_ready) begin
            conn_wait_reg <= 1'b1;
          end
          if (piece_done) begin
            conn_wait_reg <= 1'b0;
            step_reg      <= (left_reg == 13'd0) ? STEP_RELEASE : STEP_KEY;
          end
        end
        STEP_RING: begin
          if (ring_write & ring_ready) begin
            step_reg <= STEP_RELEASE;
          end
        end
        STEP_RELEASE: begin
          if (release_ready) begin
            step_reg <= STEP_IDLE;
          end
        end
        default: begin
          step_reg <= STEP_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (step_reg == STEP_CONN && s_rconn_rsp_valid) begin
      va_reg     <= request[`DN_RXPKT_RADDR] + {32'd0, request[`DN_RXPKT_MSG_OFFSET]};
      left_reg   <= payload;
      source_reg <= {1'b0, request[`DN_RXPKT_PAYLOAD_OFF]};
      pd_reg     <= s_rconn_rsp_data[`DN_QPC_PD];
      cqn_reg    <= s_rconn_rsp_data[`DN_QPC_RCQN];
    end
    if (step_reg == STEP_WAIT && s_pkey_rsp_valid) begin
      key_answer_reg <= s_pkey_rsp_data;
    end
    if (piece_offer & piece_ready) begin
      va_reg     <= va_reg + {51'd0, piece_length};
      left_reg   <= left_reg - piece_length;
      source_reg <= source_reg + piece_length;
    end
  end

  dn_resp_write u_write (
      .clk                  (clk),
      .rst                  (rst),
      .s_piece_valid        (piece_offer),
      .s_piece_ready        (piece_ready),
      .s_piece_pid          (request[`DN_RXPKT_PID]),
      .s_piece_source       (source_reg),
      .s_piece_address      (key_pa),
      .s_piece_length       (piece_length),
      .m_rxrd_resp_valid    (m_rxrd_resp_valid),
      .m_rxrd_resp_ready    (m_rxrd_resp_ready),
      .m_rxrd_resp_data     (m_rxrd_resp_data),
      .s_rxrd_resp_rsp_valid(s_rxrd_resp_rsp_valid),
      .s_rxrd_resp_rsp_data (s_rxrd_resp_rsp_data),
      .m_beat_valid         (beat_valid),
      .m_beat_ready         (beat_ready),
      .m_beat_data          (beat_data),
      .piece_done           (piece_done)
  );

  // ==========================================================================
  // Responder resource entries: host ring and on-chip copy
  // ==========================================================================
  wire [    `DN_QPN_W-1:0] request_qpn = request[`DN_RXPKT_QPN];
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

  wire [`DN_HADDR_W-1:0] ring_address = cfg[`DN_CFG_RRE_BASE] + {41'd0, request_qpn, 9'd0} +
                                        {55'd0, request_rre, 5'd0};
  reg [`DN_WRBEAT_W-1:0] ring_beat;

  always @* begin
    ring_beat                   = {`DN_WRBEAT_W{1'b0}};
    ring_beat[`DN_WRBEAT_DATA]  = {4{ring_entry}};
    ring_beat[`DN_WRBEAT_STRB]  = {{(`DN_KEEP_W - 32) {1'b0}}, 32'hffff_ffff} << ring_address[6:0];
    ring_beat[`DN_WRBEAT_ADDR]  = {ring_address[`DN_HADDR_W-1:7], 7'd0};
    ring_beat[`DN_WRBEAT_BEATS] = 3'd1;
    ring_beat[`DN_WRBEAT_LAST]  = 1'b1;
  end

  assign ring_write = (step_reg == STEP_RING);

  // on-chip copy, direct mapped by QP and index
  wire [         RRE_LINE_W-1:0] ring_line = {request_qpn[4:0], request_rre};

  wire                           job_line_valid;
  wire [         RRE_LINE_W-1:0] job_line;
  wire [`DN_RRE_W+RRE_TAG_W-1:0] cache_rdata;

  dn_ram_1r1w #(
      .DEPTH(RRE_LINES),
      .WIDTH(`DN_RRE_W + RRE_TAG_W)
  ) u_rre_cache (
      .clk    (clk),
      .wr_en  (ring_write & ring_ready),
      .wr_addr(ring_line),
      .wr_data({request_qpn[`DN_QPN_W-1:5], ring_entry}),
      .rd_en  (job_line_valid),
      .rd_addr(job_line),
      .rd_data(cache_rdata)
  );

  // ==========================================================================
  // Host writes: placement beats and ring entries
  // ==========================================================================
  assign m_rspwr_valid = beat_valid | ring_write;
  assign m_rspwr_data  = beat_valid ? beat_data : ring_beat;
  assign beat_ready    = m_rspwr_ready;
  assign ring_ready    = m_rspwr_ready & ~beat_valid;

  // ==========================================================================
  // Release of a placed packet
  // ==========================================================================
  assign release_ready = ~cpl_full;
  wire release_fire = (step_reg == STEP_RELEASE) & release_ready;

  assign request_pop = release_fire;

  always @(posedge clk) begin
    if (rst) begin
      placed_reg          <= {SEQ_W{1'b0}};
      m_rxdone_resp_valid <= 1'b0;
      m_punpin_valid      <= 1'b0;
    end else begin
      m_rxdone_resp_valid <= release_fire;
      m_punpin_valid      <= release_fire;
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
  wire                       cpl_push = release_fire & is_new & op_write_imm & ~key_error_reg;
  reg  [      `DN_CPL_W-1:0] cpl_in;
  wire                       cpl_valid;
  wire [`DN_CPL_W+SEQ_W-1:0] cpl_out;
  wire [                4:0] cpl_count;

  always @* begin
    cpl_in = {`DN_CPL_W{1'b0}};
    cpl_in[`DN_CPL_QPN] = request_qpn;
    cpl_in[`DN_CPL_CQN] = cqn_reg;
    cpl_in[`DN_CPL_OPCODE] = `DN_CQE_OP_RECV_WRITE_IMM;
    cpl_in[`DN_CPL_STATUS] = `DN_CQS_SUCCESS;
    cpl_in[`DN_CPL_INDEX] = request[`DN_RXPKT_RQ_INDEX];
    cpl_in[`DN_CPL_FLAGS]    = (8'd1 << `DN_CQEF_IMM) |
                               ({7'd0, request[`DN_RXPKT_SRQ]} << `DN_CQEF_SRQ);
    cpl_in[`DN_CPL_BYTE_LEN] = request[`DN_RXPKT_MSG_OFFSET] + {19'd0, payload};
    cpl_in[`DN_CPL_IMM] = request[`DN_RXPKT_IMM];
  end

  assign cpl_full = (cpl_count >= 5'd15);

  // the write number is taken after the packet's last beat has been issued
  dn_fifo #(
      .WIDTH(`DN_CPL_W + SEQ_W),
      .DEPTH(16)
  ) u_cpl_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cpl_push),
      .s_ready(),
      .s_data ({wr_issued, cpl_in}),
      .m_valid(cpl_valid),
      .m_ready(m_rcpl_valid & m_rcpl_ready),
      .m_data (cpl_out),
      .count  (cpl_count)
  );

  wire [SEQ_W-1:0] cpl_number = cpl_out[`DN_CPL_W+:SEQ_W];
  wire [SEQ_W-1:0] cpl_wait = wr_done - cpl_number;

  assign m_rcpl_valid = cpl_valid & ~cpl_wait[SEQ_W-1];
  assign m_rcpl_data  = cpl_out[`DN_CPL_W-1:0];

  // access errors after commit
  reg [`DN_CPL_W-1:0] error_in;

  always @* begin
    error_in                 = {`DN_CPL_W{1'b0}};
    error_in[`DN_CPL_QPN]    = request_qpn;
    error_in[`DN_CPL_CQN]    = cqn_reg;
    error_in[`DN_CPL_STATUS] = `DN_CQS_REM_ACCESS_ERR;
    error_in[`DN_CPL_INDEX]  = request[`DN_RXPKT_RQ_INDEX];
  end

  dn_fifo #(
      .WIDTH(`DN_CPL_W),
      .DEPTH(4)
  ) u_error_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(release_fire & key_error_reg),
      .s_ready(),
      .s_data (error_in),
      .m_valid(m_rsperr_valid),
      .m_ready(m_rsperr_ready),
      .m_data (m_rsperr_data),
      .count  ()
  );

  // ==========================================================================
  // Response events: wait for placement, then for the write number
  // ==========================================================================
  // An event waits until every request committed before it has been placed.
  // A READ then waits for the writes issued before it, and any later event of
  // a QP that has a READ waiting queues behind it.
  wire                         event_valid;
  wire [`DN_RSPEV_W+SEQ_W-1:0] event_out;
  wire                         event_move;
  wire                         hold_pop;

  dn_fifo #(
      .WIDTH(`DN_RSPEV_W + SEQ_W),
      .DEPTH(8)
  ) u_event_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_rspev_valid),
      .s_ready(s_rspev_ready),
      .s_data ({received_reg, s_rspev_data}),
      .m_valid(event_valid),
      .m_ready(event_move),
      .m_data (event_out),
      .count  ()
  );

  wire [`DN_RSPEV_W-1:0] event_data = event_out[`DN_RSPEV_W-1:0];
  wire [SEQ_W-1:0] event_target = event_out[`DN_RSPEV_W+:SEQ_W];
  wire [SEQ_W-1:0] event_lag = placed_reg - event_target;
  wire event_placed = event_valid & ~event_lag[SEQ_W-1];
  wire [2:0] event_kind = event_data[`DN_RSPEV_KIND];
  wire event_job = (event_kind == `DN_RSPK_READ) | (event_kind == `DN_RSPK_ATOMIC);

  // jobs waiting for their write number, with the QPs they hold
  reg [JOB_DEPTH-1:0] hold_valid_reg;
  reg [`DN_QPN_W-1:0] hold_qpn_reg[0:JOB_DEPTH-1];
  reg qp_held;
  integer entry;

  always @* begin
    qp_held = 1'b0;
    for (entry = 0; entry < JOB_DEPTH; entry = entry + 1) begin
      if (hold_valid_reg[entry] && hold_qpn_reg[entry] == event_data[`DN_RSPEV_QPN]) begin
        qp_held = 1'b1;
      end
    end
  end

  wire to_hold = event_job | qp_held;
  wire hold_ready;
  wire direct_ready;
  assign event_move = event_placed & (to_hold ? hold_ready : direct_ready);

  localparam HOLD_W = 1 + SEQ_W + `DN_RSPEV_W;

  wire              hold_valid;
  wire [HOLD_W-1:0] hold_out;
  wire [       4:0] hold_count;
  reg  [       3:0] hold_tail_reg;
  reg  [       3:0] hold_head_reg;

  dn_fifo #(
      .WIDTH(HOLD_W),
      .DEPTH(JOB_DEPTH)
  ) u_hold_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(event_move & to_hold),
      .s_ready(hold_ready),
      .s_data ({event_job, wr_issued, event_data}),
      .m_valid(hold_valid),
      .m_ready(hold_pop),
      .m_data (hold_out),
      .count  (hold_count)
  );

  // mirror of the hold queue's QPs for the ordering check
  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= {JOB_DEPTH{1'b0}};
      hold_tail_reg  <= 4'd0;
      hold_head_reg  <= 4'd0;
    end else begin
      if (event_move & to_hold) begin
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
    if (event_move & to_hold) begin
      hold_qpn_reg[hold_tail_reg] <= event_data[`DN_RSPEV_QPN];
    end
  end

  wire                   hold_is_job = hold_out[HOLD_W-1];
  wire [      SEQ_W-1:0] hold_number = hold_out[`DN_RSPEV_W+:SEQ_W];
  wire [`DN_RSPEV_W-1:0] hold_event = hold_out[`DN_RSPEV_W-1:0];
  wire [      SEQ_W-1:0] hold_wait = wr_done - hold_number;
  wire                   hold_released = hold_valid & (~hold_is_job | ~hold_wait[SEQ_W-1]);

  // job stage: read the ring entry from the on-chip copy
  reg                    job_valid_reg;
  reg  [`DN_RSPEV_W-1:0] job_event_reg;
  reg                    job_from_hold_reg;
  wire                   job_stage_free;
  assign hold_pop = hold_released & job_stage_free;
  wire direct_take = event_placed & ~to_hold & job_stage_free & ~hold_released;

  assign direct_ready   = job_stage_free & ~hold_released;

  assign job_line_valid = hold_pop;
  wire [`DN_QPN_W-1:0] hold_qpn = hold_event[`DN_RSPEV_QPN];

  assign job_line = {hold_qpn[4:0], hold_event[`DN_RSPEV_RRE_INDEX]};

  always @(posedge clk) begin
    if (rst) begin
      job_valid_reg <= 1'b0;
    end else if (hold_pop | direct_take) begin
      job_valid_reg <= 1'b1;
    end else if (job_stage_free) begin
      job_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (hold_pop | direct_take) begin
      job_event_reg     <= hold_pop ? hold_event : event_data;
      job_from_hold_reg <= hold_pop & hold_is_job;
    end
  end

  // the cache answers in the cycle after the read, so its word is kept
  reg                   entry_fresh_reg;
  reg  [ `DN_RRE_W-1:0] entry_reg;
  reg  [`DN_RJOB_W-1:0] job;
  wire [ `DN_RRE_W-1:0] cached_entry = entry_fresh_reg ? cache_rdata[`DN_RRE_W-1:0] : entry_reg;

  always @(posedge clk) begin
    if (rst) begin
      entry_fresh_reg <= 1'b0;
    end else begin
      entry_fresh_reg <= hold_pop;
    end
  end

  always @(posedge clk) begin
    if (entry_fresh_reg) begin
      entry_reg <= cache_rdata[`DN_RRE_W-1:0];
    end
  end

  always @* begin
    job                     = {`DN_RJOB_W{1'b0}};
    job[`DN_RJOB_QPN]       = job_event_reg[`DN_RSPEV_QPN];
    job[`DN_RJOB_CSLOT]     = job_event_reg[`DN_RSPEV_CSLOT];
    job[`DN_RJOB_KIND]      = job_event_reg[`DN_RSPEV_KIND];
    job[`DN_RJOB_PSN]       = job_event_reg[`DN_RSPEV_PSN];
    job[`DN_RJOB_AETH]      = {job_event_reg[`DN_RSPEV_SYNDROME], job_event_reg[`DN_RSPEV_MSN]};
    job[`DN_RJOB_RRE_INDEX] = job_event_reg[`DN_RSPEV_RRE_INDEX];
    if (job_from_hold_reg) begin
      job[`DN_RJOB_VA]     = cached_entry[`DN_RRE_VA];
      job[`DN_RJOB_RKEY]   = cached_entry[`DN_RRE_RKEY];
      job[`DN_RJOB_LEN]    = cached_entry[`DN_RRE_LEN];
      job[`DN_RJOB_RESULT] = cached_entry[231:192];
    end
  end

  // atomics, receive WQE reads and ring refills are not issued by this build
  assign m_rsprd_valid = 1'b0;
  assign m_rsprd_data = {`DN_RDREQ_W{1'b0}};

  assign m_rjob_valid = job_valid_reg;
  assign m_rjob_data = job;
  assign job_stage_free = ~job_valid_reg | m_rjob_ready;

endmodule
