// ----------------------------------------------------------------------------
// dn_rel_engine.v
// Requester event engine: acknowledgement, retirement, rewinds
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_engine #(
    parameter  TICK_W = 24,
    localparam CW     = `DN_CSLOT_W,
    localparam WW     = `DN_WSLOT_W
) (
    input  wire                   clk,
    input  wire                   rst,
    output reg  [`DN_NUM_CNT-1:0] cnt_event,

    // timers
    input  wire [TICK_W-1:0] now,
    input  wire              retx_fire_valid,
    output wire              retx_fire_ready,
    input  wire [    CW-1:0] retx_fire_slot,
    input  wire [       7:0] retx_now,
    output reg               retx_insert,
    output reg  [       7:0] retx_bucket,
    input  wire              wake_fire_valid,
    output wire              wake_fire_ready,
    input  wire [    CW-1:0] wake_fire_slot,
    input  wire [       7:0] wake_now,
    output reg               wake_insert,
    output reg  [       7:0] wake_bucket,
    output wire [    CW-1:0] insert_slot,

    // QP error notices, queued
    input  wire          qperr_valid,
    output wire          qperr_take,
    input  wire [CW-1:0] qperr_cslot,

    // WQE ranges and response packets
    input  wire                    s_wpsn_valid,
    output wire                    s_wpsn_ready,
    input  wire [  `DN_WPSN_W-1:0] s_wpsn_data,
    input  wire [    `DN_PD_W-1:0] wpsn_pd,
    input  wire                    s_rxrsp_valid,
    output wire                    s_rxrsp_ready,
    input  wire [ `DN_RXPKT_W-1:0] s_rxrsp_data,
    output reg                     rxdone_valid,
    output reg  [`DN_RXDONE_W-1:0] rxdone_data,

    // retirements to the hold queue
    output reg                   hold_valid,
    input  wire                  hold_room,
    output reg  [`DN_RCMD_W-1:0] hold_rcmd,
    output reg  [ `DN_CPL_W-1:0] hold_cpl,
    output reg                   hold_cpl_valid,
    output reg                   hold_error,
    output reg                   hold_wait,
    output wire                  hold_block,

    // commands that need no hold
    output reg                   rcmd_valid,
    input  wire                  rcmd_room,
    output reg  [`DN_RCMD_W-1:0] rcmd_data,

    // placement jobs
    output reg                     job_valid,
    input  wire                    job_room,
    output reg                     job_marker,
    output reg                     job_atomic,
    output wire [`DN_RX_PID_W-1:0] job_pid,
    output wire [          CW-1:0] job_cslot,
    output wire [          WW-1:0] job_wslot,
    output wire [            31:0] job_offset,
    output wire [            11:0] job_source,
    output wire [            12:0] job_length,
    output wire [    `DN_PD_W-1:0] job_pd,
    output wire [            63:0] job_value,

    // dynamic context fields
    input  wire                     s_dynfill_valid,
    input  wire [`DN_DYNFILL_W-1:0] s_dynfill_data,
    input  wire                     s_dyngather_valid,
    input  wire [`DN_SLOTREQ_W-1:0] s_dyngather_data,
    output reg  [`DN_QPC_DYN_W-1:0] m_gather_data
);

  // ==========================================================================
  // Sizes and encodings
  // ==========================================================================
  localparam CSLOTS = `DN_CSLOTS;
  localparam WSLOTS = `DN_WSLOTS;
  localparam PW = `DN_PSN_W;
  localparam DELAY_CAP = 22;
  localparam PD_W = `DN_PD_W;

  // event kinds
  localparam [2:0] EV_WPSN = 3'd0;
  localparam [2:0] EV_RSP = 3'd1;
  localparam [2:0] EV_TIMER = 3'd2;
  localparam [2:0] EV_WAKE = 3'd3;
  localparam [2:0] EV_QPERR = 3'd4;

  // engine states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_QREAD = 4'd1;
  localparam [3:0] ST_QLOAD = 4'd2;
  localparam [3:0] ST_APPEND = 4'd3;
  localparam [3:0] ST_HREAD = 4'd4;
  localparam [3:0] ST_HLOAD = 4'd5;
  localparam [3:0] ST_STEP = 4'd6;
  localparam [3:0] ST_POST = 4'd8;
  localparam [3:0] ST_FINAL = 4'd9;
  localparam [3:0] ST_EMIT = 4'd10;
  localparam [3:0] ST_WRITE = 4'd11;

  // requester flags
  localparam F_RECOVER = 0;
  localparam F_PAUSED = 1;
  localparam F_ERROR = 2;
  localparam F_FLUSH = 3;
  localparam F_ARMED = 4;

  localparam [2:0] RNR_UNLIMITED = 3'd7;

  // per-QP state word
  localparam Q_UNA = 0;
  localparam Q_NEXT = Q_UNA + PW;
  localparam Q_RECOVER = Q_NEXT + PW;
  localparam Q_RDPSN = Q_RECOVER + PW;
  localparam Q_DEADLINE = Q_RDPSN + PW;
  localparam Q_WAKE = Q_DEADLINE + TICK_W;
  localparam Q_RETRY_LEFT = Q_WAKE + TICK_W;
  localparam Q_RNR_LEFT = Q_RETRY_LEFT + 3;
  localparam Q_RD_OUTST = Q_RNR_LEFT + 3;
  localparam Q_RETIRE = Q_RD_OUTST + 8;
  localparam Q_FLAGS = Q_RETIRE + 16;
  localparam Q_HEAD = Q_FLAGS + 8;
  localparam Q_TAIL = Q_HEAD + WW;
  localparam Q_COUNT = Q_TAIL + WW;
  localparam Q_RETRY_CNT = Q_COUNT + WW + 1;
  localparam Q_RNR_RETRY = Q_RETRY_CNT + 3;
  localparam Q_TIMEOUT = Q_RNR_RETRY + 3;
  localparam Q_QPN = Q_TIMEOUT + 5;
  localparam Q_SCQN = Q_QPN + `DN_QPN_W;
  localparam Q_PMTU = Q_SCQN + `DN_CQN_W;
  localparam Q_PD = Q_PMTU + 3;
  localparam Q_W = Q_PD + PD_W;

  // per-WQE record
  localparam W_INDEX = 0;
  localparam W_FIRST = 16;
  localparam W_LAST = W_FIRST + PW;
  localparam W_OP = W_LAST + PW;
  localparam W_SIGNALED = W_OP + 4;
  localparam W_FLUSHED = W_SIGNALED + 1;
  localparam W_ERROR = W_FLUSHED + 1;
  localparam W_LENGTH = W_ERROR + 8;
  localparam W_W = W_LENGTH + `DN_LEN_W;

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

  function [7:0] bucket_ahead;
    input [7:0] now_bucket;
    input [TICK_W-1:0] delay;
    begin
      if (delay == {TICK_W{1'b0}}) begin
        bucket_ahead = now_bucket;
      end else if (delay > {{(TICK_W - 9) {1'b0}}, 9'd256}) begin
        bucket_ahead = now_bucket - 8'd1;
      end else begin
        bucket_ahead = now_bucket + delay[7:0] - 8'd1;
      end
    end
  endfunction

  // ==========================================================================
  // State RAMs
  // ==========================================================================
  reg  [              3:0] state_reg;
  reg  [           CW-1:0] ev_cslot_reg;
  reg                      q_read;
  reg                      q_write;
  reg  [          Q_W-1:0] q_wdata;
  wire [          Q_W-1:0] q_rdata;
  reg                      w_write;
  reg                      n_write;
  reg                      h_read;
  wire [          W_W-1:0] h_rdata;
  wire [           WW-1:0] n_rdata;
  wire [          W_W-1:0] wpsn_record;
  wire [           WW-1:0] wpsn_slot;
  reg  [           WW-1:0] q_head_reg;
  reg  [           WW-1:0] q_tail_reg;

  wire [           CW-1:0] fill_cslot = s_dynfill_data[`DN_DYNFILL_CSLOT];
  // other units own the rest of the dynamic half
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_QPC_DYN_W-1:0] fill_dyn = s_dynfill_data[`DN_DYNFILL_DATA];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           CW-1:0] gather_cslot = s_dyngather_data[CW-1:0];

  reg  [          Q_W-1:0] fill_word;

  always @* begin
    fill_word                  = {Q_W{1'b0}};
    fill_word[Q_UNA+:PW]       = fill_dyn[`DN_DYN_UNA_PSN];
    fill_word[Q_NEXT+:PW]      = fill_dyn[`DN_DYN_SQ_PSN];
    fill_word[Q_RECOVER+:PW]   = fill_dyn[`DN_DYN_UNA_PSN];
    fill_word[Q_RDPSN+:PW]     = fill_dyn[`DN_DYN_RD_RESP_PSN];
    fill_word[Q_RETRY_LEFT+:3] = fill_dyn[`DN_DYN_RETRY_LEFT];
    fill_word[Q_RNR_LEFT+:3]   = fill_dyn[`DN_DYN_RNR_LEFT];
    fill_word[Q_RD_OUTST+:8]   = fill_dyn[`DN_DYN_RD_OUTST];
    fill_word[Q_RETIRE+:16]    = fill_dyn[`DN_DYN_SQ_RETIRE];
    fill_word[Q_FLAGS+F_ERROR] = fill_dyn[`DN_DYN_STATE] == `DN_QPS_ERROR;
    fill_word[Q_FLAGS+F_FLUSH] = fill_dyn[`DN_DYN_STATE] == `DN_QPS_ERROR;
  end

  // A fill takes the write port and a gather the read port; the engine
  // waits for either. Enables are held off in reset, when the engine state
  // is not yet defined.
  dn_ram_1r1w #(
      .DEPTH(CSLOTS),
      .WIDTH(Q_W)
  ) u_qp_ram (
      .clk    (clk),
      .wr_en  ((s_dynfill_valid | q_write) & ~rst),
      .wr_addr(s_dynfill_valid ? fill_cslot : ev_cslot_reg),
      .wr_data(s_dynfill_valid ? fill_word : q_wdata),
      .rd_en  ((s_dyngather_valid | q_read) & ~rst),
      .rd_addr(s_dyngather_valid ? gather_cslot : ev_cslot_reg),
      .rd_data(q_rdata)
  );

  dn_ram_1r1w #(
      .DEPTH(WSLOTS),
      .WIDTH(W_W)
  ) u_wqe_ram (
      .clk    (clk),
      .wr_en  (w_write & ~rst),
      .wr_addr(wpsn_slot),
      .wr_data(wpsn_record),
      .rd_en  (h_read & ~rst),
      .rd_addr(q_head_reg),
      .rd_data(h_rdata)
  );

  dn_ram_1r1w #(
      .DEPTH(WSLOTS),
      .WIDTH(WW)
  ) u_next_ram (
      .clk    (clk),
      .wr_en  (n_write & ~rst),
      .wr_addr(q_tail_reg),
      .wr_data(wpsn_slot),
      .rd_en  (h_read & ~rst),
      .rd_addr(q_head_reg),
      .rd_data(n_rdata)
  );

  // ==========================================================================
  // Gather, fixed latency
  // ==========================================================================
  reg                     gather_1_reg;
  reg                     gather_2_reg;
  reg [`DN_QPC_DYN_W-1:0] gather_word_reg;
  reg [`DN_QPC_DYN_W-1:0] gather_word;

  always @* begin
    gather_word                      = {`DN_QPC_DYN_W{1'b0}};
    gather_word[`DN_DYN_UNA_PSN]     = q_rdata[Q_UNA+:PW];
    gather_word[`DN_DYN_RETRY_LEFT]  = q_rdata[Q_RETRY_LEFT+:3];
    gather_word[`DN_DYN_RNR_LEFT]    = q_rdata[Q_RNR_LEFT+:3];
    gather_word[`DN_DYN_RD_OUTST]    = q_rdata[Q_RD_OUTST+:8];
    gather_word[`DN_DYN_SQ_RETIRE]   = q_rdata[Q_RETIRE+:16];
    gather_word[`DN_DYN_RD_RESP_PSN] = q_rdata[Q_RDPSN+:PW];
    gather_word[`DN_DYN_REQ_FLAGS]   = q_rdata[Q_FLAGS+:8];
  end

  always @(posedge clk) begin
    if (rst) begin
      gather_1_reg  <= 1'b0;
      gather_2_reg  <= 1'b0;
      m_gather_data <= {`DN_QPC_DYN_W{1'b0}};
    end else begin
      gather_1_reg  <= s_dyngather_valid;
      gather_2_reg  <= gather_1_reg;
      m_gather_data <= gather_2_reg ? gather_word_reg : {`DN_QPC_DYN_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (gather_1_reg) begin
      gather_word_reg <= gather_word;
    end
  end

  // ==========================================================================
  // Event selection
  // ==========================================================================
  reg  [            2:0] ev_kind_reg;
  // payload fields of the events that the engine does not need
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [ `DN_WPSN_W-1:0] ev_wpsn_reg;
  reg  [`DN_RXPKT_W-1:0] ev_pkt_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [       PD_W-1:0] ev_pd_reg;
  reg                    stale_reg;

  wire                   idle = (state_reg == ST_IDLE);

  // A response is taken ahead of a timer expiry offered in the same cycle,
  // so a response that moves una cancels the expiry.
  assign qperr_take      = idle & qperr_valid;
  assign s_wpsn_ready    = idle & ~qperr_valid & s_wpsn_valid & ~rst;
  assign s_rxrsp_ready   = idle & ~qperr_valid & ~s_wpsn_valid & s_rxrsp_valid & ~rst;
  assign wake_fire_ready = idle & ~qperr_valid & ~s_wpsn_valid & ~s_rxrsp_valid;
  assign retx_fire_ready = idle & ~qperr_valid & ~s_wpsn_valid & ~s_rxrsp_valid & ~wake_fire_valid;
  assign insert_slot     = ev_cslot_reg;

  wire start = qperr_take | s_wpsn_ready | s_rxrsp_ready | (wake_fire_ready & wake_fire_valid) |
               (retx_fire_ready & retx_fire_valid);

  // ==========================================================================
  // Engine registers
  // ==========================================================================
  reg [PW-1:0] q_una_reg;
  reg [PW-1:0] q_next_reg;
  reg [PW-1:0] q_recover_reg;
  reg [PW-1:0] q_rdpsn_reg;
  reg [TICK_W-1:0] q_deadline_reg;
  reg [TICK_W-1:0] q_wake_reg;
  reg [2:0] q_retry_left_reg;
  reg [2:0] q_rnr_left_reg;
  reg [7:0] q_rd_outst_reg;
  reg [15:0] q_retire_reg;
  reg [7:0] q_flags_reg;
  reg [WW:0] q_count_reg;
  reg [2:0] q_retry_cnt_reg;
  reg [2:0] q_rnr_retry_reg;
  reg [4:0] q_timeout_reg;
  reg [`DN_QPN_W-1:0] q_qpn_reg;
  reg [`DN_CQN_W-1:0] q_scqn_reg;
  reg [2:0] q_pmtu_reg;
  reg [PD_W-1:0] q_pd_reg;

  reg [15:0] h_index_reg;
  reg [PW-1:0] h_first_reg;
  reg [PW-1:0] h_last_reg;
  reg [3:0] h_op_reg;
  reg h_signaled_reg;
  reg h_flushed_reg;
  reg [7:0] h_error_reg;
  reg [`DN_LEN_W-1:0] h_length_reg;
  reg [WW-1:0] h_next_reg;

  reg post_done_reg;
  reg progress_reg;
  reg placed_reg;
  reg force_reg;
  reg [7:0] force_status_reg;
  reg pend_advance_reg;
  reg pend_rewind_reg;
  reg pend_pause_reg;
  reg pend_resume_reg;
  reg retired_reg;

  always @* begin
    q_wdata                     = {Q_W{1'b0}};
    q_wdata[Q_UNA+:PW]          = q_una_reg;
    q_wdata[Q_NEXT+:PW]         = q_next_reg;
    q_wdata[Q_RECOVER+:PW]      = q_recover_reg;
    q_wdata[Q_RDPSN+:PW]        = q_rdpsn_reg;
    q_wdata[Q_DEADLINE+:TICK_W] = q_deadline_reg;
    q_wdata[Q_WAKE+:TICK_W]     = q_wake_reg;
    q_wdata[Q_RETRY_LEFT+:3]    = q_retry_left_reg;
    q_wdata[Q_RNR_LEFT+:3]      = q_rnr_left_reg;
    q_wdata[Q_RD_OUTST+:8]      = q_rd_outst_reg;
    q_wdata[Q_RETIRE+:16]       = q_retire_reg;
    q_wdata[Q_FLAGS+:8]         = q_flags_reg;
    q_wdata[Q_HEAD+:WW]         = q_head_reg;
    q_wdata[Q_TAIL+:WW]         = q_tail_reg;
    q_wdata[Q_COUNT+:WW+1]      = q_count_reg;
    q_wdata[Q_RETRY_CNT+:3]     = q_retry_cnt_reg;
    q_wdata[Q_RNR_RETRY+:3]     = q_rnr_retry_reg;
    q_wdata[Q_TIMEOUT+:5]       = q_timeout_reg;
    q_wdata[Q_QPN+:`DN_QPN_W]   = q_qpn_reg;
    q_wdata[Q_SCQN+:`DN_CQN_W]  = q_scqn_reg;
    q_wdata[Q_PMTU+:3]          = q_pmtu_reg;
    q_wdata[Q_PD+:PD_W]         = q_pd_reg;
  end

  // ==========================================================================
  // Event decode
  // ==========================================================================
  wire [PW-1:0] ev_psn = ev_pkt_reg[`DN_RXPKT_PSN];
  wire [7:0] ev_opcode = ev_pkt_reg[`DN_RXPKT_OPCODE];
  // the MSN is not needed by the requester
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ev_aeth = ev_pkt_reg[`DN_RXPKT_AETH];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] ev_syndrome = ev_aeth[31:29];
  wire [4:0] ev_code = ev_aeth[28:24];
  wire ev_is_ack = (ev_opcode == `DN_OP_ACK);
  wire ev_is_atomic = (ev_opcode == `DN_OP_ATOMIC_ACK);
  wire ev_is_read = (ev_opcode == `DN_OP_READ_RESP_FIRST) |
                    (ev_opcode == `DN_OP_READ_RESP_MIDDLE) |
                    (ev_opcode == `DN_OP_READ_RESP_LAST) | (ev_opcode == `DN_OP_READ_RESP_ONLY) |
                    ev_is_atomic;
  wire ev_rsp = (ev_kind_reg == EV_RSP);
  wire ev_plain_ack = ev_rsp & ev_is_ack & (ev_syndrome == `DN_AETH_ACK);
  wire ev_rnr = ev_rsp & ev_is_ack & (ev_syndrome == `DN_AETH_RNR);
  wire ev_nak = ev_rsp & ev_is_ack & (ev_syndrome == `DN_AETH_NAK);

  // responses for PSNs never sent and duplicates are dropped
  wire ev_duplicate = older(ev_psn, q_una_reg);
  wire ev_unsent = ~older(ev_psn, q_next_reg);
  wire ev_usable = ev_rsp & ~ev_duplicate & ~ev_unsent & ~q_flags_reg[F_ERROR] &
                   ~q_flags_reg[F_FLUSH];

  // first PSN not covered by the event's cumulative part
  reg [PW-1:0] limit;

  always @* begin
    limit = q_una_reg;
    if (ev_usable) begin
      if (ev_plain_ack) begin
        limit = ev_psn + {{(PW - 1) {1'b0}}, 1'b1};
      end else if (ev_is_ack || ev_is_read) begin
        limit = ev_psn;
      end
    end
  end

  // ==========================================================================
  // Retirement step on the oldest WQE
  // ==========================================================================
  wire h_valid = (q_count_reg != {(WW + 1) {1'b0}});
  wire h_read_op = (h_op_reg == `DN_WOP_READ) | (h_op_reg == `DN_WOP_CMP_SWAP) |
                   (h_op_reg == `DN_WOP_FETCH_ADD);
  wire [PW-1:0] h_after = h_last_reg + {{(PW - 1) {1'b0}}, 1'b1};
  wire h_sent_done = ~h_read_op & older(h_last_reg, limit);
  wire h_read_done = h_read_op & older(h_last_reg, q_rdpsn_reg) & ~older(q_rdpsn_reg, h_first_reg);

  reg step_retire;
  reg step_error;
  reg [7:0] step_status;

  always @* begin
    step_retire = 1'b0;
    step_error  = 1'b0;
    step_status = `DN_CQS_SUCCESS;
    if (h_valid) begin
      if (q_flags_reg[F_FLUSH] || h_flushed_reg) begin
        step_retire = 1'b1;
        step_status = `DN_CQS_WR_FLUSH_ERR;
      end else if (q_flags_reg[F_ERROR]) begin
        step_retire = 1'b0;
      end else if (h_error_reg != 8'd0) begin
        step_retire = 1'b1;
        step_error  = 1'b1;
        step_status = h_error_reg;
      end else if (force_reg) begin
        step_retire = 1'b1;
        step_error  = 1'b1;
        step_status = force_status_reg;
      end else if (h_sent_done || h_read_done) begin
        step_retire = 1'b1;
      end
    end
  end

  // A READ or atomic retires here but its RETIRE, credit and completion wait
  // in the hold queue for its placement writes; the marker job tells the
  // hold queue when the last of them was issued.
  wire out_room = hold_room & (job_room | ~h_read_op);

  always @* begin
    hold_cpl                   = {`DN_CPL_W{1'b0}};
    hold_cpl[`DN_CPL_QPN]      = q_qpn_reg;
    hold_cpl[`DN_CPL_CQN]      = q_scqn_reg;
    hold_cpl[`DN_CPL_OPCODE]   = {4'd0, h_op_reg};
    hold_cpl[`DN_CPL_STATUS]   = step_status;
    hold_cpl[`DN_CPL_INDEX]    = h_index_reg;
    hold_cpl[`DN_CPL_FLAGS]    = 8'd1 << `DN_CQEF_SEND;
    hold_cpl[`DN_CPL_BYTE_LEN] = (h_op_reg == `DN_WOP_READ) ? h_length_reg : {`DN_LEN_W{1'b0}};
    hold_cpl_valid             = ~step_error & (h_signaled_reg | (step_status != 8'd0));
    hold_error                 = step_error;
    hold_wait                  = h_read_op;
  end

  // ==========================================================================
  // Post actions of the event
  // ==========================================================================
  wire [PW-1:0] read_expected = (h_valid && h_read_op && !older(
      q_rdpsn_reg, h_first_reg
  ) && !older(
      h_last_reg, q_rdpsn_reg
  )) ? q_rdpsn_reg : h_first_reg;
  wire head_read_open = h_valid & h_read_op & ~h_read_done;
  wire outstanding = (q_next_reg != q_una_reg) | h_valid;
  wire timer_due = ~older(now, q_deadline_reg);
  wire wake_due = ~older(now, q_wake_reg);
  wire read_in_sequence = ev_usable & ev_is_read & head_read_open & (ev_psn == read_expected);

  // An RNR NAK whose cumulative part stops at an unfinished READ or atomic
  // is an implied NAK and never pauses the QP.
  wire rnr_implied = ev_usable & ev_rnr & head_read_open & ~older(ev_psn, read_expected);

  reg rewind_ask;
  reg rewind_forced;

  always @* begin
    rewind_ask    = 1'b0;
    rewind_forced = 1'b0;
    if (ev_usable && ev_plain_ack) begin
      rewind_ask = head_read_open & ~older(ev_psn, h_first_reg);
    end else if (ev_usable && ev_nak && ev_code == `DN_NAK_PSN_SEQ) begin
      rewind_ask = 1'b1;
    end else if (rnr_implied) begin
      rewind_ask = 1'b1;
    end else if (ev_usable && ev_is_read) begin
      rewind_ask = ~head_read_open | older(read_expected, ev_psn);
    end else if (ev_kind_reg == EV_TIMER) begin
      rewind_ask    = q_flags_reg[F_ARMED] & outstanding & timer_due & ~q_flags_reg[F_PAUSED] &
                      ~q_flags_reg[F_ERROR] & ~q_flags_reg[F_FLUSH];
      rewind_forced = rewind_ask;
    end
  end

  wire [2:0] retry_base;
  wire recovering_after;

  // A plain ACK covers its own PSN, a NAK only the PSNs before it. Nothing
  // but the READ's own response moves una into an unfinished READ.
  wire [PW-1:0] partial_target = (ev_plain_ack | ev_is_read) ?
                                 ev_psn + {{(PW - 1) {1'b0}}, 1'b1} : ev_psn;
  wire partial_una = ev_usable & older(
      q_una_reg, partial_target
  ) & (read_in_sequence | (ev_is_ack & ~head_read_open));

  // The cumulative part is applied before the rewind: it refills the
  // retries and may end the recovery that would hold the rewind back.
  assign retry_base = partial_una ? q_retry_cnt_reg : q_retry_left_reg;
  assign recovering_after = q_flags_reg[F_RECOVER] & older(
      partial_una ? partial_target : q_una_reg, q_recover_reg
  );

  // The RETIREs of this event are held back until its ACK_ADVANCE has
  // gone, because the advance may name the last retired slot and the
  // scheduler frees a slot on its RETIRE. A full hold queue is let go, as
  // its head is then never the entry just pushed.
  wire walking = (state_reg == ST_HREAD) | (state_reg == ST_HLOAD) | (state_reg == ST_STEP);

  assign hold_block = retired_reg & ((walking & hold_room) | (state_reg == ST_POST) |
                                     (state_reg == ST_FINAL) | pend_advance_reg);

  // placement job of an in-sequence READ response or atomic acknowledge
  wire post_go = ~read_in_sequence | job_room;
  wire [PW-1:0] job_packets = ev_psn - h_first_reg;
  wire [4:0] job_shift = {2'b00, q_pmtu_reg} + 5'd7;
  wire [31:0] job_scaled = {8'd0, job_packets} << job_shift;

  assign job_pid    = ev_pkt_reg[`DN_RXPKT_PID];
  assign job_cslot  = ev_cslot_reg;
  assign job_wslot  = q_head_reg;
  assign job_offset = job_marker ? 32'd0 : job_scaled;
  assign job_source = ev_pkt_reg[`DN_RXPKT_PAYLOAD_OFF];
  assign job_length = ev_is_atomic ? 13'd8 : ev_pkt_reg[`DN_RXPKT_PAYLOAD_LEN];
  assign job_pd     = q_pd_reg;
  assign job_value  = ev_pkt_reg[`DN_RXPKT_ATOMIC_SWAP];

  // ==========================================================================
  // Engine
  // ==========================================================================
  wire [PW-1:0] psn_plus = ev_psn + {{(PW - 1) {1'b0}}, 1'b1};
  wire [TICK_W-1:0] retx_delay = ticks_of(q_timeout_reg);
  wire [TICK_W-1:0] until_deadline = q_deadline_reg - now;
  wire [TICK_W-1:0] until_wake = q_wake_reg - now;

  assign wpsn_slot = ev_wpsn_reg[`DN_WPSN_WSLOT];
  assign wpsn_record = {
    ev_wpsn_reg[`DN_WPSN_MSG_LEN],
    ev_wpsn_reg[`DN_WPSN_ERROR],
    ev_wpsn_reg[`DN_WPSN_FLUSHED],
    ev_wpsn_reg[`DN_WPSN_SIGNALED],
    ev_wpsn_reg[`DN_WPSN_OP],
    ev_wpsn_reg[`DN_WPSN_LAST_PSN],
    ev_wpsn_reg[`DN_WPSN_FIRST_PSN],
    ev_wpsn_reg[`DN_WPSN_INDEX]
  };
  wire [3:0] wpsn_op = ev_wpsn_reg[`DN_WPSN_OP];
  wire wpsn_read_op = (wpsn_op == `DN_WOP_READ) | (wpsn_op == `DN_WOP_CMP_SWAP) |
                      (wpsn_op == `DN_WOP_FETCH_ADD);

  always @* begin
    rcmd_data                 = {`DN_RCMD_W{1'b0}};
    rcmd_data[`DN_RCMD_QPN]   = q_qpn_reg;
    rcmd_data[`DN_RCMD_CSLOT] = ev_cslot_reg;
    rcmd_data[`DN_RCMD_PSN]   = q_una_reg;
    rcmd_data[`DN_RCMD_WSLOT] = q_head_reg;
    hold_rcmd                 = rcmd_data;
    hold_rcmd[`DN_RCMD_KIND]  = `DN_RCMDK_RETIRE;
    rcmd_valid                = 1'b0;
    hold_valid                = 1'b0;
    job_valid                 = 1'b0;
    job_marker                = 1'b0;
    job_atomic                = ev_is_atomic;
    q_read                    = 1'b0;
    q_write                   = 1'b0;
    w_write                   = 1'b0;
    n_write                   = 1'b0;
    h_read                    = 1'b0;
    retx_insert               = 1'b0;
    retx_bucket               = bucket_ahead(retx_now, until_deadline);
    wake_insert               = 1'b0;
    wake_bucket               = bucket_ahead(wake_now, until_wake);

    case (state_reg)
      ST_QREAD: begin
        q_read = ~s_dyngather_valid;
      end
      ST_APPEND: begin
        w_write = 1'b1;
        n_write = h_valid;
      end
      ST_HREAD: begin
        h_read = h_valid;
      end
      ST_STEP: begin
        if (step_retire && out_room) begin
          hold_valid = 1'b1;
          job_valid  = h_read_op;
          job_marker = 1'b1;
          job_atomic = 1'b0;
        end
      end
      ST_POST: begin
        job_valid = read_in_sequence & job_room;
      end
      ST_EMIT: begin
        if (pend_advance_reg) begin
          rcmd_valid               = 1'b1;
          rcmd_data[`DN_RCMD_KIND] = `DN_RCMDK_ACK_ADVANCE;
        end else if (pend_rewind_reg) begin
          rcmd_valid               = 1'b1;
          rcmd_data[`DN_RCMD_KIND] = `DN_RCMDK_REWIND;
        end else if (pend_pause_reg) begin
          rcmd_valid               = 1'b1;
          rcmd_data[`DN_RCMD_KIND] = `DN_RCMDK_PAUSE;
        end else if (pend_resume_reg) begin
          rcmd_valid               = 1'b1;
          rcmd_data[`DN_RCMD_KIND] = `DN_RCMDK_RESUME;
        end
        rcmd_valid = rcmd_valid & rcmd_room;
      end
      ST_WRITE: begin
        q_write     = ~s_dynfill_valid & ~stale_reg;
        retx_insert = ~s_dynfill_valid & ~stale_reg & q_flags_reg[F_ARMED];
        wake_insert = ~s_dynfill_valid & ~stale_reg & q_flags_reg[F_PAUSED];
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg    <= ST_IDLE;
      cnt_event    <= {`DN_NUM_CNT{1'b0}};
      rxdone_valid <= 1'b0;
    end else begin
      cnt_event    <= {`DN_NUM_CNT{1'b0}};
      rxdone_valid <= 1'b0;

      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_QREAD;
          end
        end

        ST_QREAD: begin
          if (!s_dyngather_valid) begin
            state_reg <= ST_QLOAD;
          end
        end

        ST_QLOAD: begin
          state_reg <= (ev_kind_reg == EV_WPSN) ? ST_APPEND : ST_HREAD;
        end

        ST_APPEND: begin
          state_reg <= ST_HREAD;
        end

        ST_HREAD: begin
          state_reg <= h_valid ? ST_HLOAD : (post_done_reg ? ST_FINAL : ST_POST);
        end

        ST_HLOAD: begin
          state_reg <= ST_STEP;
        end

        ST_STEP: begin
          if (step_retire) begin
            if (out_room) begin
              state_reg <= ST_HREAD;
            end
          end else begin
            state_reg <= post_done_reg ? ST_FINAL : ST_POST;
          end
        end

        ST_POST: begin
          if (post_go) begin
            state_reg <= h_valid ? ST_STEP : ST_FINAL;
          end
        end

        ST_FINAL: begin
          state_reg <= ST_EMIT;
        end

        ST_EMIT: begin
          if (!(pend_advance_reg || pend_rewind_reg || pend_pause_reg || pend_resume_reg)) begin
            state_reg <= ST_WRITE;
          end
          if (rcmd_valid && pend_rewind_reg && !pend_advance_reg) begin
            cnt_event[`DN_CNT_RETRANSMIT] <= 1'b1;
          end
        end

        default: begin
          if (!s_dynfill_valid || stale_reg) begin
            state_reg    <= ST_IDLE;
            rxdone_valid <= (ev_kind_reg == EV_RSP) & ~placed_reg;
          end
        end
      endcase

      if (state_reg == ST_POST && post_go && ev_kind_reg == EV_TIMER && rewind_forced) begin
        cnt_event[`DN_CNT_TIMEOUT] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Engine data path
  // ==========================================================================
  always @(posedge clk) begin
    // event capture
    if (idle) begin
      stale_reg                                                            <= 1'b0;
      post_done_reg                                                        <= 1'b0;
      progress_reg                                                         <= 1'b0;
      placed_reg                                                           <= 1'b0;
      force_reg                                                            <= 1'b0;
      retired_reg                                                          <= 1'b0;
      {pend_advance_reg, pend_rewind_reg, pend_pause_reg, pend_resume_reg} <= 4'd0;
      if (qperr_take) begin
        ev_kind_reg  <= EV_QPERR;
        ev_cslot_reg <= qperr_cslot;
      end else if (s_wpsn_ready) begin
        ev_kind_reg  <= EV_WPSN;
        ev_cslot_reg <= s_wpsn_data[`DN_WPSN_CSLOT];
        ev_wpsn_reg  <= s_wpsn_data;
        ev_pd_reg    <= wpsn_pd;
      end else if (s_rxrsp_ready) begin
        ev_kind_reg  <= EV_RSP;
        ev_cslot_reg <= s_rxrsp_data[`DN_RXPKT_CSLOT];
        ev_pkt_reg   <= s_rxrsp_data;
      end else if (wake_fire_valid) begin
        ev_kind_reg  <= EV_WAKE;
        ev_cslot_reg <= wake_fire_slot;
      end else begin
        ev_kind_reg  <= EV_TIMER;
        ev_cslot_reg <= retx_fire_slot;
      end
    end else if (s_dynfill_valid && fill_cslot == ev_cslot_reg) begin
      // a refill of the slot under work drops this event's write-back
      stale_reg <= 1'b1;
    end

    // state load
    if (state_reg == ST_QLOAD) begin
      q_una_reg        <= q_rdata[Q_UNA+:PW];
      q_next_reg       <= q_rdata[Q_NEXT+:PW];
      q_recover_reg    <= q_rdata[Q_RECOVER+:PW];
      q_rdpsn_reg      <= q_rdata[Q_RDPSN+:PW];
      q_deadline_reg   <= q_rdata[Q_DEADLINE+:TICK_W];
      q_wake_reg       <= q_rdata[Q_WAKE+:TICK_W];
      q_retry_left_reg <= q_rdata[Q_RETRY_LEFT+:3];
      q_rnr_left_reg   <= q_rdata[Q_RNR_LEFT+:3];
      q_rd_outst_reg   <= q_rdata[Q_RD_OUTST+:8];
      q_retire_reg     <= q_rdata[Q_RETIRE+:16];
      q_flags_reg      <= q_rdata[Q_FLAGS+:8];
      q_head_reg       <= q_rdata[Q_HEAD+:WW];
      q_tail_reg       <= q_rdata[Q_TAIL+:WW];
      q_count_reg      <= q_rdata[Q_COUNT+:WW+1];
      q_retry_cnt_reg  <= q_rdata[Q_RETRY_CNT+:3];
      q_rnr_retry_reg  <= q_rdata[Q_RNR_RETRY+:3];
      q_timeout_reg    <= q_rdata[Q_TIMEOUT+:5];
      q_qpn_reg        <= q_rdata[Q_QPN+:`DN_QPN_W];
      q_scqn_reg       <= q_rdata[Q_SCQN+:`DN_CQN_W];
      q_pmtu_reg       <= q_rdata[Q_PMTU+:3];
      q_pd_reg         <= q_rdata[Q_PD+:PD_W];
    end

    // append a WQE range at the tail
    if (state_reg == ST_APPEND) begin
      q_tail_reg      <= wpsn_slot;
      q_count_reg     <= q_count_reg + {{WW{1'b0}}, 1'b1};
      q_next_reg      <= ev_wpsn_reg[`DN_WPSN_LAST_PSN] + {{(PW - 1) {1'b0}}, 1'b1};
      q_qpn_reg       <= ev_wpsn_reg[`DN_WPSN_QPN];
      q_retry_cnt_reg <= ev_wpsn_reg[`DN_WPSN_RETRY_CNT];
      q_rnr_retry_reg <= ev_wpsn_reg[`DN_WPSN_RNR_RETRY];
      q_timeout_reg   <= ev_wpsn_reg[`DN_WPSN_TIMEOUT];
      q_scqn_reg      <= ev_wpsn_reg[`DN_WPSN_SCQN];
      q_pmtu_reg      <= ev_wpsn_reg[`DN_WPSN_PMTU];
      q_pd_reg        <= ev_pd_reg;
      if (!h_valid) begin
        q_head_reg       <= wpsn_slot;
        q_retry_left_reg <= ev_wpsn_reg[`DN_WPSN_RETRY_CNT];
        q_rnr_left_reg   <= ev_wpsn_reg[`DN_WPSN_RNR_RETRY];
      end
      if (wpsn_read_op) begin
        q_rd_outst_reg <= q_rd_outst_reg + 8'd1;
      end
    end

    // head record
    if (state_reg == ST_HLOAD) begin
      h_index_reg    <= h_rdata[W_INDEX+:16];
      h_first_reg    <= h_rdata[W_FIRST+:PW];
      h_last_reg     <= h_rdata[W_LAST+:PW];
      h_op_reg       <= h_rdata[W_OP+:4];
      h_signaled_reg <= h_rdata[W_SIGNALED];
      h_flushed_reg  <= h_rdata[W_FLUSHED];
      h_error_reg    <= h_rdata[W_ERROR+:8];
      h_length_reg   <= h_rdata[W_LENGTH+:`DN_LEN_W];
      h_next_reg     <= n_rdata;
    end

    // retire the oldest WQE
    if (state_reg == ST_STEP && step_retire && out_room) begin
      retired_reg <= 1'b1;
      // The last WQE stays the head when the list empties, so an
      // ACK_ADVANCE to the end of the list names a slot the scheduler
      // still holds rather than an unwritten link.
      if (q_count_reg != {{WW{1'b0}}, 1'b1}) begin
        q_head_reg <= h_next_reg;
      end
      q_count_reg  <= q_count_reg - {{WW{1'b0}}, 1'b1};
      q_retire_reg <= q_retire_reg + 16'd1;
      if (h_read_op) begin
        q_rd_outst_reg <= q_rd_outst_reg - 8'd1;
      end
      if (step_error) begin
        q_flags_reg[F_ERROR] <= 1'b1;
        q_flags_reg[F_ARMED] <= 1'b0;
        force_reg            <= 1'b0;
      end else if (!q_flags_reg[F_FLUSH] && !h_flushed_reg && older(q_una_reg, h_after)) begin
        q_una_reg        <= h_after;
        progress_reg     <= 1'b1;
        q_retry_left_reg <= q_retry_cnt_reg;
        q_rnr_left_reg   <= q_rnr_retry_reg;
      end
    end

    // post actions, once per event
    if (state_reg == ST_POST && post_go) begin
      post_done_reg <= 1'b1;
      placed_reg    <= read_in_sequence;

      // cumulative part inside the oldest WQE, or a READ response in
      // sequence; neither meets a rewind in the same event
      if (partial_una) begin
        q_una_reg        <= partial_target;
        progress_reg     <= 1'b1;
        q_retry_left_reg <= q_retry_cnt_reg;
        q_rnr_left_reg   <= q_rnr_retry_reg;
      end
      if (read_in_sequence) begin
        q_rdpsn_reg <= psn_plus;
      end

      // remote errors end the QP on the oldest WQE
      if (ev_usable && ev_nak && ev_code != `DN_NAK_PSN_SEQ) begin
        force_reg <= 1'b1;
        force_status_reg <= (ev_code == `DN_NAK_INV_REQ) ? `DN_CQS_REM_INV_REQ_ERR :
                            (ev_code == `DN_NAK_REM_ACCESS) ? `DN_CQS_REM_ACCESS_ERR :
                            `DN_CQS_REM_OP_ERR;
      end

      // receiver not ready: pause, wait 2^code ticks on the second wheel
      if (ev_usable && ev_rnr && !rnr_implied && !q_flags_reg[F_PAUSED]) begin
        if (q_rnr_left_reg == 3'd0 && q_rnr_retry_reg != RNR_UNLIMITED) begin
          force_reg        <= 1'b1;
          force_status_reg <= `DN_CQS_RNR_RETRY_EXC_ERR;
        end else begin
          if (q_rnr_retry_reg != RNR_UNLIMITED) begin
            q_rnr_left_reg <= q_rnr_left_reg - 3'd1;
          end
          q_flags_reg[F_PAUSED]  <= 1'b1;
          q_flags_reg[F_RECOVER] <= 1'b1;
          q_flags_reg[F_ARMED]   <= 1'b0;
          q_recover_reg          <= q_next_reg;
          q_wake_reg             <= now + ticks_of(ev_code);
          pend_pause_reg         <= 1'b1;
        end
      end

      // RNR delay over: resend from the oldest unacknowledged PSN
      if (ev_kind_reg == EV_WAKE && q_flags_reg[F_PAUSED] && wake_due) begin
        q_flags_reg[F_PAUSED] <= 1'b0;
        q_flags_reg[F_ARMED]  <= 1'b1;
        q_deadline_reg        <= now + retx_delay;
        pend_rewind_reg       <= 1'b1;
        pend_resume_reg       <= 1'b1;
      end

      // go back N, once per loss unless the timer forces it
      if (rewind_ask && (rewind_forced || !recovering_after)) begin
        if (retry_base == 3'd0) begin
          force_reg        <= 1'b1;
          force_status_reg <= `DN_CQS_RETRY_EXC_ERR;
        end else begin
          q_retry_left_reg       <= retry_base - 3'd1;
          q_flags_reg[F_RECOVER] <= 1'b1;
          q_recover_reg          <= q_next_reg;
          q_deadline_reg         <= now + retx_delay;
          pend_rewind_reg        <= 1'b1;
        end
      end

      if (ev_kind_reg == EV_QPERR) begin
        q_flags_reg[F_FLUSH]   <= 1'b1;
        q_flags_reg[F_ARMED]   <= 1'b0;
        q_flags_reg[F_PAUSED]  <= 1'b0;
        q_flags_reg[F_RECOVER] <= 1'b0;
      end
    end

    // progress: retries refilled where una moves, timer and send point here
    if (state_reg == ST_FINAL) begin
      // a rewind in the same event already restarts from una
      if (progress_reg && q_flags_reg[F_RECOVER] && !pend_rewind_reg) begin
        pend_advance_reg <= 1'b1;
      end
      if (!older(q_una_reg, q_recover_reg)) begin
        q_flags_reg[F_RECOVER] <= 1'b0;
      end
      if (q_flags_reg[F_ERROR] || q_flags_reg[F_FLUSH] || q_flags_reg[F_PAUSED] ||
          !outstanding || q_timeout_reg == 5'd0) begin
        q_flags_reg[F_ARMED] <= 1'b0;
      end else if (!q_flags_reg[F_ARMED] || progress_reg) begin
        q_flags_reg[F_ARMED] <= 1'b1;
        q_deadline_reg       <= now + retx_delay;
      end
    end

    // rcmd emission in a fixed order
    if (state_reg == ST_EMIT && rcmd_valid) begin
      if (pend_advance_reg) begin
        pend_advance_reg <= 1'b0;
      end else if (pend_rewind_reg) begin
        pend_rewind_reg <= 1'b0;
      end else if (pend_pause_reg) begin
        pend_pause_reg <= 1'b0;
      end else begin
        pend_resume_reg <= 1'b0;
      end
    end

    if (state_reg == ST_WRITE) begin
      rxdone_data <= ev_pkt_reg[`DN_RXPKT_PID];
    end
  end

endmodule
