// ----------------------------------------------------------------------------
// dn_rel.v
// Requester reliability, retirement and go-back-N
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel (
    input  wire                   clk,
    input  wire                   rst,
    // only the timer tick is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                   init_done,
    output reg  [`DN_NUM_CNT-1:0] cnt_event,
    // write numbers and the placement inputs serve READ data placement,
    // which this revision does not build
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_WRNUM_W-1:0] wr_issued,
    input  wire [`DN_WRNUM_W-1:0] wr_done,
    /* verilator lint_on UNUSEDSIGNAL */

    // response packets
    input  wire                    s_rxrsp_valid,
    output wire                    s_rxrsp_ready,
    input  wire [ `DN_RXPKT_W-1:0] s_rxrsp_data,
    output wire                    m_rxrd_rel_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                    m_rxrd_rel_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [  `DN_RXRD_W-1:0] m_rxrd_rel_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                    s_rxrd_rel_rsp_valid,
    input  wire [  `DN_DATA_W-1:0] s_rxrd_rel_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                     m_rxdone_rel_valid,
    output reg  [`DN_RXDONE_W-1:0] m_rxdone_rel_data,

    // WQE PSN ranges and commands to the scheduler
    input  wire                  s_wpsn_valid,
    output wire                  s_wpsn_ready,
    input  wire [`DN_WPSN_W-1:0] s_wpsn_data,
    output wire                  m_rcmd_valid,
    input  wire                  m_rcmd_ready,
    output wire [`DN_RCMD_W-1:0] m_rcmd_data,

    // READ response placement
    /* verilator lint_off UNUSEDSIGNAL */
    output wire                    m_lwrd_valid,
    input  wire                    m_lwrd_ready,
    output wire [`DN_WRDREQ_W-1:0] m_lwrd_data,
    input  wire                    s_lwrd_rsp_valid,
    input  wire [   `DN_WQE_W-1:0] s_lwrd_rsp_data,
    output wire                    m_lkey_valid,
    input  wire                    m_lkey_ready,
    output wire [  `DN_KREQ_W-1:0] m_lkey_data,
    input  wire                    s_lkey_rsp_valid,
    input  wire [  `DN_KRSP_W-1:0] s_lkey_rsp_data,
    output wire                    m_relwr_valid,
    input  wire                    m_relwr_ready,
    output wire [`DN_WRBEAT_W-1:0] m_relwr_data,
    input  wire                    s_relwr_rsp_valid,
    input  wire [`DN_WRDONE_W-1:0] s_relwr_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // completions
    output wire                 m_scpl_valid,
    input  wire                 m_scpl_ready,
    output wire [`DN_CPL_W-1:0] m_scpl_data,
    output wire                 m_relerr_valid,
    input  wire                 m_relerr_ready,
    output wire [`DN_CPL_W-1:0] m_relerr_data,

    // dynamic context fields
    input  wire                     s_dynfill_valid,
    input  wire [`DN_DYNFILL_W-1:0] s_dynfill_data,
    input  wire                     s_dyngather_valid,
    input  wire [`DN_SLOTREQ_W-1:0] s_dyngather_data,
    output reg  [`DN_QPC_DYN_W-1:0] m_gather_data,

    // QP error notice
    input wire                   s_qperr_valid,
    input wire [`DN_QPERR_W-1:0] s_qperr_data
);

  // ==========================================================================
  // Sizes and encodings
  // ==========================================================================
  localparam CSLOTS = `DN_CSLOTS;
  localparam CW = `DN_CSLOT_W;
  localparam WSLOTS = `DN_WSLOTS;
  localparam WW = `DN_WSLOT_W;
  localparam PW = `DN_PSN_W;
  localparam TICK_W = 24;
  localparam DELAY_CAP = 22;

  // connection fields that travel with each WQE range, in the spare bits
  localparam WPSN_RETRY_CNT = 112;
  localparam WPSN_RNR_RETRY = 116;
  localparam WPSN_TIMEOUT = 120;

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
  localparam [3:0] ST_CREDIT = 4'd7;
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
  localparam Q_W = Q_QPN + `DN_QPN_W;

  // per-WQE record
  localparam W_INDEX = 0;
  localparam W_FIRST = 16;
  localparam W_LAST = W_FIRST + PW;
  localparam W_OP = W_LAST + PW;
  localparam W_SIGNALED = W_OP + 4;
  localparam W_FLUSHED = W_SIGNALED + 1;
  localparam W_ERROR = W_FLUSHED + 1;
  localparam W_W = W_ERROR + 8;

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

  assign init_done        = ~rst;

  // ==========================================================================
  // Placement path, not built in this revision
  // ==========================================================================
  // READ response data is not placed yet, so the row, WQE, key and write
  // channels stay idle.
  assign m_rxrd_rel_valid = 1'b0;
  assign m_rxrd_rel_data  = {`DN_RXRD_W{1'b0}};
  assign m_lwrd_valid     = 1'b0;
  assign m_lwrd_data      = {`DN_WRDREQ_W{1'b0}};
  assign m_lkey_valid     = 1'b0;
  assign m_lkey_data      = {`DN_KREQ_W{1'b0}};
  assign m_relwr_valid    = 1'b0;
  assign m_relwr_data     = {`DN_WRBEAT_W{1'b0}};

  // ==========================================================================
  // Timer tick
  // ==========================================================================
  reg  [      15:0] tick_count_reg;
  reg  [TICK_W-1:0] now_reg;
  wire [      15:0] tick_period = cfg[`DN_CFG_TIMER_TICK];
  wire              tick = (tick_count_reg + 16'd1 >= tick_period);

  always @(posedge clk) begin
    if (rst) begin
      tick_count_reg <= 16'd0;
      now_reg        <= {TICK_W{1'b0}};
    end else if (tick) begin
      tick_count_reg <= 16'd0;
      now_reg        <= now_reg + {{(TICK_W - 1) {1'b0}}, 1'b1};
    end else begin
      tick_count_reg <= tick_count_reg + 16'd1;
    end
  end

  // ==========================================================================
  // Wheels: retransmit deadlines, RNR delays
  // ==========================================================================
  wire          retx_fire_valid;
  wire          retx_fire_ready;
  wire [CW-1:0] retx_fire_slot;
  wire [   7:0] retx_now;
  reg           retx_insert;
  reg  [   7:0] retx_bucket;
  wire          wake_fire_valid;
  wire          wake_fire_ready;
  wire [CW-1:0] wake_fire_slot;
  wire [   7:0] wake_now;
  reg           wake_insert;
  reg  [   7:0] wake_bucket;
  reg  [CW-1:0] ev_cslot_reg;

  dn_rel_wheel #(
      .SLOTS  (CSLOTS),
      .BUCKETS(256)
  ) u_retx_wheel (
      .clk          (clk),
      .rst          (rst),
      .tick         (tick),
      .insert_valid (retx_insert),
      .insert_slot  (ev_cslot_reg),
      .insert_bucket(retx_bucket),
      .m_fire_valid (retx_fire_valid),
      .m_fire_ready (retx_fire_ready),
      .m_fire_slot  (retx_fire_slot),
      .now_bucket   (retx_now)
  );

  dn_rel_wheel #(
      .SLOTS  (CSLOTS),
      .BUCKETS(256)
  ) u_wake_wheel (
      .clk          (clk),
      .rst          (rst),
      .tick         (tick),
      .insert_valid (wake_insert),
      .insert_slot  (ev_cslot_reg),
      .insert_bucket(wake_bucket),
      .m_fire_valid (wake_fire_valid),
      .m_fire_ready (wake_fire_ready),
      .m_fire_slot  (wake_fire_slot),
      .now_bucket   (wake_now)
  );

  // ==========================================================================
  // QP error notices
  // ==========================================================================
  wire                   qperr_valid;
  wire                   qperr_take;
  wire [         CW-1:0] qperr_cslot;
  // the slot names the QP
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_QPERR_W-1:0] qperr_data;
  /* verilator lint_on UNUSEDSIGNAL */

  dn_fifo #(
      .WIDTH(`DN_QPERR_W),
      .DEPTH(4)
  ) u_qperr_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_qperr_valid),
      // one QP error at a time passes the completion engine
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data (s_qperr_data),
      .m_valid(qperr_valid),
      .m_ready(qperr_take),
      .m_data (qperr_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign qperr_cslot = qperr_data[`DN_QPERR_CSLOT];

  // ==========================================================================
  // Output queues
  // ==========================================================================
  reg                   rcmd_push;
  reg  [`DN_RCMD_W-1:0] rcmd_in;
  reg                   scpl_push;
  reg                   relerr_push;
  reg  [ `DN_CPL_W-1:0] cpl_in;
  wire                  rcmd_room;
  wire                  scpl_room;
  wire                  relerr_room;

  dn_fifo #(
      .WIDTH(`DN_RCMD_W),
      .DEPTH(4)
  ) u_rcmd_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rcmd_push),
      .s_ready(rcmd_room),
      .s_data (rcmd_in),
      .m_valid(m_rcmd_valid),
      .m_ready(m_rcmd_ready),
      .m_data (m_rcmd_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  dn_fifo #(
      .WIDTH(`DN_CPL_W),
      .DEPTH(4)
  ) u_scpl_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(scpl_push),
      .s_ready(scpl_room),
      .s_data (cpl_in),
      .m_valid(m_scpl_valid),
      .m_ready(m_scpl_ready),
      .m_data (m_scpl_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  dn_fifo #(
      .WIDTH(`DN_CPL_W),
      .DEPTH(2)
  ) u_relerr_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(relerr_push),
      .s_ready(relerr_room),
      .s_data (cpl_in),
      .m_valid(m_relerr_valid),
      .m_ready(m_relerr_ready),
      .m_data (m_relerr_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire                     out_room = rcmd_room & scpl_room & relerr_room;

  // ==========================================================================
  // State RAMs
  // ==========================================================================
  reg  [              3:0] state_reg;
  reg                      q_read;
  reg                      q_write;
  reg  [          Q_W-1:0] q_wdata;
  wire [          Q_W-1:0] q_rdata;
  reg                      w_write;
  reg  [           WW-1:0] w_waddr;
  reg  [          W_W-1:0] w_wdata;
  reg                      n_write;
  reg  [           WW-1:0] n_waddr;
  reg  [           WW-1:0] n_wdata;
  reg                      h_read;
  reg  [           WW-1:0] h_raddr;
  wire [          W_W-1:0] h_rdata;
  wire [           WW-1:0] n_rdata;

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
      .wr_addr(w_waddr),
      .wr_data(w_wdata),
      .rd_en  (h_read & ~rst),
      .rd_addr(h_raddr),
      .rd_data(h_rdata)
  );

  dn_ram_1r1w #(
      .DEPTH(WSLOTS),
      .WIDTH(WW)
  ) u_next_ram (
      .clk    (clk),
      .wr_en  (n_write & ~rst),
      .wr_addr(n_waddr),
      .wr_data(n_wdata),
      .rd_en  (h_read & ~rst),
      .rd_addr(h_raddr),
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
  reg                    stale_reg;

  wire                   idle = (state_reg == ST_IDLE);

  assign qperr_take      = idle & qperr_valid;
  assign s_wpsn_ready    = idle & ~qperr_valid & s_wpsn_valid & ~rst;
  assign s_rxrsp_ready   = idle & ~qperr_valid & ~s_wpsn_valid & s_rxrsp_valid & ~rst;
  assign wake_fire_ready = idle & ~qperr_valid & ~s_wpsn_valid & ~s_rxrsp_valid;
  assign retx_fire_ready = idle & ~qperr_valid & ~s_wpsn_valid & ~s_rxrsp_valid & ~wake_fire_valid;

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
  reg [WW-1:0] q_head_reg;
  reg [WW-1:0] q_tail_reg;
  reg [WW:0] q_count_reg;
  reg [2:0] q_retry_cnt_reg;
  reg [2:0] q_rnr_retry_reg;
  reg [4:0] q_timeout_reg;
  reg [`DN_QPN_W-1:0] q_qpn_reg;

  reg [15:0] h_index_reg;
  reg [PW-1:0] h_first_reg;
  reg [PW-1:0] h_last_reg;
  reg [3:0] h_op_reg;
  reg h_signaled_reg;
  reg h_flushed_reg;
  reg [7:0] h_error_reg;
  reg [WW-1:0] h_next_reg;

  reg post_done_reg;
  reg progress_reg;
  reg force_reg;
  reg [7:0] force_status_reg;
  reg pend_advance_reg;
  reg pend_rewind_reg;
  reg pend_pause_reg;
  reg pend_resume_reg;
  reg [WW-1:0] credit_slot_reg;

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
  wire ev_is_read = (ev_opcode == `DN_OP_READ_RESP_FIRST) |
                    (ev_opcode == `DN_OP_READ_RESP_MIDDLE) |
                    (ev_opcode == `DN_OP_READ_RESP_LAST) | (ev_opcode == `DN_OP_READ_RESP_ONLY) |
                    (ev_opcode == `DN_OP_ATOMIC_ACK);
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

  always @* begin
    cpl_in                 = {`DN_CPL_W{1'b0}};
    cpl_in[`DN_CPL_QPN]    = q_qpn_reg;
    cpl_in[`DN_CPL_OPCODE] = {4'd0, h_op_reg};
    cpl_in[`DN_CPL_STATUS] = step_status;
    cpl_in[`DN_CPL_INDEX]  = h_index_reg;
    cpl_in[`DN_CPL_FLAGS]  = 8'd1 << `DN_CQEF_SEND;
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
  wire timer_due = ~older(now_reg, q_deadline_reg);
  wire wake_due = ~older(now_reg, q_wake_reg);

  reg rewind_ask;
  reg rewind_forced;

  always @* begin
    rewind_ask    = 1'b0;
    rewind_forced = 1'b0;
    if (ev_usable && ev_plain_ack) begin
      rewind_ask = head_read_open & ~older(ev_psn, h_first_reg);
    end else if (ev_usable && ev_nak && ev_code == `DN_NAK_PSN_SEQ) begin
      rewind_ask = 1'b1;
    end else if (ev_usable && ev_is_read) begin
      rewind_ask = ~head_read_open | older(read_expected, ev_psn);
    end else if (ev_kind_reg == EV_TIMER) begin
      rewind_ask    = q_flags_reg[F_ARMED] & outstanding & timer_due & ~q_flags_reg[F_PAUSED] &
                      ~q_flags_reg[F_ERROR] & ~q_flags_reg[F_FLUSH];
      rewind_forced = rewind_ask;
    end
  end

  wire read_in_sequence = ev_usable & ev_is_read & head_read_open & (ev_psn == read_expected);
  wire [2:0] retry_base;
  wire recovering_after;

  // A plain ACK covers its own PSN, a NAK only the PSNs before it.
  wire [PW-1:0] partial_target = (ev_plain_ack | ev_is_read) ?
                                 ev_psn + {{(PW - 1) {1'b0}}, 1'b1} : ev_psn;
  wire partial_una = ev_usable & ~(ev_is_read & ~read_in_sequence) &
                     (ev_is_ack | ev_is_read) & older(
      q_una_reg, partial_target
  ) & ~(ev_plain_ack & head_read_open);

  // The cumulative part is applied before the rewind: it refills the
  // retries and may end the recovery that would hold the rewind back.
  assign retry_base = partial_una ? q_retry_cnt_reg : q_retry_left_reg;
  assign recovering_after = q_flags_reg[F_RECOVER] & older(
      partial_una ? partial_target : q_una_reg, q_recover_reg
  );

  // ==========================================================================
  // Engine
  // ==========================================================================
  wire [PW-1:0] psn_plus = ev_psn + {{(PW - 1) {1'b0}}, 1'b1};
  wire [TICK_W-1:0] retx_delay = ticks_of(q_timeout_reg);
  wire [TICK_W-1:0] until_deadline = q_deadline_reg - now_reg;
  wire [TICK_W-1:0] until_wake = q_wake_reg - now_reg;

  wire [WW-1:0] wpsn_slot = ev_wpsn_reg[`DN_WPSN_WSLOT];
  wire [W_W-1:0] wpsn_record = {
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

  function [7:0] bucket_ahead;
    input [7:0] now;
    input [TICK_W-1:0] delay;
    begin
      if (delay == {TICK_W{1'b0}}) begin
        bucket_ahead = now;
      end else if (delay > {{(TICK_W - 9) {1'b0}}, 9'd256}) begin
        bucket_ahead = now - 8'd1;
      end else begin
        bucket_ahead = now + delay[7:0] - 8'd1;
      end
    end
  endfunction

  always @* begin
    rcmd_in                 = {`DN_RCMD_W{1'b0}};
    rcmd_in[`DN_RCMD_QPN]   = q_qpn_reg;
    rcmd_in[`DN_RCMD_CSLOT] = ev_cslot_reg;
    rcmd_in[`DN_RCMD_PSN]   = q_una_reg;
    rcmd_in[`DN_RCMD_WSLOT] = q_head_reg;
    rcmd_push               = 1'b0;
    scpl_push               = 1'b0;
    relerr_push             = 1'b0;
    q_read                  = 1'b0;
    q_write                 = 1'b0;
    w_write                 = 1'b0;
    w_waddr                 = wpsn_slot;
    w_wdata                 = wpsn_record;
    n_write                 = 1'b0;
    n_waddr                 = q_tail_reg;
    n_wdata                 = wpsn_slot;
    h_read                  = 1'b0;
    h_raddr                 = q_head_reg;
    retx_insert             = 1'b0;
    retx_bucket             = bucket_ahead(retx_now, until_deadline);
    wake_insert             = 1'b0;
    wake_bucket             = bucket_ahead(wake_now, until_wake);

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
          rcmd_push              = 1'b1;
          rcmd_in[`DN_RCMD_KIND] = `DN_RCMDK_RETIRE;
          scpl_push              = ~step_error & (h_signaled_reg | (step_status != 8'd0));
          relerr_push            = step_error;
        end
      end
      ST_CREDIT: begin
        rcmd_push               = 1'b1;
        rcmd_in[`DN_RCMD_KIND]  = `DN_RCMDK_CREDIT;
        rcmd_in[`DN_RCMD_WSLOT] = credit_slot_reg;
      end
      ST_EMIT: begin
        if (pend_advance_reg) begin
          rcmd_push              = 1'b1;
          rcmd_in[`DN_RCMD_KIND] = `DN_RCMDK_ACK_ADVANCE;
        end else if (pend_rewind_reg) begin
          rcmd_push              = 1'b1;
          rcmd_in[`DN_RCMD_KIND] = `DN_RCMDK_REWIND;
        end else if (pend_pause_reg) begin
          rcmd_push              = 1'b1;
          rcmd_in[`DN_RCMD_KIND] = `DN_RCMDK_PAUSE;
        end else if (pend_resume_reg) begin
          rcmd_push              = 1'b1;
          rcmd_in[`DN_RCMD_KIND] = `DN_RCMDK_RESUME;
        end
        rcmd_push = rcmd_push & rcmd_room;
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
      state_reg          <= ST_IDLE;
      cnt_event          <= {`DN_NUM_CNT{1'b0}};
      m_rxdone_rel_valid <= 1'b0;
    end else begin
      cnt_event          <= {`DN_NUM_CNT{1'b0}};
      m_rxdone_rel_valid <= 1'b0;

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
              state_reg <= h_read_op ? ST_CREDIT : ST_HREAD;
            end
          end else begin
            state_reg <= post_done_reg ? ST_FINAL : ST_POST;
          end
        end

        ST_CREDIT: begin
          if (rcmd_room) begin
            state_reg <= ST_HREAD;
          end
        end

        ST_POST: begin
          state_reg <= h_valid ? ST_STEP : ST_FINAL;
        end

        ST_FINAL: begin
          state_reg <= ST_EMIT;
        end

        ST_EMIT: begin
          if (!(pend_advance_reg || pend_rewind_reg || pend_pause_reg || pend_resume_reg)) begin
            state_reg <= ST_WRITE;
          end
          if (rcmd_push && pend_rewind_reg && !pend_advance_reg) begin
            cnt_event[`DN_CNT_RETRANSMIT] <= 1'b1;
          end
        end

        default: begin
          if (!s_dynfill_valid || stale_reg) begin
            state_reg          <= ST_IDLE;
            m_rxdone_rel_valid <= (ev_kind_reg == EV_RSP);
          end
        end
      endcase

      if (state_reg == ST_POST && ev_kind_reg == EV_TIMER && rewind_forced) begin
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
      force_reg                                                            <= 1'b0;
      {pend_advance_reg, pend_rewind_reg, pend_pause_reg, pend_resume_reg} <= 4'd0;
      if (qperr_take) begin
        ev_kind_reg  <= EV_QPERR;
        ev_cslot_reg <= qperr_cslot;
      end else if (s_wpsn_ready) begin
        ev_kind_reg  <= EV_WPSN;
        ev_cslot_reg <= s_wpsn_data[`DN_WPSN_CSLOT];
        ev_wpsn_reg  <= s_wpsn_data;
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
    end

    // append a WQE range at the tail
    if (state_reg == ST_APPEND) begin
      q_tail_reg      <= wpsn_slot;
      q_count_reg     <= q_count_reg + {{WW{1'b0}}, 1'b1};
      q_next_reg      <= ev_wpsn_reg[`DN_WPSN_LAST_PSN] + {{(PW - 1) {1'b0}}, 1'b1};
      q_qpn_reg       <= ev_wpsn_reg[`DN_WPSN_QPN];
      q_retry_cnt_reg <= ev_wpsn_reg[WPSN_RETRY_CNT+:3];
      q_rnr_retry_reg <= ev_wpsn_reg[WPSN_RNR_RETRY+:3];
      q_timeout_reg   <= ev_wpsn_reg[WPSN_TIMEOUT+:5];
      if (!h_valid) begin
        q_head_reg       <= wpsn_slot;
        q_retry_left_reg <= ev_wpsn_reg[WPSN_RETRY_CNT+:3];
        q_rnr_left_reg   <= ev_wpsn_reg[WPSN_RNR_RETRY+:3];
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
      h_next_reg     <= n_rdata;
    end

    // retire the oldest WQE
    if (state_reg == ST_STEP && step_retire && out_room) begin
      q_head_reg <= h_next_reg;
      q_count_reg <= q_count_reg - {{WW{1'b0}}, 1'b1};
      q_retire_reg <= q_retire_reg + 16'd1;
      credit_slot_reg <= q_head_reg;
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
    if (state_reg == ST_POST) begin
      post_done_reg <= 1'b1;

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
      if (ev_usable && ev_rnr && !q_flags_reg[F_PAUSED]) begin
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
          q_wake_reg             <= now_reg + ticks_of(ev_code);
          pend_pause_reg         <= 1'b1;
        end
      end

      // RNR delay over: resend from the oldest unacknowledged PSN
      if (ev_kind_reg == EV_WAKE && q_flags_reg[F_PAUSED] && wake_due) begin
        q_flags_reg[F_PAUSED] <= 1'b0;
        q_flags_reg[F_ARMED]  <= 1'b1;
        q_deadline_reg        <= now_reg + retx_delay;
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
          q_deadline_reg         <= now_reg + retx_delay;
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
        q_deadline_reg       <= now_reg + retx_delay;
      end
    end

    // rcmd emission in a fixed order
    if (state_reg == ST_EMIT && rcmd_push) begin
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
      m_rxdone_rel_data <= ev_pkt_reg[`DN_RXPKT_PID];
    end
  end

endmodule
