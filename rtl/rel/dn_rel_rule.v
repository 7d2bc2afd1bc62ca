// ----------------------------------------------------------------------------
// dn_rel_rule.v
// Requester rulings on one event and the QP's new word
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_rule (
    // the event and the QP's word
    input wire [            2:0] ev_kind_reg,
    input wire [`DN_CSLOT_W-1:0] ev_cslot_reg,
    // payload fields that the rulings do not read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [    `DN_WPSN_W-1:0] ev_wpsn_reg,
    input wire [      `DN_PD_W-1:0] ev_pd_reg,
    input wire [   `DN_RXPKT_W-1:0] ev_pkt_reg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [    `DN_RELQ_W-1:0] q,
    input wire [`DN_REL_TICK_W-1:0] now,
    input wire [`DN_REL_TICK_W-1:0] sent_time,
    input wire                       slots_short,
    input wire                       sending,

    // new word, timers and READ list links
    output reg  [    `DN_RELQ_W-1:0] q_new,
    output reg  [               7:0] new_flags,
    output reg  [`DN_REL_TICK_W-1:0] new_deadline,
    output reg  [`DN_REL_TICK_W-1:0] new_wake,
    output reg                       do_rewind,
    output reg                       count_timeout,
    output wire                      watch,
    output wire                      released_next,
    output wire                      refetch_next,
    output reg                       link_write,
    output reg                       shift_fetch,
    output reg  [    `DN_RELR_W-1:0] append_range,
    output wire [   `DN_WSLOT_W-1:0] read_tail,
    output wire [   `DN_WSLOT_W-1:0] c_slot,

    // retire request, placement job, packet release
    output wire                    ev_rsp,
    output wire                    need_req,
    output reg  [`DN_RELREQ_W-1:0] req_data,
    output wire                    read_in_sequence,
    output wire                    job_atomic,
    output wire                    job_last,
    output wire [`DN_RX_PID_W-1:0] job_pid,
    output wire [ `DN_CSLOT_W-1:0] job_cslot,
    output wire [ `DN_WSLOT_W-1:0] job_wslot,
    output wire [            31:0] job_offset,
    output wire [            11:0] job_source,
    output wire [            12:0] job_length,
    output wire [    `DN_PD_W-1:0] job_pd,
    output wire [            63:0] job_value,
    output wire [`DN_RXDONE_W-1:0] rxdone_data
);

  localparam WW = `DN_WSLOT_W;

  // ==========================================================================
  // Sizes and encodings
  // ==========================================================================
  localparam PW = `DN_PSN_W;
  localparam PD_W = `DN_PD_W;
  localparam TICK_W = `DN_REL_TICK_W;

  localparam [2:0] EV_WPSN = `DN_RELEV_WPSN;
  localparam [2:0] EV_RSP = `DN_RELEV_RSP;
  localparam [2:0] EV_TIMER = `DN_RELEV_TIMER;
  localparam [2:0] EV_WAKE = `DN_RELEV_WAKE;
  localparam [2:0] EV_QPERR = `DN_RELEV_QPERR;
  localparam [2:0] EV_STOP = `DN_RELEV_STOP;

  localparam F_RECOVER = `DN_RELF_RECOVER;
  localparam F_PAUSED = `DN_RELF_PAUSED;
  localparam F_ERROR = `DN_RELF_ERROR;
  localparam F_FLUSH = `DN_RELF_FLUSH;
  localparam F_ARMED = `DN_RELF_ARMED;
  localparam F_RELEASED = `DN_RELF_RELEASED;
  localparam F_REFETCH = `DN_RELF_REFETCH;
  localparam F_RGEN = `DN_RELF_RGEN;

  localparam Q_UNA = `DN_RELQ_UNA;
  localparam Q_NEXT = `DN_RELQ_NEXT;
  localparam Q_RECOVER = `DN_RELQ_RECOVER;
  localparam Q_RDPSN = `DN_RELQ_RDPSN;
  localparam Q_DEADLINE = `DN_RELQ_DEADLINE;
  localparam Q_WAKE = `DN_RELQ_WAKE;
  localparam Q_RETRY_LEFT = `DN_RELQ_RETRY_LEFT;
  localparam Q_RNR_LEFT = `DN_RELQ_RNR_LEFT;
  localparam Q_FLAGS = `DN_RELQ_FLAGS;
  localparam Q_RETRY_CNT = `DN_RELQ_RETRY_CNT;
  localparam Q_RNR_RETRY = `DN_RELQ_RNR_RETRY;
  localparam Q_TIMEOUT = `DN_RELQ_TIMEOUT;
  localparam Q_PMTU = `DN_RELQ_PMTU;
  localparam Q_PD = `DN_RELQ_PD;
  localparam Q_READS = `DN_RELQ_READS;
  localparam Q_READ_TAIL = `DN_RELQ_READ_TAIL;
  localparam Q_B = `DN_RELQ_B;
  localparam Q_C = `DN_RELQ_C;

  localparam R_SLOT = `DN_RELR_SLOT;
  localparam R_FIRST = `DN_RELR_FIRST;
  localparam R_LAST = `DN_RELR_LAST;
  localparam R_ATOMIC = `DN_RELR_ATOMIC;
  localparam R_W = `DN_RELR_W;
  localparam DELAY_CAP = 22;
  localparam [2:0] RNR_UNLIMITED = 3'd7;
  localparam [`DN_REL_TICK_W-1:0] RELEASE_TICKS = 16;

  // signed PSN order
  function older;
    input [PW-1:0] a;
    input [PW-1:0] b;
    reg [PW-1:0] difference;
    begin
      difference = a - b;
      older = difference[PW-1];
    end
  endfunction

  function [TICK_W-1:0] ticks_of;
    input [4:0] code;
    begin
      if (code >= DELAY_CAP) begin
        ticks_of = {{(TICK_W - DELAY_CAP - 1) {1'b0}}, 1'b1, {DELAY_CAP{1'b0}}};
      end else begin
        ticks_of = {{(TICK_W - 1) {1'b0}}, 1'b1} << code;
      end
    end
  endfunction

  // ==========================================================================
  // Fields of the event and the QP
  // ==========================================================================
  wire [      PW-1:0] una = q[Q_UNA+:PW];
  wire [      PW-1:0] next = q[Q_NEXT+:PW];
  wire [      PW-1:0] recover = q[Q_RECOVER+:PW];
  wire [      PW-1:0] rdpsn = q[Q_RDPSN+:PW];
  wire [  TICK_W-1:0] deadline = q[Q_DEADLINE+:TICK_W];
  wire [  TICK_W-1:0] wake = q[Q_WAKE+:TICK_W];
  wire [         2:0] retry_left = q[Q_RETRY_LEFT+:3];
  wire [         2:0] rnr_left = q[Q_RNR_LEFT+:3];
  wire [         7:0] flags = q[Q_FLAGS+:8];
  wire [         2:0] retry_cnt = q[Q_RETRY_CNT+:3];
  wire [         2:0] rnr_retry = q[Q_RNR_RETRY+:3];
  wire [         4:0] timeout = q[Q_TIMEOUT+:5];
  wire [         2:0] pmtu = q[Q_PMTU+:3];
  wire [        WW:0] reads = q[Q_READS+:WW+1];
  assign read_tail = q[Q_READ_TAIL+:WW];
  wire [     R_W-1:0] b_range = q[Q_B+:R_W];
  wire [     R_W-1:0] c_range = q[Q_C+:R_W];
  wire [      WW-1:0] b_slot = b_range[R_SLOT+:WW];
  wire [      PW-1:0] b_first = b_range[R_FIRST+:PW];
  wire [      PW-1:0] b_last = b_range[R_LAST+:PW];
  wire                b_atomic = b_range[R_ATOMIC];
  assign c_slot = c_range[R_SLOT+:WW];

  wire [      PW-1:0] ev_psn = ev_pkt_reg[`DN_RXPKT_PSN];
  wire [         7:0] ev_opcode = ev_pkt_reg[`DN_RXPKT_OPCODE];
  // the MSN is not needed by the requester
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        31:0] ev_aeth = ev_pkt_reg[`DN_RXPKT_AETH];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         2:0] ev_syndrome = ev_aeth[31:29];
  wire [         4:0] ev_code = ev_aeth[28:24];
  wire                ev_is_ack = (ev_opcode == `DN_OP_ACK);
  wire                ev_is_atomic = (ev_opcode == `DN_OP_ATOMIC_ACK);
  wire ev_is_read = (ev_opcode == `DN_OP_READ_RESP_FIRST) |
                    (ev_opcode == `DN_OP_READ_RESP_MIDDLE) |
                    (ev_opcode == `DN_OP_READ_RESP_LAST) | (ev_opcode == `DN_OP_READ_RESP_ONLY) |
                    ev_is_atomic;
  assign ev_rsp = (ev_kind_reg == EV_RSP);
  wire ev_plain_ack = ev_rsp & ev_is_ack & (ev_syndrome == `DN_AETH_ACK);
  wire ev_rnr = ev_rsp & ev_is_ack & (ev_syndrome == `DN_AETH_RNR);
  wire ev_nak = ev_rsp & ev_is_ack & (ev_syndrome == `DN_AETH_NAK);
  wire [PW-1:0] psn_plus = ev_psn + {{(PW - 1) {1'b0}}, 1'b1};

  wire [`DN_WOP_W-1:0] wpsn_op = ev_wpsn_reg[`DN_WPSN_OP];
  wire [PW-1:0] wpsn_first = ev_wpsn_reg[`DN_WPSN_FIRST_PSN];
  wire [PW-1:0] wpsn_last = ev_wpsn_reg[`DN_WPSN_LAST_PSN];
  wire [WW-1:0] wpsn_slot = ev_wpsn_reg[`DN_WPSN_WSLOT];
  wire wpsn_flushed = ev_wpsn_reg[`DN_WPSN_FLUSHED];
  // a flushed WQE and one failed by the scheduler send nothing
  wire wpsn_sends = ~wpsn_flushed & (ev_wpsn_reg[`DN_WPSN_ERROR] == 8'd0);
  wire wpsn_atomic_op = (wpsn_op == `DN_WOP_CMP_SWAP) | (wpsn_op == `DN_WOP_FETCH_ADD);
  wire wpsn_read_op = (wpsn_op == `DN_WOP_READ) | wpsn_atomic_op;

  // A range staged before the scheduler took the last release carries the
  // release generation before it. It is dropped wherever it arrives, even
  // after a refetch has begun.
  wire append = (ev_kind_reg == EV_WPSN);
  wire stale = append & (ev_wpsn_reg[`DN_WPSN_RGEN] != q[Q_FLAGS+F_RGEN]);
  wire fresh = append & ~stale;

  // A refetched WQE that una has passed retires as it is appended, while
  // the scheduler may still be walking its discarded packets. An advance to
  // the end of its range moves the scheduler on before the slot is freed.
  wire passed = fresh & wpsn_sends & older(wpsn_last, una) & ~flags[F_ERROR] & ~flags[F_FLUSH];

  // The resend floor is kept here as UNA_PSN while the refetched WQEs wait
  // for their slots. A refetched range that una has entered takes an
  // advance to una, which moves the scheduler past the packets acknowledged
  // meanwhile.
  wire entered = fresh & wpsn_sends & older(wpsn_first, una) & ~older(wpsn_last, una) &
                 ~flags[F_ERROR] & ~flags[F_FLUSH];

  // The packets of a stale range were sent before the refetch that resends
  // them, so the recovery of rule R5 is stretched over them.
  wire [PW-1:0] stale_end = wpsn_last + {{(PW - 1) {1'b0}}, 1'b1};
  wire stale_sent = stale & wpsn_sends & ~flags[F_ERROR] & ~flags[F_FLUSH];

  // Only a READ or atomic that is sent joins the READ list. The list links
  // live in the slots of its READs, and a flushed or failed one, or any
  // range of a QP that has stopped, may have its slot freed and taken by
  // another QP while the link written there is still read.
  wire read_join = fresh & wpsn_read_op & wpsn_sends & ~flags[F_ERROR] & ~flags[F_FLUSH];

  // ==========================================================================
  // Rulings on the oldest unfinished READ or atomic
  // ==========================================================================
  // Responses for PSNs never sent and duplicates are dropped. A READ
  // response or atomic acknowledgement while no READ or atomic is open is
  // out of sequence and rewinds, like any other.
  wire b_valid = (reads != {(WW + 1) {1'b0}});
  wire ev_duplicate = older(ev_psn, una);
  wire ev_unsent = ~older(ev_psn, next);
  wire ev_usable = ev_rsp & ~ev_duplicate & ~ev_unsent & ~flags[F_ERROR] & ~flags[F_FLUSH];

  wire [PW-1:0] read_expected = (!older(rdpsn, b_first) && !older(b_last, rdpsn)) ? rdpsn :
                                b_first;
  wire read_at_expected = ev_usable & ev_is_read & b_valid & (ev_psn == read_expected);

  // Response opcode and length against the WQE. A READ resent from its
  // middle is answered from a FIRST or ONLY response at that PSN.
  wire at_first = (ev_psn == b_first);
  wire at_last = (ev_psn == b_last);
  wire op_first = (ev_opcode == `DN_OP_READ_RESP_FIRST);
  wire op_middle = (ev_opcode == `DN_OP_READ_RESP_MIDDLE);
  wire op_last = (ev_opcode == `DN_OP_READ_RESP_LAST);
  wire op_only = (ev_opcode == `DN_OP_READ_RESP_ONLY);
  wire read_opcode_fits = at_last ? (op_only | (op_last & ~at_first)) :
                          (op_first | (op_middle & ~at_first));
  wire opcode_fits = b_atomic ? ev_is_atomic : read_opcode_fits;
  wire [12:0] pmtu_bytes = 13'd1 << ({1'b0, pmtu} + 4'd7);
  wire short_middle = ~b_atomic & ~at_last & (ev_pkt_reg[`DN_RXPKT_PAYLOAD_LEN] != pmtu_bytes);
  wire response_bad = read_at_expected & (~opcode_fits | short_middle);
  wire read_match = read_at_expected & ~response_bad;

  // First PSN not covered by the event's cumulative part. A response out of
  // sequence covers nothing, because the response that would have
  // acknowledged the packets ahead of it may be the one that was lost.
  reg [PW-1:0] limit;

  always @* begin
    limit = una;
    if (ev_usable) begin
      if (ev_plain_ack) begin
        limit = psn_plus;
      end else if (ev_is_ack || read_at_expected) begin
        limit = ev_psn;
      end
    end
  end

  // Every WQE ahead of the oldest unfinished READ is a SEND or WRITE that
  // ends before it, so a limit that reaches the READ retires all of them
  // and stops there.
  wire head_read_open = b_valid & ~older(limit, b_first);
  wire [PW-1:0] walk_una = (head_read_open && older(una, b_first)) ? b_first : una;
  wire walk_progress = (walk_una != una);

  wire timer_due = ~older(now, deadline);
  wire [TICK_W-1:0] retx_delay = ticks_of(timeout);

  // rule R11: a frame sent within one timeout of the expiry restarts the timer
  wire [TICK_W-1:0] sent_age = now - sent_time;
  wire sent_quiet = ~(sent_age < retx_delay);
  wire wake_due = ~older(now, wake);

  // slot release
  // A QP that has waited RELEASE_TICKS since its last frame and since its
  // timer was set gives its WQE slots back while a class is short of them.
  // A frame must have left since the timer was set, so a resend that is
  // still on its way is not thrown away.
  wire released = flags[F_RELEASED];
  wire waiting = flags[F_REFETCH];
  wire [TICK_W-1:0] armed_at = deadline - retx_delay;
  wire [TICK_W-1:0] armed_age = now - armed_at;
  wire [TICK_W-1:0] sent_after_arm = sent_time - armed_at;
  wire release_open = ~released & ~waiting & (reads == {(WW + 1) {1'b0}}) & ~flags[F_PAUSED] &
                      ~flags[F_ERROR] & ~flags[F_FLUSH];
  wire release_due = (ev_kind_reg == EV_TIMER) & flags[F_ARMED] & ~timer_due & release_open &
                     (next != una) & ~(sent_age < RELEASE_TICKS) &
                     ~(armed_age < RELEASE_TICKS) & ~sent_after_arm[TICK_W-1] & ~sending &
                     slots_short;
  assign read_in_sequence = read_match;
  wire read_done = read_in_sequence & (ev_psn == b_last);

  // An RNR NAK whose cumulative part stops at an unfinished READ or atomic
  // is an implied NAK and never pauses the QP. One at the READ's own
  // expected PSN covers nothing of it and pauses the QP like any other.
  wire rnr_implied = ev_usable & ev_rnr & head_read_open & older(read_expected, ev_psn);

  // A plain ACK covers its own PSN, a NAK only the PSNs before it. Nothing
  // but the READ's own response moves una into an unfinished READ.
  wire [PW-1:0] partial_target = (ev_plain_ack | ev_is_read) ? psn_plus : ev_psn;
  wire partial_una = ev_usable & older(
      walk_una, partial_target
  ) & (read_in_sequence | (ev_is_ack & ~head_read_open));
  wire [PW-1:0] new_una = partial_una ? partial_target : walk_una;
  wire progress = (new_una != una);
  wire outstanding = (next != new_una);

  reg rewind_ask;
  reg rewind_forced;
  wire refetch;

  always @* begin
    rewind_ask    = 1'b0;
    rewind_forced = 1'b0;
    if (ev_usable && ev_plain_ack) begin
      rewind_ask = head_read_open & ~older(ev_psn, b_first);
    end else if (ev_usable && ev_nak && ev_code == `DN_NAK_PSN_SEQ) begin
      rewind_ask = 1'b1;
    end else if (rnr_implied) begin
      rewind_ask = 1'b1;
    end else if (ev_usable && ev_is_read) begin
      rewind_ask = ~head_read_open | older(read_expected, ev_psn);
    end else if (ev_kind_reg == EV_TIMER) begin
      rewind_ask    = flags[F_ARMED] & (next != una) & timer_due & sent_quiet & ~waiting &
                      ~flags[F_PAUSED] & ~flags[F_ERROR] & ~flags[F_FLUSH];
      rewind_forced = rewind_ask;
    end
  end

  // The cumulative part is applied before the rewind: it refills the
  // retries and may end the recovery that would hold the rewind back.
  wire [2:0] retry_base = progress ? retry_cnt : retry_left;
  wire [2:0] rnr_base = walk_progress ? rnr_retry : rnr_left;
  wire recovering_after = flags[F_RECOVER] & older(new_una, recover);

  // an appended range always leaves something outstanding, and brings the
  // QP's timeout along
  wire [4:0] use_timeout = (ev_kind_reg == EV_WPSN) ? ev_wpsn_reg[`DN_WPSN_TIMEOUT] : timeout;
  wire armable = ((ev_kind_reg == EV_WPSN) | outstanding) & (use_timeout != 5'd0);

  // ==========================================================================
  // Decision
  // ==========================================================================
  reg force_error;
  reg [7:0] force_status;
  reg do_pause;
  reg do_resume;
  reg do_advance;
  reg [PW-1:0] new_recover;
  reg [2:0] new_retry_left;
  reg [2:0] new_rnr_left;
  reg [WW:0] new_reads;
  reg [R_W-1:0] new_b;
  reg [R_W-1:0] new_c;

  always @* begin
    force_error    = 1'b0;
    force_status   = `DN_CQS_SUCCESS;
    do_rewind      = 1'b0;
    do_pause       = 1'b0;
    do_resume      = 1'b0;
    do_advance     = 1'b0;
    shift_fetch    = 1'b0;
    count_timeout  = 1'b0;
    link_write     = 1'b0;
    new_flags      = flags;
    new_recover    = recover;
    new_deadline   = deadline;
    new_wake       = wake;
    new_retry_left = progress ? retry_cnt : retry_left;
    new_rnr_left   = progress ? rnr_retry : rnr_left;
    new_reads      = reads;
    new_b          = b_range;
    new_c          = c_range;
    append_range   = {wpsn_atomic_op, wpsn_last, wpsn_first, wpsn_slot};

    // WQE range appended; READs and atomics also join the READ list
    if (read_join) begin
      new_reads = reads + {{WW{1'b0}}, 1'b1};
      if (reads == {(WW + 1) {1'b0}}) begin
        new_b = append_range;
      end else if (reads == {{WW{1'b0}}, 1'b1}) begin
        new_c = append_range;
      end else begin
        link_write = 1'b1;
      end
    end
    if (fresh && next == una) begin
      new_retry_left = ev_wpsn_reg[`DN_WPSN_RETRY_CNT];
      new_rnr_left   = ev_wpsn_reg[`DN_WPSN_RNR_RETRY];
    end

    // the oldest READ has all its responses: the next one moves up
    if (read_done) begin
      new_reads = reads - {{WW{1'b0}}, 1'b1};
      new_b     = c_range;
      shift_fetch = (reads > {{(WW - 1) {1'b0}}, 2'd2});
    end

    // a response the WQE does not expect ends the QP on that WQE
    if (response_bad) begin
      force_error  = 1'b1;
      force_status = opcode_fits ? `DN_CQS_LOC_LEN_ERR : `DN_CQS_BAD_RESP_ERR;
    end

    // remote errors end the QP on the oldest WQE
    if (ev_usable && ev_nak && ev_code != `DN_NAK_PSN_SEQ) begin
      force_error  = 1'b1;
      force_status = (ev_code == `DN_NAK_INV_REQ) ? `DN_CQS_REM_INV_REQ_ERR :
                     (ev_code == `DN_NAK_REM_ACCESS) ? `DN_CQS_REM_ACCESS_ERR :
                     `DN_CQS_REM_OP_ERR;
    end

    // receiver not ready: pause, wait 2^code ticks on the second wheel
    if (ev_usable && ev_rnr && !rnr_implied && !flags[F_PAUSED]) begin
      if (rnr_base == 3'd0 && rnr_retry != RNR_UNLIMITED) begin
        force_error  = 1'b1;
        force_status = `DN_CQS_RNR_RETRY_EXC_ERR;
      end else begin
        if (rnr_retry != RNR_UNLIMITED) begin
          new_rnr_left = rnr_base - 3'd1;
        end
        new_flags[F_PAUSED]  = 1'b1;
        new_flags[F_RECOVER] = 1'b1;
        new_flags[F_ARMED]   = 1'b0;
        new_recover          = next;
        new_wake             = now + ticks_of(ev_code);
        do_pause             = 1'b1;
      end
    end

    // timer due, but a frame left since: wait one timeout from that frame
    if (ev_kind_reg == EV_TIMER && flags[F_ARMED] && timer_due && !sent_quiet) begin
      new_deadline = sent_time + retx_delay;
    end

    // The timer does not run out while refetched WQEs wait for their slots,
    // because the resend they carry has not left yet.
    if (ev_kind_reg == EV_TIMER && flags[F_ARMED] && timer_due && sent_quiet && waiting) begin
      new_deadline = now + retx_delay;
    end

    // RNR delay over: resend from the oldest unacknowledged PSN
    if (ev_kind_reg == EV_WAKE && flags[F_PAUSED] && wake_due) begin
      new_flags[F_PAUSED] = 1'b0;
      new_flags[F_ARMED]  = 1'b1;
      new_deadline        = now + retx_delay;
      do_rewind           = 1'b1;
      do_resume           = 1'b1;
    end

    // go back N, once per loss unless the timer forces it
    if (rewind_ask && (rewind_forced || !recovering_after)) begin
      count_timeout = rewind_forced;
      if (retry_base == 3'd0) begin
        force_error  = 1'b1;
        force_status = `DN_CQS_RETRY_EXC_ERR;
      end else begin
        new_retry_left       = retry_base - 3'd1;
        new_flags[F_RECOVER] = 1'b1;
        new_recover          = next;
        new_deadline         = now + retx_delay;
        do_rewind            = 1'b1;
      end
    end

    if (force_error) begin
      new_flags[F_ERROR] = 1'b1;
    end

    if (ev_kind_reg == EV_STOP) begin
      new_flags[F_ERROR] = 1'b1;
    end

    // The resend after a refetch counts as a restart up to NEXT, so an
    // acknowledgement that overtakes it moves the send point.
    if (released && !append && (progress || force_error || do_rewind || do_pause || do_resume)) begin
      new_flags[F_RECOVER] = 1'b1;
      new_recover          = next;
    end

    if (stale_sent && (!new_flags[F_RECOVER] || older(new_recover, stale_end))) begin
      new_flags[F_RECOVER] = 1'b1;
      new_recover          = stale_end;
    end

    // a release starts a new generation of ranges
    if (release_due) begin
      new_flags[F_RGEN] = ~flags[F_RGEN];
    end

    if (ev_kind_reg == EV_QPERR) begin
      new_flags[F_FLUSH]   = 1'b1;
      new_flags[F_PAUSED]  = 1'b0;
      new_flags[F_RECOVER] = 1'b0;
    end

    // progress: an advance where una moves in recovery, then the timer
    do_advance = (progress & new_flags[F_RECOVER] & ~do_rewind) | passed | entered;
    if (!older(new_una, new_recover)) begin
      new_flags[F_RECOVER] = 1'b0;
    end
    if (new_flags[F_ERROR] || new_flags[F_FLUSH] || new_flags[F_PAUSED] || !armable) begin
      new_flags[F_ARMED] = 1'b0;
    end else if (!flags[F_ARMED] || progress) begin
      new_flags[F_ARMED] = 1'b1;
      new_deadline       = now + ticks_of(use_timeout);
    end

    q_new                       = q;
    q_new[Q_UNA+:PW]            = new_una;
    q_new[Q_RECOVER+:PW]        = new_recover;
    q_new[Q_RDPSN+:PW]          = read_in_sequence ? psn_plus : rdpsn;
    q_new[Q_DEADLINE+:TICK_W]   = new_deadline;
    q_new[Q_WAKE+:TICK_W]       = new_wake;
    q_new[Q_RETRY_LEFT+:3]      = new_retry_left;
    q_new[Q_RNR_LEFT+:3]        = new_rnr_left;
    q_new[Q_FLAGS+:8]           = new_flags;
    q_new[Q_READS+:WW+1]        = new_reads;
    q_new[Q_B+:R_W]             = new_b;
    q_new[Q_C+:R_W]             = new_c;
    if (ev_kind_reg == EV_WPSN) begin
      // a range fetched again after a release lies below NEXT
      if (wpsn_sends && older(next, wpsn_last + {{(PW - 1) {1'b0}}, 1'b1})) begin
        q_new[Q_NEXT+:PW] = wpsn_last + {{(PW - 1) {1'b0}}, 1'b1};
      end
      q_new[Q_RETRY_CNT+:3] = ev_wpsn_reg[`DN_WPSN_RETRY_CNT];
      q_new[Q_RNR_RETRY+:3] = ev_wpsn_reg[`DN_WPSN_RNR_RETRY];
      q_new[Q_TIMEOUT+:5]   = ev_wpsn_reg[`DN_WPSN_TIMEOUT];
      q_new[Q_PMTU+:3]      = ev_wpsn_reg[`DN_WPSN_PMTU];
      q_new[Q_PD+:PD_W]     = ev_pd_reg;
      if (read_join) begin
        q_new[Q_READ_TAIL+:WW] = wpsn_slot;
      end
    end
  end

  // ==========================================================================
  // Outputs of the decision
  // ==========================================================================
  wire asks = progress | force_error | do_rewind | do_pause | do_resume |
              (ev_kind_reg == EV_QPERR);
  assign need_req = append | asks | release_due;

  // The released and refetching flags follow from the request, so the
  // event stage writes them into the QP's word.
  assign released_next = (released | release_due) & ~refetch;
  assign refetch_next  = (waiting & ~fresh) | refetch;

  // A released QP fetches its WQEs again for any event that asks for a
  // retire request, instead of rewinding. The scheduler resends from the
  // oldest WQE and creates the packets below una discarded. That one
  // refetch notice is the only one per release, and una moving while the
  // QP waits for its first refetched range is sent with the ranges.
  assign refetch = released & asks & ~append;
  wire release_req = release_due | stale;

  // Until the first refetched range is appended the list is empty, so the
  // request names no WQE and sends no rewind or advance.
  wire empty_list = refetch | (waiting & ~fresh);
  // A QP that may release its slots is filed for a check after the release
  // wait when it enters the wheel, and again after every check while a
  // class is short. A timer event is the only one that finds the QP out of
  // the wheel unless the timer was just armed, so other events file it for
  // the check whatever the shortage. A QP that is refetching is looked at
  // too, so that it is seen soon after its WQEs are back.
  assign watch = (slots_short | (ev_kind_reg != EV_TIMER)) &
                 (q_new[Q_READS+:WW+1] == {(WW + 1) {1'b0}}) & ~released_next &
                 ~new_flags[F_PAUSED] & ~new_flags[F_ERROR] & ~new_flags[F_FLUSH];

  always @* begin
    req_data                        = {`DN_RELREQ_W{1'b0}};
    req_data[`DN_RELREQ_APPEND]     = append;
    req_data[`DN_RELREQ_CSLOT]      = ev_cslot_reg;
    req_data[`DN_RELREQ_UNA]        = new_una;
    req_data[`DN_RELREQ_FLUSH]      = new_flags[F_FLUSH];
    req_data[`DN_RELREQ_FORCE]      = force_error;
    req_data[`DN_RELREQ_STATUS]     = force_status;
    req_data[`DN_RELREQ_ADVANCE]    = do_advance & ~empty_list;
    req_data[`DN_RELREQ_REWIND]     = do_rewind & ~empty_list;
    req_data[`DN_RELREQ_PAUSE]      = do_pause;
    req_data[`DN_RELREQ_RESUME]     = do_resume;
    req_data[`DN_RELREQ_WSLOT]      = wpsn_slot;
    req_data[`DN_RELREQ_INDEX]      = ev_wpsn_reg[`DN_WPSN_INDEX];
    req_data[`DN_RELREQ_FIRST]      = wpsn_first;
    req_data[`DN_RELREQ_LAST]       = wpsn_last;
    req_data[`DN_RELREQ_OP]         = wpsn_op;
    req_data[`DN_RELREQ_SIGNALED]   = ev_wpsn_reg[`DN_WPSN_SIGNALED];
    req_data[`DN_RELREQ_FLUSHED]    = wpsn_flushed;
    req_data[`DN_RELREQ_ERROR]      = ev_wpsn_reg[`DN_WPSN_ERROR];
    req_data[`DN_RELREQ_LENGTH]     = ev_wpsn_reg[`DN_WPSN_MSG_LEN];
    req_data[`DN_RELREQ_QPN]        = ev_wpsn_reg[`DN_WPSN_QPN];
    req_data[`DN_RELREQ_SCQN]       = ev_wpsn_reg[`DN_WPSN_SCQN];
    req_data[`DN_RELREQ_RELEASE]    = release_req;
    req_data[`DN_RELREQ_REFETCH]    = refetch;
    req_data[`DN_RELREQ_EMPTY]      = empty_list;
    req_data[`DN_RELREQ_RGEN]       = new_flags[F_RGEN];
  end

  // placement job of an in-sequence READ response or atomic acknowledge
  wire [PW-1:0] job_packets = ev_psn - b_first;
  wire [4:0] job_shift = {2'b00, pmtu} + 5'd7;
  wire [31:0] job_scaled = {8'd0, job_packets} << job_shift;

  assign job_atomic = ev_is_atomic;
  assign job_last   = at_last;
  assign job_pid    = ev_pkt_reg[`DN_RXPKT_PID];
  assign job_cslot  = ev_cslot_reg;
  assign job_wslot  = b_slot;
  assign job_offset = job_scaled;
  assign job_source = ev_pkt_reg[`DN_RXPKT_PAYLOAD_OFF];
  assign job_length = ev_is_atomic ? 13'd8 : ev_pkt_reg[`DN_RXPKT_PAYLOAD_LEN];
  assign job_pd     = q[Q_PD+:PD_W];
  assign job_value  = ev_pkt_reg[`DN_RXPKT_ATOMIC_SWAP];
  assign rxdone_data = ev_pkt_reg[`DN_RXPKT_PID];

endmodule
