// ----------------------------------------------------------------------------
// dn_resp_release.v
// Release of placed packets, completions and errors
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_release #(
    parameter LANES  = 4,
    parameter LANE_W = 2,
    parameter DROPS  = 8
) (
    input wire                   clk,
    input wire                   rst,
    input wire [`DN_WRNUM_W-1:0] wr_issued,
    input wire [`DN_WRNUM_W-1:0] wr_done,

    // finished packets of the lanes
    input  wire [            LANES-1:0] s_release_valid,
    output wire [            LANES-1:0] s_release_ready,
    // fields of the packet record are used as each outcome needs them
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [LANES*`DN_RXPKT_W-1:0] s_release_packet,
    input  wire [            LANES-1:0] s_release_event_only,
    input  wire [            LANES-1:0] s_release_event_valid,
    input  wire [LANES*`DN_RSPEV_W-1:0] s_release_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            LANES-1:0] s_release_dropped,
    input  wire [          3*LANES-1:0] s_release_error,
    input  wire [  LANES*`DN_CQN_W-1:0] s_release_cqn,
    input  wire [ LANES*`DN_SRQN_W-1:0] s_release_srqn,
    input  wire [            LANES-1:0] s_release_job_valid,
    input  wire [ LANES*`DN_RJOB_W-1:0] s_release_job,

    // packet taken from its lane
    output wire              pop_valid,
    output wire [LANE_W-1:0] pop_lane,

    // QPs whose work is dropped, and whether their slots still hold work
    output wire [            DROPS-1:0] drop_valid,
    output wire [  DROPS*`DN_QPN_W-1:0] drop_qpn,
    output wire [DROPS*`DN_CSLOT_W-1:0] drop_cslot,
    input  wire [            DROPS-1:0] drop_active,
    input  wire                         s_qperr_valid,
    input  wire [      `DN_QPERR_W-1:0] s_qperr_data,

    // packet cells and pin
    output reg                    rxdone_valid,
    output reg [`DN_RXDONE_W-1:0] rxdone_data,
    output reg                    punpin_valid,
    output reg [ `DN_UNPIN_W-1:0] punpin_data,

    // completions and errors
    output wire                 m_rcpl_valid,
    input  wire                 m_rcpl_ready,
    output wire [`DN_CPL_W-1:0] m_rcpl_data,
    output wire                 m_rsperr_valid,
    input  wire                 m_rsperr_ready,
    output wire [`DN_CPL_W-1:0] m_rsperr_data,

    // response state updates
    output wire                     m_update_valid,
    input  wire                     m_update_ready,
    output wire [    `DN_QPN_W-1:0] m_update_qpn,
    output wire [  `DN_CSLOT_W-1:0] m_update_cslot,
    output wire                     m_update_ack_valid,
    output wire [              7:0] m_update_ack_syndrome,
    output wire [    `DN_PSN_W-1:0] m_update_ack_psn,
    output wire [    `DN_MSN_W-1:0] m_update_ack_msn,
    output wire                     m_update_ack_msn_valid,
    output wire                     m_update_ring_valid,
    output wire [`DN_RRE_IDX_W-1:0] m_update_ring_index,
    output wire                     m_update_job_valid,
    output wire [   `DN_RJOB_W-1:0] m_update_job,
    output wire                     m_update_dup,
    output wire [  `DN_WRNUM_W-1:0] m_update_mark
);

  // ==========================================================================
  // Sizes and error kinds
  // ==========================================================================
  localparam SEQ_W = `DN_WRNUM_W;
  localparam CPL_DEPTH = 16;
  localparam ERROR_DEPTH = 4;
  localparam UPDATE_DEPTH = 4;
  localparam DRAIN_W = 6;

  localparam ERROR_NONE = 3'd0;
  localparam ERROR_LENGTH = 3'd1;
  localparam ERROR_ACCESS = 3'd2;
  localparam ERROR_HOST = 3'd3;
  localparam ERROR_INVALID = 3'd4;

  localparam UPDATE_W = `DN_QPN_W + `DN_CSLOT_W + 1 + 8 + `DN_PSN_W + `DN_MSN_W + 1 + 1 +
                        `DN_RRE_IDX_W + 1 + `DN_RJOB_W + 1 + SEQ_W;

  // ==========================================================================
  // Stage 0: one lane's release a cycle
  // ==========================================================================
  wire [ LANES-1:0] grant;
  wire [LANE_W-1:0] lane;
  wire              any;
  wire              room;

  dn_rr_arb #(
      .N(LANES)
  ) u_release_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (s_release_valid),
      .advance    (room),
      .grant      (grant),
      .grant_index(lane),
      .grant_valid(any)
  );

  wire [`DN_RXPKT_W-1:0] packet = s_release_packet[lane*`DN_RXPKT_W+:`DN_RXPKT_W];
  wire [`DN_RSPEV_W-1:0] event_data = s_release_event[lane*`DN_RSPEV_W+:`DN_RSPEV_W];
  wire event_only = s_release_event_only[lane];
  // a request the commit stage found invalid is refused here
  wire invalid = packet[`DN_RXPKT_CLASS] == `DN_RXC_INVALID;
  wire [2:0] error = invalid ? ERROR_INVALID : s_release_error[3*lane+:3];
  wire take = any & room;

  assign s_release_ready = take ? grant : {LANES{1'b0}};
  assign pop_valid = take;
  assign pop_lane = lane;

  reg                   r1_valid_reg;
  // the outcome reads the fields it needs of the packet and its event
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_RXPKT_W-1:0] r1_packet_reg;
  reg [`DN_RSPEV_W-1:0] r1_event_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                   r1_event_only_reg;
  reg                   r1_event_valid_reg;
  reg                   r1_dropped_reg;
  reg [            2:0] r1_error_reg;
  reg [  `DN_CQN_W-1:0] r1_cqn_reg;
  reg [ `DN_SRQN_W-1:0] r1_srqn_reg;
  reg                   r1_job_valid_reg;
  reg [ `DN_RJOB_W-1:0] r1_job_reg;

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
      rxdone_valid <= 1'b0;
      punpin_valid <= 1'b0;
    end else begin
      r1_valid_reg <= take;
      rxdone_valid <= take & ~event_only;
      punpin_valid <= take & ~event_only;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      r1_packet_reg      <= packet;
      r1_event_only_reg  <= event_only;
      r1_event_valid_reg <= s_release_event_valid[lane];
      r1_event_reg       <= event_data;
      r1_dropped_reg     <= s_release_dropped[lane];
      r1_error_reg       <= error;
      r1_cqn_reg         <= s_release_cqn[lane*`DN_CQN_W+:`DN_CQN_W];
      r1_srqn_reg        <= s_release_srqn[lane*`DN_SRQN_W+:`DN_SRQN_W];
      r1_job_valid_reg   <= s_release_job_valid[lane];
      r1_job_reg         <= s_release_job[lane*`DN_RJOB_W+:`DN_RJOB_W];
    end
    rxdone_data <= packet[`DN_RXPKT_PID];
    punpin_data <= {`DN_PIN_SHORT, packet[`DN_RXPKT_CSLOT]};
  end

  // ==========================================================================
  // Stage 1: outcome of the packet
  // ==========================================================================
  wire [7:0] op = r1_packet_reg[`DN_RXPKT_OPCODE];
  wire op_send = (op <= `DN_OP_SEND_ONLY_IMM);
  wire op_send_imm = (op == `DN_OP_SEND_LAST_IMM) | (op == `DN_OP_SEND_ONLY_IMM);
  wire op_write_imm = (op == `DN_OP_WRITE_LAST_IMM) | (op == `DN_OP_WRITE_ONLY_IMM);
  wire op_job = (op == `DN_OP_READ_REQ) | (op == `DN_OP_CMP_SWAP) | (op == `DN_OP_FETCH_ADD);
  wire is_new = (r1_packet_reg[`DN_RXPKT_CLASS] == `DN_RXC_NEW);
  wire takes_rwqe = (op_send | op_write_imm) & is_new;
  wire [12:0] payload = r1_packet_reg[`DN_RXPKT_PAYLOAD_LEN];
  wire [`DN_QPN_W-1:0] qpn = r1_event_only_reg ? r1_event_reg[`DN_RSPEV_QPN]
                                               : r1_packet_reg[`DN_RXPKT_QPN];
  wire [`DN_CSLOT_W-1:0] cslot = r1_event_only_reg ? r1_event_reg[`DN_RSPEV_CSLOT]
                                                   : r1_packet_reg[`DN_RXPKT_CSLOT];

  // QPs whose work is dropped
  reg [DROPS-1:0] err_valid_reg;
  reg [DROPS-1:0] err_local_reg;
  reg [`DN_QPN_W-1:0] err_qpn_reg[0:DROPS-1];
  reg [`DN_CSLOT_W-1:0] err_cslot_reg[0:DROPS-1];
  reg [DRAIN_W-1:0] err_drain_reg[0:DROPS-1];
  reg [DROPS-1:0] err_hit;
  reg [DROPS-1:0] err_notice_hit;
  reg [DROPS-1:0] err_free_first;
  reg err_free_found;
  integer slot;

  wire [`DN_QPN_W-1:0] notice_qpn = s_qperr_data[`DN_QPERR_QPN];

  always @* begin
    err_free_first = {DROPS{1'b0}};
    err_free_found = 1'b0;
    for (slot = 0; slot < DROPS; slot = slot + 1) begin
      err_hit[slot] = err_valid_reg[slot] & (err_qpn_reg[slot] == qpn);
      err_notice_hit[slot] = err_valid_reg[slot] & (err_qpn_reg[slot] == notice_qpn);
      if (!err_valid_reg[slot] && !err_free_found) begin
        err_free_first[slot] = 1'b1;
        err_free_found       = 1'b1;
      end
    end
  end

  wire dropped = r1_dropped_reg | (|err_hit);
  wire local_error = r1_valid_reg & ~r1_event_only_reg & ~dropped & (r1_error_reg != ERROR_NONE);
  wire completes = r1_valid_reg & ~r1_event_only_reg & ~dropped & (r1_error_reg == ERROR_NONE) &
                   is_new & r1_packet_reg[`DN_RXPKT_MSG_LAST] & takes_rwqe;
  wire notice_enter = s_qperr_valid & ~(|err_notice_hit) & ~local_error;

  // An entry stays while its QP's slot still holds parked work, and after
  // the QP error notice for as long as the commit stage may still be sending
  // packets of the QP that were committed before the error.
  always @(posedge clk) begin
    if (rst) begin
      err_valid_reg <= {DROPS{1'b0}};
      err_local_reg <= {DROPS{1'b0}};
    end else begin
      for (slot = 0; slot < DROPS; slot = slot + 1) begin
        if (err_valid_reg[slot] && !err_local_reg[slot] && !drop_active[slot] &&
            err_drain_reg[slot] == {DRAIN_W{1'b0}}) begin
          err_valid_reg[slot] <= 1'b0;
        end
        if (s_qperr_valid & err_notice_hit[slot]) begin
          err_local_reg[slot] <= 1'b0;
        end
        if ((local_error | notice_enter) & err_free_first[slot]) begin
          err_valid_reg[slot] <= 1'b1;
          err_local_reg[slot] <= local_error;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < DROPS; slot = slot + 1) begin
      if (s_qperr_valid & (err_notice_hit[slot] | (notice_enter & err_free_first[slot]))) begin
        err_drain_reg[slot] <= {DRAIN_W{1'b1}};
      end else if (err_drain_reg[slot] != {DRAIN_W{1'b0}}) begin
        err_drain_reg[slot] <= err_drain_reg[slot] - 1'b1;
      end
      if (local_error & err_free_first[slot]) begin
        err_qpn_reg[slot]   <= qpn;
        err_cslot_reg[slot] <= cslot;
      end else if (notice_enter & err_free_first[slot]) begin
        err_qpn_reg[slot]   <= notice_qpn;
        err_cslot_reg[slot] <= s_qperr_data[`DN_QPERR_CSLOT];
      end
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < DROPS; entry = entry + 1) begin : g_drop
      assign drop_qpn[entry*`DN_QPN_W+:`DN_QPN_W]       = err_qpn_reg[entry];
      assign drop_cslot[entry*`DN_CSLOT_W+:`DN_CSLOT_W] = err_cslot_reg[entry];
    end
  endgenerate

  assign drop_valid = err_valid_reg;

  // ==========================================================================
  // Receive completions after their data writes are done
  // ==========================================================================
  wire [7:0] receive_opcode = op_write_imm ? `DN_CQE_OP_RECV_WRITE_IMM :
                              op_send_imm ? `DN_CQE_OP_RECV_IMM : `DN_CQE_OP_RECV;
  wire request_srq = r1_packet_reg[`DN_RXPKT_SRQ];
  wire request_solicited = r1_packet_reg[`DN_RXPKT_SOLICITED];
  wire [7:0] receive_flags = ({7'd0, op_send_imm | op_write_imm} << `DN_CQEF_IMM) |
                             ({7'd0, request_srq} << `DN_CQEF_SRQ) |
                             ({7'd0, request_solicited} << `DN_CPLF_SOLICITED);
  reg [`DN_CPL_W-1:0] cpl_in;

  always @* begin
    cpl_in                   = {`DN_CPL_W{1'b0}};
    cpl_in[`DN_CPL_QPN]      = qpn;
    cpl_in[`DN_CPL_CQN]      = r1_cqn_reg;
    cpl_in[`DN_CPL_OPCODE]   = receive_opcode;
    cpl_in[`DN_CPL_STATUS]   = `DN_CQS_SUCCESS;
    cpl_in[`DN_CPL_INDEX]    = r1_packet_reg[`DN_RXPKT_RQ_INDEX];
    cpl_in[`DN_CPL_FLAGS]    = receive_flags;
    cpl_in[`DN_CPL_BYTE_LEN] = r1_packet_reg[`DN_RXPKT_MSG_OFFSET] + {19'd0, payload};
    cpl_in[`DN_CPL_IMM]      = r1_packet_reg[`DN_RXPKT_IMM];
    cpl_in[`DN_CPL_SRQN]     = request_srq ? r1_srqn_reg : {`DN_SRQN_W{1'b0}};
  end

  wire                     cpl_valid;
  wire [`DN_CPL_W+SEQ_W:0] cpl_out;
  wire [              4:0] cpl_count;
  wire                     cpl_ripe;
  wire                     cpl_marker;
  wire                     rcpl_out;
  wire                     rsperr_pop;

  // The write number is taken after the packet's last beat has been issued.
  // An error leaves a marker here and its completion in the error queue, so
  // it is sent after every earlier receive completion.
  dn_fifo #(
      .WIDTH(`DN_CPL_W + SEQ_W + 1),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(completes | local_error),
      // room is checked before the release is taken
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data ({local_error, wr_issued, cpl_in}),
      .m_valid(cpl_valid),
      .m_ready((rcpl_out & m_rcpl_ready) | rsperr_pop),
      .m_data (cpl_out),
      .count  (cpl_count)
  );

  wire [SEQ_W-1:0] cpl_number = cpl_out[`DN_CPL_W+:SEQ_W];
  wire [SEQ_W-1:0] cpl_wait = wr_done - cpl_number;

  assign cpl_ripe     = cpl_valid & ~cpl_wait[SEQ_W-1];
  assign cpl_marker   = cpl_out[`DN_CPL_W+SEQ_W];
  assign rcpl_out     = cpl_ripe & ~cpl_marker;
  assign m_rcpl_valid = rcpl_out;
  assign m_rcpl_data  = cpl_out[`DN_CPL_W-1:0];

  // ==========================================================================
  // Errors after commit: the QP goes to ERROR with a NAK
  // ==========================================================================
  reg [`DN_CQS_W-1:0] error_status;
  reg [4:0] error_nak;

  always @* begin
    case (r1_error_reg)
      ERROR_LENGTH: begin
        error_status = `DN_CQS_LOC_LEN_ERR;
        error_nak    = `DN_NAK_INV_REQ;
      end
      ERROR_ACCESS: begin
        error_status = op_send ? `DN_CQS_LOC_PROT_ERR : `DN_CQS_REM_ACCESS_ERR;
        error_nak    = `DN_NAK_REM_ACCESS;
      end
      ERROR_HOST: begin
        error_status = `DN_CQS_LOC_ACCESS_ERR;
        error_nak    = `DN_NAK_REM_OP;
      end
      ERROR_INVALID: begin
        error_status = `DN_CQS_REM_INV_REQ_ERR;
        error_nak    = `DN_NAK_INV_REQ;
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
    error_in[`DN_CPL_QPN]    = qpn;
    error_in[`DN_CPL_CQN]    = r1_cqn_reg;
    error_in[`DN_CPL_OPCODE] = takes_rwqe ? receive_opcode : 8'd0;
    error_in[`DN_CPL_STATUS] = error_status;
    error_in[`DN_CPL_INDEX]  = r1_packet_reg[`DN_RXPKT_RQ_INDEX];
    error_in[`DN_CPL_FLAGS]  = receive_flags;
    error_in[`DN_CPL_SRQN]   = request_srq ? r1_srqn_reg : {`DN_SRQN_W{1'b0}};
  end

  wire [2:0] error_count;
  wire       error_head_valid;

  dn_fifo #(
      .WIDTH(`DN_CPL_W),
      .DEPTH(ERROR_DEPTH)
  ) u_error_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(local_error),
      // room is checked before the release is taken
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (error_in),
      .m_valid(error_head_valid),
      .m_ready(rsperr_pop),
      .m_data (m_rsperr_data),
      .count  (error_count)
  );

  assign m_rsperr_valid = cpl_ripe & cpl_marker & error_head_valid;
  assign rsperr_pop     = m_rsperr_valid & m_rsperr_ready;

  // ==========================================================================
  // Response state update
  // ==========================================================================
  // A merged or lone ACK, NAK or RNR event takes effect once everything
  // parked before it is placed. A READ or atomic adds its ring entry, and an
  // error after commit becomes a NAK.
  wire [2:0] event_kind = r1_event_reg[`DN_RSPEV_KIND];
  wire event_ack = r1_event_valid_reg & ((event_kind == `DN_RSPK_ACK) |
                                         (event_kind == `DN_RSPK_NAK) |
                                         (event_kind == `DN_RSPK_RNR));
  wire ack_valid = local_error | (~dropped & event_ack);
  wire [7:0] ack_syndrome = local_error ? {`DN_AETH_NAK, error_nak}
                                        : r1_event_reg[`DN_RSPEV_SYNDROME];
  wire [`DN_PSN_W-1:0] ack_psn = local_error ? r1_packet_reg[`DN_RXPKT_PSN]
                                             : r1_event_reg[`DN_RSPEV_PSN];
  wire ring_valid = ~r1_event_only_reg & ~dropped & (r1_error_reg == ERROR_NONE) & is_new & op_job;
  wire job_valid = ~dropped & r1_job_valid_reg;
  // a duplicate READ or atomic always reaches the state, found or dropped, so
  // its record of being in flight is cleared
  wire dup_done = ~r1_event_only_reg & (r1_packet_reg[`DN_RXPKT_CLASS] == `DN_RXC_DUP) & op_job;
  wire update_push = r1_valid_reg & (ack_valid | ring_valid | job_valid | dup_done);

  wire [UPDATE_W-1:0] update_in = {
    qpn,
    cslot,
    ack_valid,
    ack_syndrome,
    ack_psn,
    r1_event_reg[`DN_RSPEV_MSN],
    r1_event_valid_reg,
    ring_valid,
    r1_packet_reg[`DN_RXPKT_RRE_INDEX],
    job_valid,
    r1_job_reg,
    dup_done,
    wr_issued
  };
  wire [UPDATE_W-1:0] update_out;
  wire [2:0] update_count;

  dn_fifo #(
      .WIDTH(UPDATE_W),
      .DEPTH(UPDATE_DEPTH)
  ) u_update_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(update_push),
      // room is checked before the release is taken
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (update_in),
      .m_valid(m_update_valid),
      .m_ready(m_update_ready),
      .m_data (update_out),
      .count  (update_count)
  );

  assign {m_update_qpn, m_update_cslot, m_update_ack_valid, m_update_ack_syndrome,
          m_update_ack_psn, m_update_ack_msn, m_update_ack_msn_valid, m_update_ring_valid,
          m_update_ring_index,
          m_update_job_valid, m_update_job, m_update_dup, m_update_mark} = update_out;

  // Every queue keeps room for the packet in stage 1 and the one taken now,
  // and a packet that reports an error needs a free drop entry.
  assign room = (cpl_count <= CPL_DEPTH - 2) & (error_count <= ERROR_DEPTH - 2) &
                (update_count <= UPDATE_DEPTH - 2) &
                ((error == ERROR_NONE) | (err_free_found & ~r1_valid_reg));

endmodule
