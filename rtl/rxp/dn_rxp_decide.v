// ----------------------------------------------------------------------------
// dn_rxp_decide.v
// Commit decision of one request against its QP state
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rxp_decide (
    // packet and state at the decision
    input wire                     decide_valid,
    input wire                     decide_took,
    input wire [ `DN_RX_PID_W-1:0] d_pid,
    input wire [    `DN_QPN_W-1:0] d_qpn,
    input wire                     d_response,
    input wire [  `DN_CSLOT_W-1:0] d_cslot,
    input wire                     d_srq,
    input wire [              4:0] d_min_rnr,
    input wire                     d_qp_ok,
    input wire                     d_over,
    input wire [  `DN_RXPKT_W-1:0] d_desc,
    input wire [`DN_QPC_DYN_W-1:0] d_dyn,
    input wire [    `DN_PSN_W-1:0] d_difference,
    input wire [    `DN_PSN_W-1:0] d_read_packets,
    input wire                     d_invalid,

    // receive WQE take answer and ACK coalescing count
    input wire [`DN_IDX_W-1:0] taken_index,
    input wire                 taken_empty,
    input wire [          7:0] ack_coalesce,

    // outcome
    output wire                     request,
    output wire                     usable,
    output wire                     refuse_nak,
    output wire                     is_new,
    output wire                     is_duplicate,
    output wire                     queue_empty,
    output wire                     nak_sent,
    output wire                     accept_new,
    output wire                     accept_dup_job,
    output wire                     to_responder,
    output reg                      write_state,
    // the requester half of the next state is not used
    /* verilator lint_off UNUSEDSIGNAL */
    output reg  [`DN_QPC_DYN_W-1:0] next_dyn,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                      event_valid,
    output reg  [  `DN_RSPEV_W-1:0] event_data,
    output reg  [  `DN_RXPKT_W-1:0] request_data
);

  // opcode groups
  wire [7:0] op = d_desc[`DN_RXPKT_OPCODE];
  wire op_send_first = (op == `DN_OP_SEND_FIRST) | (op == `DN_OP_SEND_ONLY) |
                       (op == `DN_OP_SEND_ONLY_IMM);
  wire op_send_next = (op == `DN_OP_SEND_MIDDLE) | (op == `DN_OP_SEND_LAST) |
                      (op == `DN_OP_SEND_LAST_IMM);
  wire op_write_first = (op == `DN_OP_WRITE_FIRST) | (op == `DN_OP_WRITE_ONLY) |
                        (op == `DN_OP_WRITE_ONLY_IMM);
  wire op_write_next = (op == `DN_OP_WRITE_MIDDLE) | (op == `DN_OP_WRITE_LAST) |
                       (op == `DN_OP_WRITE_LAST_IMM);
  wire op_last = (op == `DN_OP_SEND_LAST) | (op == `DN_OP_SEND_LAST_IMM) |
                 (op == `DN_OP_SEND_ONLY) | (op == `DN_OP_SEND_ONLY_IMM) |
                 (op == `DN_OP_WRITE_LAST) | (op == `DN_OP_WRITE_LAST_IMM) |
                 (op == `DN_OP_WRITE_ONLY) | (op == `DN_OP_WRITE_ONLY_IMM);
  wire op_read = (op == `DN_OP_READ_REQ);
  wire op_atomic = (op == `DN_OP_CMP_SWAP) | (op == `DN_OP_FETCH_ADD);

  // current state
  wire [`DN_PSN_W-1:0] epsn = d_dyn[`DN_DYN_EPSN];
  wire [`DN_MSN_W-1:0] msn = d_dyn[`DN_DYN_MSN];
  wire [7:0] flags = d_dyn[`DN_DYN_RESP_FLAGS];
  wire [7:0] ack_count = d_dyn[`DN_DYN_ACK_CNT];
  wire [`DN_RRE_IDX_W-1:0] rre_tail = d_dyn[`DN_DYN_RRE_TAIL];
  wire [`DN_IDX_W-1:0] saved_index = d_dyn[`DN_DYN_RCV_WQE];
  wire [31:0] offset = d_dyn[`DN_DYN_RCV_OFFSET];
  wire [12:0] payload = d_desc[`DN_RXPKT_PAYLOAD_LEN];

  assign is_new = (d_difference == {`DN_PSN_W{1'b0}});
  assign is_duplicate = d_difference[`DN_PSN_W-1];
  assign queue_empty = decide_took & taken_empty;
  wire coalesce_limit = ({1'b0, ack_count} + 9'd1) >= {1'b0, ack_coalesce};

  assign request = decide_valid & ~d_response;
  assign usable = request & d_qp_ok & ~d_over;
  assign refuse_nak = request & d_qp_ok & d_over;
  assign accept_new = usable & is_new & ~queue_empty;
  assign accept_dup_job = usable & is_duplicate & (op_read | op_atomic);
  assign to_responder = decide_valid & d_response & d_qp_ok;

  // next state and outputs
  reg [7:0] next_flags;

  always @* begin
    next_dyn                      = d_dyn;
    next_flags                    = flags;
    event_valid                   = 1'b0;
    event_data                    = {`DN_RSPEV_W{1'b0}};
    request_data                  = d_desc;
    write_state                   = 1'b0;

    event_data[`DN_RSPEV_QPN]     = d_qpn;
    event_data[`DN_RSPEV_CSLOT]   = d_cslot;
    event_data[`DN_RSPEV_MSN]     = msn;

    request_data[`DN_RXPKT_PID]   = d_pid;
    request_data[`DN_RXPKT_CSLOT] = d_cslot;
    request_data[`DN_RXPKT_CLASS] = `DN_RXC_NEW;
    request_data[`DN_RXPKT_SRQ]   = d_srq;

    // Every refused arrival of the expected PSN sends an RNR NAK, so a resend
    // that is refused again is resent after the RNR delay and not after the
    // requester's timer. A sequence NAK would be ignored by a requester that
    // is still recovering from an earlier loss.
    if (refuse_nak) begin
      write_state                    = 1'b1;
      next_flags[`DN_RSPF_NAK_SENT]  = 1'b1;
      event_valid                    = 1'b1;
      event_data[`DN_RSPEV_KIND]     = `DN_RSPK_RNR;
      event_data[`DN_RSPEV_PSN]      = epsn;
      event_data[`DN_RSPEV_SYNDROME] = {`DN_AETH_RNR, d_min_rnr};
    end

    if (usable) begin
      if (is_new) begin
        if (d_invalid) begin
          // The responder refuses the request at its release with a NAK
          // and moves the QP to ERROR. The flag drops later requests
          // without a sequence NAK meanwhile.
          write_state                    = 1'b1;
          next_flags[`DN_RSPF_NAK_SENT]  = 1'b1;
          request_data[`DN_RXPKT_CLASS]  = `DN_RXC_INVALID;
        end else if (queue_empty) begin
          // The refusal sets the sequence NAK flag too, so the rest of the
          // refused message is dropped without a sequence NAK of its own.
          write_state                    = 1'b1;
          next_flags[`DN_RSPF_NAK_SENT]  = 1'b1;
          event_valid                    = 1'b1;
          event_data[`DN_RSPEV_KIND]     = `DN_RSPK_RNR;
          event_data[`DN_RSPEV_PSN]      = epsn;
          event_data[`DN_RSPEV_SYNDROME] = {`DN_AETH_RNR, d_min_rnr};
        end else begin
          write_state                   = 1'b1;
          next_dyn[`DN_DYN_EPSN]        = epsn + (op_read ? d_read_packets : 24'd1);
          next_flags[`DN_RSPF_NAK_SENT] = 1'b0;

          // receive WQE of the message
          if (decide_took) begin
            request_data[`DN_RXPKT_RQ_INDEX] = taken_index;
            next_dyn[`DN_DYN_RCV_WQE]        = taken_index;
            next_flags[`DN_RSPF_SRQ_WQE]     = d_srq;
          end else if (op_send_next) begin
            request_data[`DN_RXPKT_RQ_INDEX] = saved_index;
          end

          // message position and running offset
          request_data[`DN_RXPKT_MSG_FIRST] = op_send_first | op_write_first | op_read | op_atomic;
          request_data[`DN_RXPKT_MSG_LAST]  = op_last | op_read | op_atomic;
          if (op_send_first | op_write_first) begin
            request_data[`DN_RXPKT_MSG_OFFSET] = 32'd0;
            next_dyn[`DN_DYN_RCV_OFFSET]       = {19'd0, payload};
          end else if (op_send_next | op_write_next) begin
            request_data[`DN_RXPKT_MSG_OFFSET] = offset;
            next_dyn[`DN_DYN_RCV_OFFSET]       = offset + {19'd0, payload};
          end
          if (op_write_first) begin
            next_dyn[`DN_DYN_WR_VA]   = d_desc[`DN_RXPKT_RADDR];
            next_dyn[`DN_DYN_WR_RKEY] = d_desc[`DN_RXPKT_RKEY];
          end else if (op_write_next) begin
            request_data[`DN_RXPKT_RADDR] = d_dyn[`DN_DYN_WR_VA];
            request_data[`DN_RXPKT_RKEY]  = d_dyn[`DN_DYN_WR_RKEY];
          end
          next_flags[`DN_RSPF_IN_SEND]  = (op_send_first | op_send_next) & ~op_last;
          next_flags[`DN_RSPF_IN_WRITE] = (op_write_first | op_write_next) & ~op_last;

          // message sequence number
          if (op_last | op_read | op_atomic) begin
            next_dyn[`DN_DYN_MSN] = msn + 1'b1;
          end
          event_data[`DN_RSPEV_MSN] = next_dyn[`DN_DYN_MSN];
          event_data[`DN_RSPEV_PSN] = d_desc[`DN_RXPKT_PSN];

          // responder resource ring or coalesced ACK
          if (op_read | op_atomic) begin
            request_data[`DN_RXPKT_RRE_INDEX] = rre_tail;
            next_dyn[`DN_DYN_RRE_TAIL]        = rre_tail + 1'b1;
            event_valid                       = 1'b1;
            event_data[`DN_RSPEV_KIND]        = op_read ? `DN_RSPK_READ : `DN_RSPK_ATOMIC;
            event_data[`DN_RSPEV_RRE_INDEX]   = rre_tail;
            event_data[`DN_RSPEV_SYNDROME]    = {`DN_AETH_ACK, `DN_AETH_CREDIT_NONE};
            next_dyn[`DN_DYN_ACK_CNT]         = 8'd0;
            next_flags[`DN_RSPF_ACK_PEND]     = 1'b0;
          end else if (d_desc[`DN_RXPKT_ACKREQ] | op_last | coalesce_limit) begin
            event_valid                    = 1'b1;
            event_data[`DN_RSPEV_KIND]     = `DN_RSPK_ACK;
            event_data[`DN_RSPEV_SYNDROME] = {`DN_AETH_ACK, `DN_AETH_CREDIT_NONE};
            next_dyn[`DN_DYN_ACK_CNT]      = 8'd0;
            next_dyn[`DN_DYN_ACK_PSN]      = d_desc[`DN_RXPKT_PSN];
            next_flags[`DN_RSPF_ACK_PEND]  = 1'b0;
          end else begin
            next_dyn[`DN_DYN_ACK_CNT]     = ack_count + 1'b1;
            next_flags[`DN_RSPF_ACK_PEND] = 1'b1;
          end
        end
      end else if (is_duplicate) begin
        // A duplicate READ or atomic takes no new ring entry: the responder
        // answers it from the entry holding its PSN.
        request_data[`DN_RXPKT_CLASS]     = `DN_RXC_DUP;
        request_data[`DN_RXPKT_MSG_FIRST] = 1'b1;
        request_data[`DN_RXPKT_MSG_LAST]  = 1'b1;
        if (!(op_read | op_atomic)) begin
          event_valid                    = 1'b1;
          event_data[`DN_RSPEV_KIND]     = `DN_RSPK_ACK;
          event_data[`DN_RSPEV_PSN]      = epsn - 1'b1;
          event_data[`DN_RSPEV_SYNDROME] = {`DN_AETH_ACK, `DN_AETH_CREDIT_NONE};
        end
      end else if (!flags[`DN_RSPF_NAK_SENT]) begin
        write_state                    = 1'b1;
        next_flags[`DN_RSPF_NAK_SENT]  = 1'b1;
        event_valid                    = 1'b1;
        event_data[`DN_RSPEV_KIND]     = `DN_RSPK_NAK;
        event_data[`DN_RSPEV_PSN]      = epsn;
        event_data[`DN_RSPEV_SYNDROME] = {`DN_AETH_NAK, `DN_NAK_PSN_SEQ};
      end
    end
    next_dyn[`DN_DYN_RESP_FLAGS] = next_flags;
  end


  assign nak_sent = flags[`DN_RSPF_NAK_SENT];

endmodule
