// ----------------------------------------------------------------------------
// dn_rxp_commit.v
// PSN classification and commit of received packets
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rxp_commit #(
    parameter SRQ_EN = 1
) (
    input  wire                 clk,
    input  wire                 rst,
    // only the ACK coalescing count is read here
    // slang lint_off unused-port
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-port
    output reg                  init_done,

    // descriptor write from intake
    input wire                    s_desc_valid,
    input wire [`DN_RX_PID_W-1:0] s_desc_pid,
    input wire [ `DN_RXPKT_W-1:0] s_desc_data,

    // packet from the park list
    input  wire                    s_pick_valid,
    output wire                    s_pick_ready,
    input  wire [`DN_RX_PID_W-1:0] s_pick_pid,
    input  wire [   `DN_QPN_W-1:0] s_pick_qpn,
    input  wire                    s_pick_response,
    input  wire [             1:0] s_pick_status,
    input  wire [   `DN_QPS_W-1:0] s_pick_state,
    input  wire [ `DN_CSLOT_W-1:0] s_pick_cslot,
    input  wire [             2:0] s_pick_pmtu,
    // only the SRQ flag is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             7:0] s_pick_flags,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `DN_SRQN_W-1:0] s_pick_srqn,
    input  wire [             4:0] s_pick_min_rnr,
    input  wire                    s_pick_refused,
    input  wire                    s_pick_checked,
    input  wire                    s_pick_bad,

    // end result of the response at the head of the response queue
    output wire [`DN_RX_PID_W-1:0] m_verdict_pid,
    input  wire                    s_verdict_checked,
    input  wire                    s_verdict_bad,

    // receive queue producer index
    output wire                   m_rqpi_valid,
    input  wire                   m_rqpi_ready,
    output wire [`DN_PIREQ_W-1:0] m_rqpi_data,
    // A take answers at a fixed latency of two, so its answer is read by
    // stage timing.
    input  wire                   s_rqpi_rsp_valid,
    input  wire [`DN_PIRSP_W-1:0] s_rqpi_rsp_data,

    // dynamic context half
    input  wire                     s_dynfill_valid,
    input  wire [`DN_DYNFILL_W-1:0] s_dynfill_data,
    input  wire                     s_dynfill_req,
    input  wire                     s_dyngather_valid,
    input  wire [  `DN_CSLOT_W-1:0] s_dyngather_data,
    output reg  [`DN_QPC_DYN_W-1:0] m_gather_data,
    // slot of a put-off state write, above its valid bit
    output wire [    `DN_CSLOT_W:0] write_held,

    // committed requests and response events
    output wire                   m_rxreq_valid,
    input  wire                   m_rxreq_ready,
    output wire [`DN_RXPKT_W-1:0] m_rxreq_data,
    output wire                   m_rspev_valid,
    input  wire                   m_rspev_ready,
    output wire [`DN_RSPEV_W-1:0] m_rspev_data,

    // response packets
    output wire                   m_rxrsp_valid,
    input  wire                   m_rxrsp_ready,
    output wire [`DN_RXPKT_W-1:0] m_rxrsp_data,

    // response dropped at the head of the response queue
    output reg                    m_rspdrop_valid,
    output reg [`DN_RX_PID_W-1:0] m_rspdrop_pid,

    // packet record for the free engine
    output reg                    m_note_valid,
    output reg [`DN_RX_PID_W-1:0] m_note_pid,
    output reg                    m_note_drop,
    output reg                    m_note_unpin,
    output reg [ `DN_CSLOT_W-1:0] m_note_cslot,

    // receive WQE posted behind the one just taken
    output reg                    m_rahead_valid,
    output reg [`DN_RAHEAD_W-1:0] m_rahead_data,

    // QP error notice
    input  wire                   s_qperr_valid,
    input  wire [`DN_QPERR_W-1:0] s_qperr_data,
    output wire                   qperr_room,

    // SRQ WQE of a message cut by its QP's error
    output reg                   m_cut_valid,
    input  wire                  m_cut_ready,
    output reg [`DN_RXCUT_W-1:0] m_cut_data,

    // pin of a QP error notice, released once its slot has been read
    output reg                   m_release_valid,
    output reg [`DN_CSLOT_W-1:0] m_release_cslot,

    // counter pulses
    output reg qp_drop_event,
    output reg rsp_qp_drop_event,
    output reg refuse_event,
    output reg dup_event,
    output reg seq_nak_event,
    output reg rnr_event
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam RSEG_LOW = 256;
  localparam RSEG_W = `DN_QPC_DYN_W - RSEG_LOW;
  localparam OUT_DEPTH = 8;
  localparam OUT_LIMIT = OUT_DEPTH - 3;
  // Seven entries keep the response queue in flops, which pass a word in one
  // cycle.
  localparam RSP_DEPTH = 7;
  localparam RSP_LIMIT = RSP_DEPTH - 3;
  localparam RSP_W = `DN_RXPKT_W + 3;
  localparam PAIR_W = 1 + `DN_RXPKT_W + 1 + `DN_RSPEV_W;
  // Receive WQEs read ahead. The table holds four per QP, and two of them
  // may belong to messages still in progress in the QP's two lanes.
  localparam AHEAD = 2;
  localparam NOTICE_DEPTH = 4;
  localparam CONN_FIELDS_W = `DN_CQN_W + `DN_SRQN_W + 3;
  localparam NOTICE_W = CONN_FIELDS_W + `DN_QPN_W + `DN_CSLOT_W;

  // ==========================================================================
  // Initialization
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  // ==========================================================================
  // Issue, one packet every two cycles
  // ==========================================================================
  reg                    s1_valid_reg;
  reg                    s2_valid_reg;
  reg                    s2_take_reg;
  reg                    s3_valid_reg;
  reg  [`DN_CSLOT_W-1:0] s2_cslot_reg;
  reg                    write_pending_reg;
  wire                   decide_write;
  wire                   pair_space;
  wire                   rsp_space;

  // A packet behind a receive WQE take of its own QP waits one cycle, because
  // its state is only known once the take has been answered.
  wire                   take_hazard = s2_valid_reg & s2_take_reg & (s2_cslot_reg == s_pick_cslot);
  wire                   fill_take;
  wire                   write_blocked = decide_write & fill_take;

  wire cut_issue;

  assign s_pick_ready = init_done & ~s1_valid_reg & ~s_dyngather_valid & ~write_pending_reg &
                        ~write_blocked & ~take_hazard & pair_space & rsp_space & m_rqpi_ready &
                        ~cut_issue;

  wire issue = s_pick_valid & s_pick_ready;
  wire pick_srq = (SRQ_EN != 0) & s_pick_flags[`DN_QPCF_SRQ];

  // ==========================================================================
  // QP error notices
  // ==========================================================================
  // A SEND of several packets holds its SRQ WQE from its first packet on.
  // When its QP enters ERROR first, the rest of the message may never come,
  // so each notice reads the QP's segment through the issue stage like a
  // packet, ahead of the picks. The decision ends a SEND in progress that
  // took an SRQ WQE and hands the WQE's index to the responder. An RQ WQE is
  // left to the doorbell manager's flush range.
  //
  // The completion engine's lookup for the error pinned the slot that the
  // notice names, so the slot still holds the QP here. The decision releases
  // that pin, and the cut carries the notice's receive CQ, SRQ and PMTU
  // because the slot may hold another QP by the time the responder uses them.
  //
  // A cut waits for the responder, so the completion engine sends a notice
  // only while this queue has room.
  wire                   notice_valid;
  wire                   notice_pop;
  wire [   NOTICE_W-1:0] notice_data;
  wire                   notice_room;
  wire [CONN_FIELDS_W-1:0] notice_conn = notice_data[NOTICE_W-1:`DN_QPN_W+`DN_CSLOT_W];
  wire [    `DN_QPN_W-1:0] notice_qpn = notice_data[`DN_QPN_W+`DN_CSLOT_W-1:`DN_CSLOT_W];
  wire [  `DN_CSLOT_W-1:0] notice_cslot = notice_data[`DN_CSLOT_W-1:0];
  reg                      cut_busy_reg;
  reg  [CONN_FIELDS_W-1:0] cut_conn_reg;

  dn_fifo #(
      .WIDTH(NOTICE_W),
      .DEPTH(NOTICE_DEPTH)
  ) u_notice_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_qperr_valid & (SRQ_EN != 0)),
      .s_ready(notice_room),
      .s_data ({s_qperr_data[`DN_QPERR_RCQN],
                s_qperr_data[`DN_QPERR_SRQN],
                s_qperr_data[`DN_QPERR_PMTU],
                s_qperr_data[`DN_QPERR_QPN],
                s_qperr_data[`DN_QPERR_CSLOT]}),
      .m_valid(notice_valid),
      .m_ready(notice_pop),
      .m_data (notice_data),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  assign qperr_room = notice_room;

  wire cut_hazard = s2_valid_reg & s2_take_reg & (s2_cslot_reg == notice_cslot);
  assign cut_issue = notice_valid & ~cut_busy_reg & ~m_cut_valid & init_done & ~s1_valid_reg &
                   ~s_dyngather_valid & ~write_pending_reg & ~write_blocked & ~cut_hazard;

  assign notice_pop = cut_issue;

  always @(posedge clk) begin
    if (cut_issue) begin
      cut_conn_reg <= notice_conn;
    end
  end

  // ==========================================================================
  // Descriptor, dynamic state and cell counter RAMs
  // ==========================================================================
  wire [`DN_RXPKT_W-1:0] desc_rdata;

  dn_ram_1r1w #(
      .DEPTH(`DN_RX_CELLS),
      .WIDTH(`DN_RXPKT_W)
  ) u_desc_ram (
      .clk    (clk),
      .wr_en  (s_desc_valid),
      .wr_addr(s_desc_pid),
      .wr_data(s_desc_data),
      .rd_en  (issue),
      .rd_addr(s_pick_pid),
      .rd_data(desc_rdata)
  );

  wire [  `DN_CSLOT_W-1:0] fill_slot = s_dynfill_data[`DN_DYNFILL_CSLOT];
  wire [`DN_QPC_DYN_W-1:0] fill_dyn = s_dynfill_data[`DN_DYNFILL_DATA];
  // the requester half belongs to other units
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [`DN_QPC_DYN_W-1:0] fill_masked;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       RSEG_W-1:0] fill_segment = fill_masked[`DN_QPC_DYN_W-1:RSEG_LOW];

  always @* begin
    fill_masked                = fill_dyn;
    fill_masked[`DN_DYN_STATE] = {`DN_QPS_W{1'b0}};
  end

  // A fill for a new SQ PSN leaves the responder segment to this stage, which
  // kept taking requests while the connection segment was read.
  assign fill_take = s_dynfill_valid & ~s_dynfill_req;

  reg  [     RSEG_W-1:0] write_data_reg;
  reg  [`DN_CSLOT_W-1:0] write_slot_reg;
  wire [     RSEG_W-1:0] s2_segment;
  wire [`DN_CSLOT_W-1:0] s2_slot;
  wire                   s2_write;
  wire                   pending_write = write_pending_reg & ~fill_take;
  wire                   direct_write = s2_write & ~fill_take & ~write_pending_reg;
  wire [     RSEG_W-1:0] dyn_rdata;

  dn_ram_1r1w #(
      .DEPTH(`DN_CSLOTS),
      .WIDTH(RSEG_W)
  ) u_dyn_ram (
      .clk    (clk),
      .wr_en  (fill_take | pending_write | direct_write),
      .wr_addr(fill_take ? fill_slot : (pending_write ? write_slot_reg : s2_slot)),
      .wr_data(fill_take ? fill_segment : (pending_write ? write_data_reg : s2_segment)),
      .rd_en  (s_dyngather_valid | issue | cut_issue),
      .rd_addr(s_dyngather_valid ? s_dyngather_data : (cut_issue ? notice_cslot : s_pick_cslot)),
      .rd_data(dyn_rdata)
  );

  // a commit write that meets a fill waits one entry deep
  always @(posedge clk) begin
    if (rst) begin
      write_pending_reg <= 1'b0;
    end else if (s2_write & fill_take) begin
      write_pending_reg <= 1'b1;
    end else if (pending_write) begin
      write_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s2_write) begin
      write_slot_reg <= s2_slot;
      write_data_reg <= s2_segment;
    end
  end

  assign write_held = {write_pending_reg, write_slot_reg};

  // newest committed state, read around the RAM
  reg                   bypass_valid_reg;
  reg [`DN_CSLOT_W-1:0] bypass_slot_reg;
  reg [     RSEG_W-1:0] bypass_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      bypass_valid_reg <= 1'b0;
    end else if (s2_write) begin
      bypass_valid_reg <= 1'b1;
    end else if (fill_take && fill_slot == bypass_slot_reg) begin
      bypass_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s2_write) begin
      bypass_slot_reg <= s2_slot;
      bypass_data_reg <= s2_segment;
    end
  end

  // gather, answered three cycles after the request
  reg gather_1_reg;
  reg gather_2_reg;
  reg [RSEG_W-1:0] gather_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      gather_1_reg  <= 1'b0;
      gather_2_reg  <= 1'b0;
      m_gather_data <= {`DN_QPC_DYN_W{1'b0}};
    end else begin
      gather_1_reg  <= s_dyngather_valid;
      gather_2_reg  <= gather_1_reg;
      m_gather_data <= gather_2_reg ? {gather_data_reg, {RSEG_LOW{1'b0}}} : {`DN_QPC_DYN_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (gather_1_reg) begin
      gather_data_reg <= dyn_rdata;
    end
  end

  // ==========================================================================
  // Stage 1: state read, classification, receive WQE take
  // ==========================================================================
  reg [`DN_RX_PID_W-1:0] s1_pid_reg;
  reg [   `DN_QPN_W-1:0] s1_qpn_reg;
  reg                    s1_response_reg;
  reg [             1:0] s1_status_reg;
  reg [   `DN_QPS_W-1:0] s1_state_reg;
  reg [ `DN_CSLOT_W-1:0] s1_cslot_reg;
  reg [             2:0] s1_pmtu_reg;
  reg                    s1_srq_reg;
  reg [  `DN_SRQN_W-1:0] s1_srqn_reg;
  reg [             4:0] s1_min_rnr_reg;
  reg                    s1_refused_reg;
  reg                    s1_checked_reg;
  reg                    s1_bad_reg;
  reg                    s1_cut_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s1_cut_reg   <= 1'b0;
    end else begin
      s1_valid_reg <= issue | cut_issue;
      s1_cut_reg   <= cut_issue;
    end
  end

  always @(posedge clk) begin
    if (issue | cut_issue) begin
      s1_pid_reg      <= s_pick_pid;
      s1_qpn_reg      <= cut_issue ? notice_qpn : s_pick_qpn;
      s1_response_reg <= s_pick_response;
      s1_status_reg   <= s_pick_status;
      s1_state_reg    <= s_pick_state;
      s1_cslot_reg    <= cut_issue ? notice_cslot : s_pick_cslot;
      s1_pmtu_reg     <= s_pick_pmtu;
      s1_srq_reg      <= pick_srq;
      s1_srqn_reg     <= s_pick_srqn;
      s1_min_rnr_reg  <= s_pick_min_rnr;
      s1_refused_reg  <= s_pick_refused;
      s1_checked_reg  <= s_pick_checked;
      s1_bad_reg      <= s_pick_bad;
    end
  end

  wire bypass_hit = bypass_valid_reg & (bypass_slot_reg == s1_cslot_reg);
  wire [RSEG_W-1:0] s1_segment = bypass_hit ? bypass_data_reg : dyn_rdata;
  wire [`DN_QPC_DYN_W-1:0] s1_dyn = {s1_segment, {RSEG_LOW{1'b0}}};
  wire [`DN_PSN_W-1:0] s1_psn = desc_rdata[`DN_RXPKT_PSN];
  wire [`DN_PSN_W-1:0] s1_difference = s1_psn - s1_dyn[`DN_DYN_EPSN];
  // only the message flags are checked before the decision
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] s1_flags = s1_dyn[`DN_DYN_RESP_FLAGS];
  /* verilator lint_on UNUSEDSIGNAL */

  wire                     s1_qp_ok = (s1_status_reg == `DN_CTXS_OK) &
                                      ((s1_state_reg == `DN_QPS_RTR) | (s1_state_reg == `DN_QPS_RTS));

  // opcode groups
  wire [7:0] s1_op = desc_rdata[`DN_RXPKT_OPCODE];
  wire s1_send_first = (s1_op == `DN_OP_SEND_FIRST) | (s1_op == `DN_OP_SEND_ONLY) |
                       (s1_op == `DN_OP_SEND_ONLY_IMM);
  wire s1_send_next = (s1_op == `DN_OP_SEND_MIDDLE) | (s1_op == `DN_OP_SEND_LAST) |
                      (s1_op == `DN_OP_SEND_LAST_IMM);
  wire s1_write_first = (s1_op == `DN_OP_WRITE_FIRST) | (s1_op == `DN_OP_WRITE_ONLY) |
                        (s1_op == `DN_OP_WRITE_ONLY_IMM);
  wire s1_write_next = (s1_op == `DN_OP_WRITE_MIDDLE) | (s1_op == `DN_OP_WRITE_LAST) |
                       (s1_op == `DN_OP_WRITE_LAST_IMM);
  wire s1_read = (s1_op == `DN_OP_READ_REQ);
  wire s1_atomic = (s1_op == `DN_OP_CMP_SWAP) | (s1_op == `DN_OP_FETCH_ADD);
  wire s1_write_imm = (s1_op == `DN_OP_WRITE_LAST_IMM) | (s1_op == `DN_OP_WRITE_ONLY_IMM);

  wire s1_new = (s1_difference == {`DN_PSN_W{1'b0}});
  wire s1_known = s1_send_first | s1_send_next | s1_write_first | s1_write_next | s1_read |
                  s1_atomic;
  wire s1_bad_sequence = (s1_send_next & ~s1_flags[`DN_RSPF_IN_SEND]) |
                         (s1_write_next & ~s1_flags[`DN_RSPF_IN_WRITE]) |
                         ((s1_send_first | s1_write_first | s1_read | s1_atomic) &
                          (s1_flags[`DN_RSPF_IN_SEND] | s1_flags[`DN_RSPF_IN_WRITE]));
  wire s1_too_long = (s1_write_first | s1_read) &
                     (desc_rdata[`DN_RXPKT_DMALEN] > `DN_MAX_MSG_BYTES);
  wire s1_invalid = ~s1_known | s1_bad_sequence | s1_too_long;

  // A new request that the intake refused for room is dropped here. A refused
  // duplicate is always answered, because dropping it would leave only the
  // requester's timer to recover it.
  wire s1_refuse = s1_new & s1_refused_reg;

  // receive WQE take
  wire s1_take = s1_valid_reg & ~s1_cut_reg & ~s1_response_reg & ~s1_bad_reg & s1_qp_ok & ~s1_refuse & s1_new &
                 ~s1_invalid & (s1_send_first | s1_write_imm);

  wire [`DN_QPN_W-1:0] s1_queue = s1_srq_reg ? {{(`DN_QPN_W - `DN_SRQN_W) {1'b0}}, s1_srqn_reg} :
                                               s1_qpn_reg;

  // The cycle after a take has no take of its own, so it looks at the same
  // queue again without taking. The answer says whether the next WQE is
  // posted, and the responder reads it ahead.
  reg peek_reg;
  reg peek_srq_reg;
  reg [`DN_QPN_W-1:0] peek_queue_reg;
  reg [`DN_CSLOT_W-1:0] peek_cslot_reg;
  reg peek_1_reg;
  reg peek_2_reg;
  reg peek_srq_2_reg;
  reg [`DN_QPN_W-1:0] peek_queue_2_reg;
  reg [`DN_CSLOT_W-1:0] peek_cslot_2_reg;

  always @(posedge clk) begin
    if (rst) begin
      peek_reg   <= 1'b0;
      peek_1_reg <= 1'b0;
      peek_2_reg <= 1'b0;
    end else begin
      peek_reg   <= s1_take;
      peek_1_reg <= peek_reg;
      peek_2_reg <= peek_1_reg;
    end
    if (s1_take) begin
      peek_srq_reg   <= s1_srq_reg;
      peek_queue_reg <= s1_queue;
      peek_cslot_reg <= s1_cslot_reg;
    end
    if (peek_1_reg) begin
      peek_srq_2_reg   <= peek_srq_reg;
      peek_queue_2_reg <= peek_queue_reg;
      peek_cslot_2_reg <= peek_cslot_reg;
    end
  end

  assign m_rqpi_valid = s1_take | peek_reg;
  assign m_rqpi_data = s1_take ? {1'b1, s1_srq_reg ? `DN_PIK_SRQ : `DN_PIK_RQ, s1_queue} :
                                 {1'b0, peek_srq_reg ? `DN_PIK_SRQ : `DN_PIK_RQ, peek_queue_reg};

  wire [`DN_IDX_W-1:0] peek_posted = s_rqpi_rsp_data[`DN_PIRSP_PI] -
                                     s_rqpi_rsp_data[`DN_PIRSP_INDEX];
  wire [1:0] peek_count = (peek_posted >= AHEAD) ? AHEAD[1:0] : peek_posted[1:0];

  always @(posedge clk) begin
    if (rst) begin
      m_rahead_valid <= 1'b0;
    end else begin
      m_rahead_valid <= peek_2_reg & s_rqpi_rsp_valid & ~s_rqpi_rsp_data[`DN_PIRSP_EMPTY];
    end
    m_rahead_data[`DN_RAHEAD_SRQ]   <= peek_srq_2_reg;
    m_rahead_data[`DN_RAHEAD_INDEX] <= s_rqpi_rsp_data[`DN_PIRSP_INDEX];
    m_rahead_data[`DN_RAHEAD_QN]    <= peek_queue_2_reg;
    m_rahead_data[`DN_RAHEAD_CSLOT] <= peek_cslot_2_reg;
    m_rahead_data[`DN_RAHEAD_COUNT] <= peek_count;
  end

  // READ response packet count
  wire [3:0] mtu_shift = {1'b0, s1_pmtu_reg} + 4'd7;
  wire [31:0] read_length = desc_rdata[`DN_RXPKT_DMALEN];
  wire [32:0] read_round = {1'b0, read_length} + ((33'd1 << mtu_shift) - 33'd1);
  // a READ of at most 2^31 bytes has fewer than 2^24 packets
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] read_packets_wide = read_round >> mtu_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`DN_PSN_W-1:0] s1_read_packets = (read_length == 32'd0) ? 24'd1
                                                               : read_packets_wide[`DN_PSN_W-1:0];

  // ==========================================================================
  // Stages 2 and 3: a take waits one more cycle for its answer
  // ==========================================================================
  localparam STAGE_W = `DN_RX_PID_W + `DN_QPN_W + 1 + 1 + 1 + 2 + `DN_CSLOT_W + 1 + 5 + 1 + 1 +
                       `DN_RXPKT_W + `DN_QPC_DYN_W + `DN_PSN_W + `DN_PSN_W + 1 + 1;

  wire [STAGE_W-1:0] s1_stage = {
    s1_cut_reg,
    s1_pid_reg,
    s1_qpn_reg,
    s1_response_reg,
    s1_checked_reg,
    s1_bad_reg,
    s1_status_reg,
    s1_cslot_reg,
    s1_srq_reg,
    s1_min_rnr_reg,
    s1_qp_ok,
    s1_refuse,
    desc_rdata,
    s1_dyn,
    s1_difference,
    s1_read_packets,
    s1_invalid
  };
  reg [STAGE_W-1:0] s2_stage_reg;
  reg [STAGE_W-1:0] s3_stage_reg;
  reg s3_took_reg;
  reg s3_fresh_reg;
  reg [`DN_IDX_W-1:0] taken_index_reg;
  reg taken_empty_reg;

  // A packet issued behind a take can reach its decision in the cycle after
  // a commit write was put off by a fill. It waits in stage 3 until the
  // pending write is done, because the RAM takes one write per cycle.
  wire decide_hold = write_pending_reg;
  wire s3_load = s2_valid_reg & (s2_take_reg | decide_hold);

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s3_fresh_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s3_load | (s3_valid_reg & decide_hold);
      s3_fresh_reg <= s3_load;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_stage_reg <= s1_stage;
      s2_take_reg  <= s1_take;
      s2_cslot_reg <= s1_cslot_reg;
    end
    if (s3_load) begin
      s3_stage_reg <= s2_stage_reg;
      s3_took_reg  <= s2_take_reg;
    end
  end

  // take answer, kept while the decision waits
  wire [`DN_IDX_W-1:0] taken_index = s3_fresh_reg ? s_rqpi_rsp_data[`DN_PIRSP_INDEX] :
                                                    taken_index_reg;
  wire taken_empty = s3_fresh_reg ? s_rqpi_rsp_data[`DN_PIRSP_EMPTY] : taken_empty_reg;

  always @(posedge clk) begin
    if (s3_fresh_reg) begin
      taken_index_reg <= s_rqpi_rsp_data[`DN_PIRSP_INDEX];
      taken_empty_reg <= s_rqpi_rsp_data[`DN_PIRSP_EMPTY];
    end
  end

  // decision inputs, from stage 3 after a take or a wait, else from stage 2
  wire                     decide_arrived = s3_valid_reg | (s2_valid_reg & ~s2_take_reg);
  wire                     decide_any = decide_arrived & ~decide_hold;
  wire                     decide_took = s3_valid_reg & s3_took_reg;

  wire                     d_cut;
  wire [ `DN_RX_PID_W-1:0] d_pid;
  wire [    `DN_QPN_W-1:0] d_qpn;
  wire                     d_response;
  wire                     d_checked;
  wire                     d_bad;
  wire [              1:0] d_status;
  wire [  `DN_CSLOT_W-1:0] d_cslot;
  wire                     d_srq;
  wire [              4:0] d_min_rnr;
  wire                     d_qp_ok;
  wire                     d_over;
  wire [  `DN_RXPKT_W-1:0] d_desc;
  wire [`DN_QPC_DYN_W-1:0] d_dyn;
  wire [    `DN_PSN_W-1:0] d_difference;
  wire [    `DN_PSN_W-1:0] d_read_packets;
  wire                     d_invalid;

  assign {d_cut, d_pid, d_qpn, d_response, d_checked, d_bad, d_status, d_cslot, d_srq, d_min_rnr, d_qp_ok, d_over, d_desc,
          d_dyn, d_difference, d_read_packets, d_invalid} =
         s3_valid_reg ? s3_stage_reg : s2_stage_reg;

  // ==========================================================================
  // Decision
  // ==========================================================================
  wire                     decide_valid = decide_any & ~d_cut;
  wire                     request;
  wire                     usable;
  wire                     refuse_nak;
  wire                     is_new;
  wire                     is_duplicate;
  wire                     queue_empty;
  wire                     nak_sent;
  wire                     accept_new;
  wire                     accept_dup_job;
  wire                     to_responder;
  wire                     write_state;
  // the requester half is not written here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_QPC_DYN_W-1:0] next_dyn;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     event_valid;
  wire [  `DN_RSPEV_W-1:0] event_data;
  wire [  `DN_RXPKT_W-1:0] request_data;

  // A request whose frame failed its end checks is freed without a decision.
  wire                     decide_checked = decide_valid & ~d_bad;

  dn_rxp_decide u_decide (
      .decide_valid  (decide_checked),
      .decide_took   (decide_took),
      .d_pid         (d_pid),
      .d_qpn         (d_qpn),
      .d_response    (d_response),
      .d_cslot       (d_cslot),
      .d_srq         (d_srq),
      .d_min_rnr     (d_min_rnr),
      .d_qp_ok       (d_qp_ok),
      .d_over        (d_over),
      .d_desc        (d_desc),
      .d_dyn         (d_dyn),
      .d_difference  (d_difference),
      .d_read_packets(d_read_packets),
      .d_invalid     (d_invalid),
      .taken_index   (taken_index),
      .taken_empty   (taken_empty),
      .ack_coalesce  (cfg[`DN_CFG_ACK_COALESCE]),
      .request       (request),
      .usable        (usable),
      .refuse_nak    (refuse_nak),
      .is_new        (is_new),
      .is_duplicate  (is_duplicate),
      .queue_empty   (queue_empty),
      .nak_sent      (nak_sent),
      .accept_new    (accept_new),
      .accept_dup_job(accept_dup_job),
      .to_responder  (to_responder),
      .write_state   (write_state),
      .next_dyn      (next_dyn),
      .event_valid   (event_valid),
      .event_data    (event_data),
      .request_data  (request_data)
  );

  // cut of a SEND in progress
  // slang lint_off unused-but-set-variable
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [`DN_QPC_DYN_W-1:0] cut_dyn;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-variable
  wire [              7:0] cut_flags = d_dyn[`DN_DYN_RESP_FLAGS];
  wire                     cut_decide = decide_any & d_cut;
  wire                     cut_found = cut_decide & cut_flags[`DN_RSPF_IN_SEND] &
                                       cut_flags[`DN_RSPF_SRQ_WQE];

  always @* begin
    cut_dyn                      = d_dyn;
    cut_dyn[`DN_DYN_RESP_FLAGS] = cut_flags & ~(8'd1 << `DN_RSPF_IN_SEND);
  end

  assign decide_write = (decide_valid & write_state) | cut_found;
  assign s2_write     = decide_write;
  assign s2_slot      = d_cslot;
  assign s2_segment   = cut_found ? cut_dyn[`DN_QPC_DYN_W-1:RSEG_LOW] :
                                    next_dyn[`DN_QPC_DYN_W-1:RSEG_LOW];

  always @(posedge clk) begin
    if (rst) begin
      cut_busy_reg <= 1'b0;
      m_cut_valid  <= 1'b0;
    end else begin
      if (cut_issue) begin
        cut_busy_reg <= 1'b1;
      end else if (cut_decide) begin
        cut_busy_reg <= 1'b0;
      end
      if (cut_found) begin
        m_cut_valid <= 1'b1;
      end else if (m_cut_ready) begin
        m_cut_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cut_found) begin
      m_cut_data[`DN_RXCUT_QPN]    <= d_qpn;
      m_cut_data[`DN_RXCUT_INDEX]  <= d_dyn[`DN_DYN_RCV_WQE];
      m_cut_data[`DN_RXCUT_EPSN]   <= d_dyn[`DN_DYN_EPSN];
      m_cut_data[`DN_RXCUT_OFFSET] <= d_dyn[`DN_DYN_RCV_OFFSET];
      {m_cut_data[`DN_RXCUT_RCQN], m_cut_data[`DN_RXCUT_SRQN], m_cut_data[`DN_RXCUT_PMTU]}
          <= cut_conn_reg;
    end
  end

  // notice pin release, at once in a build without SRQs
  always @(posedge clk) begin
    if (rst) begin
      m_release_valid <= 1'b0;
    end else begin
      m_release_valid <= (SRQ_EN != 0) ? cut_decide : s_qperr_valid;
    end
    m_release_cslot <= (SRQ_EN != 0) ? d_cslot : s_qperr_data[`DN_QPERR_CSLOT];
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // A request and its event leave through one queue, the request first, so the
  // responder has counted a packet before any ACK that covers it.
  wire pair_push = decide_valid & (accept_new | accept_dup_job | event_valid);
  wire [PAIR_W-1:0] pair_in = {accept_new | accept_dup_job, request_data, event_valid, event_data};
  wire pair_valid;
  wire [PAIR_W-1:0] pair_out;
  wire [3:0] pair_count;
  reg pair_sent_reg;

  wire pair_has_request = pair_out[PAIR_W-1];
  wire [`DN_RXPKT_W-1:0] pair_request = pair_out[PAIR_W-2-:`DN_RXPKT_W];
  wire pair_has_event = pair_out[`DN_RSPEV_W];
  wire [`DN_RSPEV_W-1:0] pair_event = pair_out[`DN_RSPEV_W-1:0];

  assign m_rxreq_valid = pair_valid & pair_has_request & ~pair_sent_reg;
  assign m_rxreq_data  = pair_request;
  assign m_rspev_valid = pair_valid & pair_has_event & (~pair_has_request | pair_sent_reg);
  assign m_rspev_data  = pair_event;

  wire request_done = ~pair_has_request | pair_sent_reg | m_rxreq_ready;
  wire pair_pop = pair_valid & (pair_has_event ? (m_rspev_valid & m_rspev_ready) : request_done);

  always @(posedge clk) begin
    if (rst) begin
      pair_sent_reg <= 1'b0;
    end else if (pair_pop) begin
      pair_sent_reg <= 1'b0;
    end else if (m_rxreq_valid & m_rxreq_ready) begin
      pair_sent_reg <= 1'b1;
    end
  end

  dn_fifo #(
      .WIDTH(PAIR_W),
      .DEPTH(OUT_DEPTH)
  ) u_pair_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(pair_push),
      // room is checked by count before a packet issues
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (pair_in),
      .m_valid(pair_valid),
      .m_ready(pair_pop),
      .m_data (pair_out),
      .count  (pair_count)
  );

  // ==========================================================================
  // Response queue
  // ==========================================================================
  // Every response is queued with its delivery bit, which is clear when its
  // QP is not in RTR or RTS, and with the result of its frame end when that
  // was known at the pick. The head leaves once its frame end has been
  // checked, to reliability when it is delivered and good, and to the free
  // engine otherwise. A head picked before its frame end has its result read
  // from the park list into a register, which is used when it names the same
  // packet.
  reg [`DN_RXPKT_W-1:0] response_data;

  always @* begin
    response_data                  = d_desc;
    response_data[`DN_RXPKT_PID]   = d_pid;
    response_data[`DN_RXPKT_CSLOT] = d_cslot;
  end

  wire                    rsp_push = decide_valid & d_response;
  wire                    head_valid;
  wire                    head_pop;
  wire [       RSP_W-1:0] head_data;
  wire [             2:0] rsp_count;
  wire                    head_settled = head_data[RSP_W-1];
  wire                    head_settled_bad = head_data[RSP_W-2];
  wire                    head_deliver = head_data[RSP_W-3];
  wire [`DN_RX_PID_W-1:0] head_pid = head_data[`DN_RXPKT_PID];

  dn_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rsp_push),
      // room is checked by count before a packet issues
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data ({d_checked, d_bad, to_responder, response_data}),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data (head_data),
      .count  (rsp_count)
  );

  reg                    verdict_checked_reg;
  reg                    verdict_bad_reg;
  reg [`DN_RX_PID_W-1:0] verdict_pid_reg;

  assign m_verdict_pid = head_pid;

  always @(posedge clk) begin
    if (rst) begin
      verdict_checked_reg <= 1'b0;
    end else begin
      verdict_checked_reg <= head_valid & ~head_pop & s_verdict_checked;
    end
  end

  always @(posedge clk) begin
    verdict_bad_reg <= s_verdict_bad;
    verdict_pid_reg <= head_pid;
  end

  wire head_checked = head_valid &
                      (head_settled | (verdict_checked_reg & (verdict_pid_reg == head_pid)));
  wire head_bad = head_settled ? head_settled_bad : verdict_bad_reg;
  wire head_pass = head_checked & head_deliver & ~head_bad;
  wire head_drop = head_checked & ~head_pass;

  assign m_rxrsp_valid = head_pass;
  assign m_rxrsp_data  = head_data[`DN_RXPKT_W-1:0];
  assign head_pop      = head_drop | (head_pass & m_rxrsp_ready);

  always @(posedge clk) begin
    if (rst) begin
      m_rspdrop_valid   <= 1'b0;
      rsp_qp_drop_event <= 1'b0;
    end else begin
      m_rspdrop_valid   <= head_drop;
      rsp_qp_drop_event <= head_drop & ~head_bad;
    end
  end

  always @(posedge clk) begin
    m_rspdrop_pid <= head_pid;
  end

  assign pair_space = pair_count <= OUT_LIMIT;
  assign rsp_space  = rsp_count <= RSP_LIMIT;

  // ==========================================================================
  // Packet record and counters
  // ==========================================================================
  wire pinned = d_status == `DN_CTXS_OK;

  always @(posedge clk) begin
    if (rst) begin
      m_note_valid  <= 1'b0;
      qp_drop_event <= 1'b0;
      refuse_event  <= 1'b0;
      dup_event     <= 1'b0;
      seq_nak_event <= 1'b0;
      rnr_event     <= 1'b0;
    end else begin
      m_note_valid  <= decide_valid;
      qp_drop_event <= decide_checked & ~d_response & ~d_qp_ok;
      refuse_event  <= request & d_qp_ok & d_over;
      dup_event     <= usable & is_duplicate;
      seq_nak_event <= usable & ~is_new & ~is_duplicate & ~nak_sent;
      rnr_event     <= (usable & is_new & ~d_invalid & queue_empty) | refuse_nak;
    end
  end

  // Requests handed to the responder are unpinned there; everything else that
  // holds a pin is unpinned here when its cells are freed.
  always @(posedge clk) begin
    m_note_pid   <= d_pid;
    m_note_drop  <= ~(accept_new | accept_dup_job | rsp_push);
    m_note_unpin <= pinned & ~(accept_new | accept_dup_job);
    m_note_cslot <= d_cslot;
  end

endmodule
