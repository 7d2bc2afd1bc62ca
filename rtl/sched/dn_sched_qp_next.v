// ----------------------------------------------------------------------------
// dn_sched_qp_next.v
// Next per-slot state of one operation
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_qp_next (
    // the operation
    input wire                   op_valid,
    input wire [  `DN_SOP_W-1:0] op_kind,
    input wire [`DN_CSLOT_W-1:0] op_cslot,
    input wire [`DN_WSLOT_W-1:0] op_wslot,
    input wire                   op_engine,
    input wire [            7:0] op_gen,
    input wire [           31:0] op_offset,
    input wire [  `DN_PSN_W-1:0] op_psn,
    input wire                   op_done,
    input wire                   op_packet,
    input wire                   op_release,
    input wire                   op_set_error,
    input wire                   op_rd_inc,
    input wire [            7:0] op_ack_count,
    input wire                   op_first_write,
    input wire [  `DN_PSN_W-1:0] op_last_psn,
    input wire [`DN_SCONN_W-1:0] op_conn,
    input wire [           15:0] op_sq_index,
    // Records keep every field, and each operation reads only some.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ `DN_WQEV_W-1:0] op_wqev,
    input wire [            511:0] op_fill,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                   op_drop,
    input wire                   op_purge,
    input wire                   op_refetch,
    input wire                   op_fail,
    input wire                   op_rgen,

    // records read for it
    input wire [`DN_SQ_W-1:0] qp,
    input wire [`DN_SP_W-1:0] first_rec,
    input wire [`DN_SN_W-1:0] next_rec,

    // results
    output reg [   `DN_SQ_W-1:0] qp_next,
    output reg                   qp_write,
    output reg                   push,
    output reg                   ok,
    output reg                   first_write,
    output reg [   `DN_SP_W-1:0] first_data,
    output reg                   next_write,
    output reg [`DN_WSLOT_W-1:0] next_addr,
    output reg                   info_write,
    output reg                   use_inc,
    output reg                   use_dec,
    output reg                   retire_set,
    output reg                   park,
    output reg                   unpark,

    // packet table commands
    output reg                   disc_valid,
    output reg [`DN_CSLOT_W-1:0] disc_cslot,
    output reg                   disc_kind,
    output reg [  `DN_PSN_W-1:0] disc_psn,
    output reg                   pause_valid,
    output reg [`DN_CSLOT_W-1:0] pause_cslot,
    output reg                   pause_set
);

  // classes 0 to 7 use the low three bits of the class field
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] wqev_class = op_wqev[`DN_WQEV_CLASS];
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [         31:0] rewind_offset;
  reg  [`DN_PSN_W-1:0] rewind_delta;
  reg                  reposition;

  wire [          4:0] pmtu_shift = {2'b00, qp[`DN_SQ_PMTU]} + 5'd7;

  always @(*) begin
    qp_next       = qp;
    qp_write      = 1'b0;
    push          = 1'b0;
    ok            = 1'b1;
    first_write   = 1'b0;
    first_data    = {1'b1, op_last_psn, op_psn};
    next_write    = 1'b0;
    next_addr     = qp[`DN_SQ_TAIL];
    info_write    = 1'b0;
    use_inc       = 1'b0;
    use_dec       = 1'b0;
    retire_set    = 1'b0;
    park          = 1'b0;
    unpark        = 1'b0;
    reposition    = 1'b0;
    rewind_delta  = op_psn - first_rec[`DN_SP_PSN];
    rewind_offset = first_rec[`DN_SP_VALID] ? ({8'd0, rewind_delta} << pmtu_shift) : 32'd0;
    disc_valid    = 1'b0;
    disc_cslot    = op_cslot;
    disc_kind     = `DN_DISC_ALL;
    disc_psn      = op_psn;
    pause_valid   = 1'b0;
    pause_cslot   = op_cslot;
    pause_set     = 1'b0;

    if (op_valid) begin
      case (op_kind)
        `DN_SOP_LOAD_WQE: begin
          use_inc = op_engine;
        end

        `DN_SOP_CONN: begin
          qp_write                   = 1'b1;
          qp_next[`DN_SQ_CONN_VALID] = 1'b1;
          qp_next[`DN_SQ_PMTU]       = op_conn[`DN_SCONN_PMTU];
          qp_next[`DN_SQ_PD]         = op_conn[`DN_SCONN_PD];
          qp_next[`DN_SQ_MAX_RD]     = op_conn[`DN_SCONN_MAX_RD];
          qp_next[`DN_SQ_RETRY_CNT]  = op_conn[`DN_SCONN_RETRY_CNT];
          qp_next[`DN_SQ_RNR_RETRY]  = op_conn[`DN_SCONN_RNR_RETRY];
          qp_next[`DN_SQ_TIMEOUT]    = op_conn[`DN_SCONN_TIMEOUT];
          qp_next[`DN_SQ_SCQN]       = op_conn[`DN_SCONN_SCQN];
        end

        `DN_SOP_COMMIT: begin
          use_dec = !op_packet || (qp[`DN_SQ_GEN] != op_gen);
          if (qp[`DN_SQ_GEN] != op_gen) begin
            ok = 1'b0;
          end else begin
            qp_write                  = 1'b1;
            qp_next[`DN_SQ_OFFSET]    = op_offset;
            qp_next[`DN_SQ_PSN]       = op_psn;
            qp_next[`DN_SQ_ACK_COUNT] = op_ack_count;
            qp_next[`DN_SQ_RD_OUT]    = qp[`DN_SQ_RD_OUT] + {4'd0, op_rd_inc};
            if ($signed(op_psn - qp[`DN_SQ_FLOOR]) >= 0) begin
              qp_next[`DN_SQ_SKIP] = 1'b0;
            end
            if (op_set_error) begin
              qp_next[`DN_SQ_FAILED] = 1'b1;
            end
            if (op_done) begin
              qp_next[`DN_SQ_OFFSET]     = 32'd0;
              qp_next[`DN_SQ_SEND_INDEX] = op_sq_index + 1'b1;
              if (next_rec[`DN_SN_VALID]) begin
                qp_next[`DN_SQ_CUR] = next_rec[`DN_SN_SLOT];
              end else begin
                qp_next[`DN_SQ_CUR_VALID] = 1'b0;
              end
            end
            first_write = op_first_write;
            first_data  = {1'b1, op_last_psn, qp[`DN_SQ_PSN]};
          end
          if (ok && !qp_next[`DN_SQ_CUR_VALID]) begin
            qp_next[`DN_SQ_QUEUED] = 1'b0;
          end else if (ok) begin
            push = 1'b1;
          end
        end

        `DN_SOP_REQUEUE: begin
          use_dec = op_release;
          push    = 1'b1;
        end

        // A WQE, a resume, a credit, a rewind or an error that came while
        // the QP was staged found it queued and did not push it, so a park
        // that is no longer due puts the QP back in its ring instead.
        `DN_SOP_PARK: begin
          use_dec = op_release;
          if (qp[`DN_SQ_CUR_VALID] && (!qp[`DN_SQ_PAUSED] || qp[`DN_SQ_ERROR])) begin
            push = 1'b1;
          end else begin
            qp_write               = 1'b1;
            qp_next[`DN_SQ_QUEUED] = 1'b0;
          end
        end

        // The operation's offset holds the READ count that the staging step
        // saw.
        `DN_SOP_CREDIT_PARK: begin
          use_dec = op_release;
          if (qp[`DN_SQ_ERROR] || (qp[`DN_SQ_GEN] != op_gen) ||
              (qp[`DN_SQ_RD_OUT] < op_offset[4:0])) begin
            push = 1'b1;
          end else begin
            qp_write                    = 1'b1;
            qp_next[`DN_SQ_QUEUED]      = 1'b0;
            qp_next[`DN_SQ_CREDIT_WAIT] = 1'b1;
          end
        end

        // A WQE fetched for a QP that has since been parked is freed unseen,
        // and fetched again after the unpark. One announced before the park
        // carries the release generation before it.
        `DN_SOP_WQEV: if (op_wqev[`DN_WQEV_STALE] || qp[`DN_SQ_RELEASED] ||
                          (op_wqev[`DN_WQEV_RGEN] != qp[`DN_SQ_RGEN])) begin
          info_write = 1'b1;
          retire_set = 1'b1;
        end else begin
          qp_write                   = 1'b1;
          info_write                 = 1'b1;
          first_write                = 1'b1;
          first_data                 = {`DN_SP_W{1'b0}};
          qp_next[`DN_SQ_TAIL]       = op_wslot;
          qp_next[`DN_SQ_LIST_VALID] = 1'b1;
          qp_next[`DN_SQ_QPN]        = op_wqev[`DN_WQEV_QPN];
          qp_next[`DN_SQ_CLASS]      = wqev_class[2:0];
          next_write                 = qp[`DN_SQ_LIST_VALID];
          if (!qp[`DN_SQ_CUR_VALID]) begin
            qp_next[`DN_SQ_CUR]       = op_wslot;
            qp_next[`DN_SQ_CUR_VALID] = 1'b1;
            qp_next[`DN_SQ_OFFSET]    = 32'd0;
          end
          if (!qp[`DN_SQ_QUEUED] && !qp[`DN_SQ_PAUSED] && !qp[`DN_SQ_CREDIT_WAIT]) begin
            qp_next[`DN_SQ_QUEUED] = 1'b1;
            push                   = 1'b1;
          end
        end

        `DN_SOP_REWIND, `DN_SOP_ACK_ADVANCE: begin
          reposition = (op_kind == `DN_SOP_REWIND) ||
              ($signed(qp[`DN_SQ_PSN] - op_psn) < 0);
          disc_valid = 1'b1;
          disc_kind = (op_kind == `DN_SOP_REWIND) ? `DN_DISC_ALL : `DN_DISC_BELOW;
          if (reposition) begin
            qp_write                  = 1'b1;
            qp_next[`DN_SQ_GEN]       = qp[`DN_SQ_GEN] + 1'b1;
            qp_next[`DN_SQ_CUR]       = op_wslot;
            qp_next[`DN_SQ_CUR_VALID] = 1'b1;
            qp_next[`DN_SQ_OFFSET]    = rewind_offset;
            // A PSN past the whole WQE moves on to its successor, so the
            // slot that is being retired is never read again.
            if (first_rec[`DN_SP_VALID] && ($signed(
                    op_psn - first_rec[`DN_SP_LAST]
                ) > 0)) begin
              qp_next[`DN_SQ_OFFSET]    = 32'd0;
              qp_next[`DN_SQ_CUR]       = next_rec[`DN_SN_SLOT];
              qp_next[`DN_SQ_CUR_VALID] = next_rec[`DN_SN_VALID];
            end
            qp_next[`DN_SQ_PSN]       = op_psn;
            qp_next[`DN_SQ_ACK_COUNT] = 8'd0;
            // A credit wait belongs to a later WQE that was never sent, and
            // its credit may only come back once the WQEs sent again here
            // retire. The wait is dropped, and that WQE meets the credit
            // check again when it is staged.
            qp_next[`DN_SQ_CREDIT_WAIT] = 1'b0;
            if (!qp[`DN_SQ_QUEUED] && !qp[`DN_SQ_PAUSED] && qp_next[`DN_SQ_CUR_VALID]) begin
              qp_next[`DN_SQ_QUEUED] = 1'b1;
              push                   = 1'b1;
            end
          end
        end

        // A refetch sends again from the oldest WQE's first PSN, which was
        // set at the release, and its packets below una are created
        // discarded. A later refetch notice only raises that floor. A
        // failing refetch marks the QP so that its WQEs come back to
        // reliability without a packet.
        `DN_SOP_RETIRE: if (op_refetch) begin
          if (qp[`DN_SQ_RELEASED]) begin
            qp_write                = 1'b1;
            qp_next[`DN_SQ_RELEASED] = 1'b0;
            unpark                  = 1'b1;
            if (op_fail) begin
              qp_next[`DN_SQ_ERROR] = 1'b1;
            end
          end
          if (($signed(qp[`DN_SQ_PSN] - op_psn) < 0) &&
              (!qp[`DN_SQ_SKIP] || ($signed(qp[`DN_SQ_FLOOR] - op_psn) < 0))) begin
            qp_write              = 1'b1;
            qp_next[`DN_SQ_SKIP]  = 1'b1;
            qp_next[`DN_SQ_FLOOR] = op_psn;
          end
        end else if (!(op_purge && first_rec[`DN_SP_VALID])) begin
          retire_set = 1'b1;
          // A WQE cut short by an error may retire while it is still the
          // current one, and its slot is freed once no packet uses it, so
          // the QP moves on to the successor as if the WQE had been sent
          // whole. The new generation fails a commit that still holds the
          // old slot. A drop or purge never meets the current WQE, which
          // the release has cleared.
          if (!op_drop && !op_purge && qp[`DN_SQ_CUR_VALID] && (qp[`DN_SQ_CUR] == op_wslot)) begin
            qp_write                    = 1'b1;
            qp_next[`DN_SQ_GEN]         = qp[`DN_SQ_GEN] + 1'b1;
            qp_next[`DN_SQ_CUR]         = next_rec[`DN_SN_SLOT];
            qp_next[`DN_SQ_CUR_VALID]   = next_rec[`DN_SN_VALID];
            qp_next[`DN_SQ_OFFSET]      = 32'd0;
            qp_next[`DN_SQ_SEND_INDEX]  = op_sq_index + 1'b1;
            qp_next[`DN_SQ_CREDIT_WAIT] = 1'b0;
            if (first_rec[`DN_SP_VALID] &&
                ($signed(first_rec[`DN_SP_LAST] - qp[`DN_SQ_PSN]) >= 0)) begin
              qp_next[`DN_SQ_PSN] = first_rec[`DN_SP_LAST] + 1'b1;
            end
            if (!qp[`DN_SQ_QUEUED] && qp_next[`DN_SQ_CUR_VALID] &&
                (!qp[`DN_SQ_PAUSED] || qp[`DN_SQ_ERROR])) begin
              qp_next[`DN_SQ_QUEUED] = 1'b1;
              push                   = 1'b1;
            end
          end
          // The last WQE of the list retiring empties the list, so a later
          // WQE is never linked behind a slot that is freed and refetched.
          if (qp[`DN_SQ_LIST_VALID] && (qp[`DN_SQ_TAIL] == op_wslot)) begin
            qp_write                   = 1'b1;
            qp_next[`DN_SQ_LIST_VALID] = 1'b0;
          end
          // The first WQE dropped by a release is the oldest, and its first
          // PSN is where sending resumes after the refetch. Its drop carries
          // the new release generation, and the drops of ranges that were
          // on their way carry the same one. Packets already staged are
          // kept and leave as usual, because no response would come for
          // them if they were thrown away.
          if (op_drop && (op_rgen != qp[`DN_SQ_RGEN])) begin
            qp_write                  = 1'b1;
            qp_next[`DN_SQ_RELEASED]  = 1'b1;
            qp_next[`DN_SQ_FAILED]    = 1'b0;
            qp_next[`DN_SQ_RGEN]      = op_rgen;
            qp_next[`DN_SQ_SKIP]      = 1'b0;
            qp_next[`DN_SQ_GEN]       = qp[`DN_SQ_GEN] + 1'b1;
            qp_next[`DN_SQ_CUR_VALID] = 1'b0;
            qp_next[`DN_SQ_OFFSET]    = 32'd0;
            qp_next[`DN_SQ_PSN]       = op_psn;
            qp_next[`DN_SQ_ACK_COUNT] = 8'd0;
            park                      = 1'b1;
          end
        end

        `DN_SOP_PAUSE: begin
          qp_write               = 1'b1;
          qp_next[`DN_SQ_PAUSED] = 1'b1;
          pause_valid            = 1'b1;
          pause_set              = 1'b1;
        end

        `DN_SOP_RESUME: begin
          qp_write               = 1'b1;
          qp_next[`DN_SQ_PAUSED] = 1'b0;
          pause_valid            = 1'b1;
          if (!qp[`DN_SQ_QUEUED] && qp[`DN_SQ_CUR_VALID] && !qp[`DN_SQ_CREDIT_WAIT]) begin
            qp_next[`DN_SQ_QUEUED] = 1'b1;
            push                   = 1'b1;
          end
        end

        `DN_SOP_CREDIT: begin
          qp_write = 1'b1;
          qp_next[`DN_SQ_RD_OUT] = (qp[`DN_SQ_RD_OUT] != 5'd0) ? qp[`DN_SQ_RD_OUT] - 1'b1 : 5'd0;
          qp_next[`DN_SQ_CREDIT_WAIT] = 1'b0;
          if (qp[`DN_SQ_CREDIT_WAIT] && !qp[`DN_SQ_QUEUED] && !qp[`DN_SQ_PAUSED]) begin
            qp_next[`DN_SQ_QUEUED] = 1'b1;
            push                   = 1'b1;
          end
        end

        `DN_SOP_QPERR: begin
          qp_write                    = 1'b1;
          qp_next[`DN_SQ_ERROR]       = 1'b1;
          qp_next[`DN_SQ_PAUSED]      = 1'b0;
          qp_next[`DN_SQ_CREDIT_WAIT] = 1'b0;
          qp_next[`DN_SQ_GEN]         = qp[`DN_SQ_GEN] + 1'b1;
          disc_valid                  = 1'b1;
          pause_valid                 = qp[`DN_SQ_PAUSED];
          if (!qp[`DN_SQ_QUEUED] && qp[`DN_SQ_CUR_VALID]) begin
            qp_next[`DN_SQ_QUEUED] = 1'b1;
            push                   = 1'b1;
          end
        end

        `DN_SOP_FILL: begin
          qp_write                   = 1'b1;
          qp_next                    = {`DN_SQ_W{1'b0}};
          qp_next[`DN_SQ_PSN]        = op_fill[`DN_DYN_SQ_PSN];
          qp_next[`DN_SQ_SEND_INDEX] = op_fill[`DN_DYN_SQ_SEND];
          qp_next[`DN_SQ_TOKENS]     = op_fill[`DN_DYN_TOKENS];
        end

        default: begin
        end
      endcase
    end
  end

endmodule
