// ----------------------------------------------------------------------------
// tb.sv
// Requester reliability unit test: retirement, rewinds and timers
// ----------------------------------------------------------------------------
`timescale 1ns / 1ps
`include "dn_defs.vh"

module tb;
  import dn_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int TICK_CYCLES = 8;
  localparam int TIMEOUT = 2000000;

  // connection fields carried in the spare bits of a WQE range
  localparam int WPSN_RETRY_CNT = 112;
  localparam int WPSN_RNR_RETRY = 116;
  localparam int WPSN_TIMEOUT = 120;

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.5625 clk = ~clk;

  logic [    `DN_CFG_W-1:0] cfg;
  wire                      init_done;
  wire  [  `DN_NUM_CNT-1:0] cnt_event;

  logic                     rxrsp_valid;
  wire                      rxrsp_ready;
  logic [  `DN_RXPKT_W-1:0] rxrsp_data;
  wire                      rxdone_valid;
  wire  [ `DN_RXDONE_W-1:0] rxdone_data;
  logic                     wpsn_valid;
  wire                      wpsn_ready;
  logic [   `DN_WPSN_W-1:0] wpsn_data;
  wire                      rcmd_valid;
  logic                     rcmd_ready;
  wire  [   `DN_RCMD_W-1:0] rcmd_data;
  wire                      scpl_valid;
  logic                     scpl_ready;
  wire  [    `DN_CPL_W-1:0] scpl_data;
  wire                      relerr_valid;
  logic                     relerr_ready;
  wire  [    `DN_CPL_W-1:0] relerr_data;
  logic                     dynfill_valid;
  logic [`DN_DYNFILL_W-1:0] dynfill_data;
  logic                     dyngather_valid;
  logic [`DN_SLOTREQ_W-1:0] dyngather_data;
  wire  [`DN_QPC_DYN_W-1:0] gather_data;
  logic                     qperr_valid;
  logic [  `DN_QPERR_W-1:0] qperr_data;

  wire                      rxrd_valid;
  wire  [   `DN_RXRD_W-1:0] rxrd_data;
  wire                      lwrd_valid;
  wire  [ `DN_WRDREQ_W-1:0] lwrd_data;
  wire                      lkey_valid;
  wire  [   `DN_KREQ_W-1:0] lkey_data;
  wire                      relwr_valid;
  wire  [ `DN_WRBEAT_W-1:0] relwr_data;

  dn_rel dut (
      .clk                 (clk),
      .rst                 (rst),
      .cfg                 (cfg),
      .init_done           (init_done),
      .cnt_event           (cnt_event),
      .wr_issued           (16'd0),
      .wr_done             (16'd0),
      .s_rxrsp_valid       (rxrsp_valid),
      .s_rxrsp_ready       (rxrsp_ready),
      .s_rxrsp_data        (rxrsp_data),
      .m_rxrd_rel_valid    (rxrd_valid),
      .m_rxrd_rel_ready    (1'b1),
      .m_rxrd_rel_data     (rxrd_data),
      .s_rxrd_rel_rsp_valid(1'b0),
      .s_rxrd_rel_rsp_data ({`DN_DATA_W{1'b0}}),
      .m_rxdone_rel_valid  (rxdone_valid),
      .m_rxdone_rel_data   (rxdone_data),
      .s_wpsn_valid        (wpsn_valid),
      .s_wpsn_ready        (wpsn_ready),
      .s_wpsn_data         (wpsn_data),
      .m_rcmd_valid        (rcmd_valid),
      .m_rcmd_ready        (rcmd_ready),
      .m_rcmd_data         (rcmd_data),
      .m_lwrd_valid        (lwrd_valid),
      .m_lwrd_ready        (1'b1),
      .m_lwrd_data         (lwrd_data),
      .s_lwrd_rsp_valid    (1'b0),
      .s_lwrd_rsp_data     ({`DN_WQE_W{1'b0}}),
      .m_lkey_valid        (lkey_valid),
      .m_lkey_ready        (1'b1),
      .m_lkey_data         (lkey_data),
      .s_lkey_rsp_valid    (1'b0),
      .s_lkey_rsp_data     ({`DN_KRSP_W{1'b0}}),
      .m_relwr_valid       (relwr_valid),
      .m_relwr_ready       (1'b1),
      .m_relwr_data        (relwr_data),
      .s_relwr_rsp_valid   (1'b0),
      .s_relwr_rsp_data    ({`DN_WRDONE_W{1'b0}}),
      .m_scpl_valid        (scpl_valid),
      .m_scpl_ready        (scpl_ready),
      .m_scpl_data         (scpl_data),
      .m_relerr_valid      (relerr_valid),
      .m_relerr_ready      (relerr_ready),
      .m_relerr_data       (relerr_data),
      .s_dynfill_valid     (dynfill_valid),
      .s_dynfill_data      (dynfill_data),
      .s_dyngather_valid   (dyngather_valid),
      .s_dyngather_data    (dyngather_data),
      .m_gather_data       (gather_data),
      .s_qperr_valid       (qperr_valid),
      .s_qperr_data        (qperr_data)
  );

  initial begin
    cfg                     = '0;
    cfg[`DN_CFG_ENABLE]     = 1'b1;
    cfg[`DN_CFG_TIMER_TICK] = 16'(TICK_CYCLES);
  end

  // ==========================================================================
  // Output collection with back-pressure
  // ==========================================================================
  typedef struct {
    int          kind;
    int          cslot;
    logic [23:0] psn;
    int          wslot;
  } rcmd_t;

  typedef struct {
    int qpn;
    int index;
    int status;
    int opcode;
  } cpl_t;

  rcmd_t  rcmds             [$];
  cpl_t   scpls             [$];
  cpl_t   relerrs           [$];
  int     retransmits = 0;
  int     timeouts = 0;
  int     errors = 0;
  int     rxdones = 0;
  int     ready_chance = 70;
  dn_rand out_rand = new(3);
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  always @(posedge clk) begin
    if (rst) begin
      rcmd_ready   <= 1'b0;
      scpl_ready   <= 1'b0;
      relerr_ready <= 1'b0;
    end else begin
      if (rcmd_valid && rcmd_ready) begin
        rcmds.push_back('{kind: int'(rcmd_data[`DN_RCMD_KIND]),
                        cslot: int'(rcmd_data[`DN_RCMD_CSLOT]), psn: rcmd_data[`DN_RCMD_PSN],
                        wslot: int'(rcmd_data[`DN_RCMD_WSLOT])});
      end
      if (scpl_valid && scpl_ready) begin
        scpls.push_back(
            '{qpn: int'(scpl_data[`DN_CPL_QPN]), index: int'(scpl_data[`DN_CPL_INDEX]),
            status: int'(scpl_data[`DN_CPL_STATUS]), opcode: int'(scpl_data[`DN_CPL_OPCODE])});
      end
      if (relerr_valid && relerr_ready) begin
        relerrs.push_back('{qpn: int'(relerr_data[`DN_CPL_QPN]),
                          index: int'(relerr_data[`DN_CPL_INDEX]),
                          status: int'(relerr_data[`DN_CPL_STATUS]),
                          opcode: int'(relerr_data[`DN_CPL_OPCODE])});
      end
      if (cnt_event[`DN_CNT_RETRANSMIT]) retransmits++;
      if (cnt_event[`DN_CNT_TIMEOUT]) timeouts++;
      if (rxdone_valid) rxdones++;
      rcmd_ready   <= out_rand.percent(ready_chance);
      scpl_ready   <= out_rand.percent(ready_chance);
      relerr_ready <= out_rand.percent(ready_chance);
    end
  end

  // placement channels stay idle in this revision
  always @(posedge clk) begin
    if (!rst && (rxrd_valid || lwrd_valid || lkey_valid || relwr_valid)) begin
      fail("placement channel used");
    end
  end

  // ==========================================================================
  // Requester model: post order, coverage of ACKs, expected completions
  // ==========================================================================
  // Each QP keeps its posted WQEs; an ACK retires SEND and WRITE WQEs whose
  // last PSN it covers, in post order (specification, section 8.3).
  typedef struct {
    int          wslot;
    int          index;
    logic [23:0] first;
    logic [23:0] last;
    int          op;
    bit          signaled;
    bit          flushed;
  } wqe_t;

  wqe_t posted[int] [$];
  int   qpn_of[int];

  function automatic bit psn_older(logic [23:0] a, logic [23:0] b);
    logic [23:0] d = a - b;
    return d[23];
  endfunction

  // leading SEND and WRITE WQEs whose last PSN an ACK of psn covers
  function automatic int covered_by(int cslot, logic [23:0] psn);
    int count = 0;
    foreach (posted[cslot][i]) begin
      if (psn_older(psn, posted[cslot][i].last) || posted[cslot][i].op >= 4) break;
      count++;
    end
    return count;
  endfunction

  // ==========================================================================
  // Stimulus tasks
  // ==========================================================================
  task automatic fill(int cslot, int qpn, logic [23:0] psn);
    logic [`DN_QPC_DYN_W-1:0] dyn = '0;
    dyn[`DN_DYN_UNA_PSN] = psn;
    dyn[`DN_DYN_SQ_PSN] = psn;
    dyn[`DN_DYN_RD_RESP_PSN] = psn;
    dyn[`DN_DYN_STATE] = `DN_QPS_RTS;
    @(posedge clk);
    dynfill_valid <= 1'b1;
    dynfill_data  <= {dyn, 11'(cslot)};
    @(posedge clk);
    dynfill_valid <= 1'b0;
    qpn_of[cslot] = qpn;
    posted[cslot] = {};
  endtask

  task automatic post(int cslot, int wslot, int index, logic [23:0] first, int packets, int op,
                      bit signaled, int retry, int rnr, int timeout_code, bit flushed = 0,
                      int error = 0);
    logic [`DN_WPSN_W-1:0] w = '0;
    wqe_t e;
    w[`DN_WPSN_QPN]       = 14'(qpn_of[cslot]);
    w[`DN_WPSN_CSLOT]     = 11'(cslot);
    w[`DN_WPSN_WSLOT]     = 9'(wslot);
    w[`DN_WPSN_INDEX]     = 16'(index);
    w[`DN_WPSN_FIRST_PSN] = first;
    w[`DN_WPSN_LAST_PSN]  = first + 24'(packets - 1);
    w[`DN_WPSN_OP]        = 4'(op);
    w[`DN_WPSN_SIGNALED]  = signaled;
    w[`DN_WPSN_FLUSHED]   = flushed;
    w[`DN_WPSN_ERROR]     = 8'(error);
    w[WPSN_RETRY_CNT+:3]  = 3'(retry);
    w[WPSN_RNR_RETRY+:3]  = 3'(rnr);
    w[WPSN_TIMEOUT+:5]    = 5'(timeout_code);
    @(posedge clk);
    wpsn_valid <= 1'b1;
    wpsn_data  <= w;
    do @(posedge clk); while (!wpsn_ready);
    wpsn_valid <= 1'b0;
    e = '{
        wslot: wslot,
        index: index,
        first: first,
        last: first + 24'(packets - 1),
        op: op,
        signaled: signaled,
        flushed: flushed
    };
    posted[cslot].push_back(e);
  endtask

  task automatic respond(int cslot, logic [7:0] opcode, logic [23:0] psn, logic [7:0] syndrome);
    logic [`DN_RXPKT_W-1:0] r = '0;
    r[`DN_RXPKT_PID]    = 8'(cycle);
    r[`DN_RXPKT_CSLOT]  = 11'(cslot);
    r[`DN_RXPKT_QPN]    = 14'(qpn_of[cslot]);
    r[`DN_RXPKT_OPCODE] = opcode;
    r[`DN_RXPKT_PSN]    = psn;
    r[`DN_RXPKT_AETH]   = {syndrome, 24'd0};
    @(posedge clk);
    rxrsp_valid <= 1'b1;
    rxrsp_data  <= r;
    do @(posedge clk); while (!rxrsp_ready);
    rxrsp_valid <= 1'b0;
  endtask

  task automatic ack(int cslot, logic [23:0] psn);
    respond(cslot, `DN_OP_ACK, psn, {`DN_AETH_ACK, `DN_AETH_CREDIT_NONE});
  endtask

  task automatic nak(int cslot, logic [23:0] psn, logic [4:0] code);
    respond(cslot, `DN_OP_ACK, psn, {`DN_AETH_NAK, code});
  endtask

  task automatic rnr_nak(int cslot, logic [23:0] psn, logic [4:0] code);
    respond(cslot, `DN_OP_ACK, psn, {`DN_AETH_RNR, code});
  endtask

  task automatic settle(int cycles = 80);
    repeat (cycles) @(posedge clk);
  endtask

  // ==========================================================================
  // Checks against the expected completions and commands
  // ==========================================================================
  // Retirements expected from the model: the first count WQEs of the QP
  // retire in post order, each with one RETIRE and, when signaled or
  // unsuccessful, one completion.
  task automatic expect_retired(int cslot, int count, int status = 0);
    for (int i = 0; i < count; i++) begin
      wqe_t e;
      int   found = -1;
      if (posted[cslot].size() == 0) begin
        fail($sformatf("slot %0d: model has no WQE left", cslot));
        return;
      end
      e = posted[cslot].pop_front();
      foreach (rcmds[j]) begin
        if (rcmds[j].kind == `DN_RCMDK_RETIRE && rcmds[j].cslot == cslot) begin
          found = j;
          break;
        end
      end
      if (found < 0 || rcmds[found].wslot != e.wslot) begin
        fail($sformatf("slot %0d: RETIRE of WQE slot %0d missing or out of order", cslot, e.wslot));
      end else begin
        rcmds.delete(found);
      end
      if (e.signaled || status != 0 || e.flushed) begin
        int want = e.flushed ? 4 : status;
        found = -1;
        foreach (scpls[j]) begin
          if (scpls[j].qpn == qpn_of[cslot]) begin
            found = j;
            break;
          end
        end
        if (found < 0) begin
          fail($sformatf("slot %0d: no completion for index %0d", cslot, e.index));
        end else begin
          if (scpls[found].index != e.index || scpls[found].status != want) begin
            fail($sformatf(
                 "slot %0d: completion index %0d status %0d, model %0d status %0d",
                 cslot,
                 scpls[found].index,
                 scpls[found].status,
                 e.index,
                 want
                 ));
          end
          scpls.delete(found);
        end
      end
    end
  endtask

  task automatic expect_error(int cslot, int status);
    wqe_t e;
    int   found = -1;
    e = posted[cslot].pop_front();
    foreach (rcmds[j]) begin
      if (rcmds[j].kind == `DN_RCMDK_RETIRE && rcmds[j].cslot == cslot) begin
        found = j;
        break;
      end
    end
    if (found < 0 || rcmds[found].wslot != e.wslot) fail("error completion without RETIRE");
    else rcmds.delete(found);
    if (relerrs.size() == 0) begin
      fail($sformatf("slot %0d: no error completion", cslot));
    end else begin
      cpl_t c = relerrs.pop_front();
      if (c.index != e.index || c.status != status) begin
        fail($sformatf(
             "slot %0d: error completion index %0d status %0d, model %0d status %0d",
             cslot,
             c.index,
             c.status,
             e.index,
             status
             ));
      end
    end
  endtask

  task automatic expect_rcmd(int cslot, int kind, logic [23:0] psn);
    int found = -1;
    foreach (rcmds[j]) begin
      if (rcmds[j].cslot == cslot && rcmds[j].kind != `DN_RCMDK_RETIRE &&
          rcmds[j].kind != `DN_RCMDK_CREDIT) begin
        found = j;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("slot %0d: command %0d psn %h missing", cslot, kind, psn));
    end else begin
      if (rcmds[found].kind != kind ||
          (kind != `DN_RCMDK_PAUSE && kind != `DN_RCMDK_RESUME && rcmds[found].psn != psn)) begin
        fail($sformatf(
             "slot %0d: command %0d psn %h, model %0d psn %h",
             cslot,
             rcmds[found].kind,
             rcmds[found].psn,
             kind,
             psn
             ));
      end
      rcmds.delete(found);
    end
  endtask

  task automatic expect_quiet(int cslot);
    foreach (rcmds[j]) begin
      if (rcmds[j].cslot == cslot) begin
        fail($sformatf("slot %0d: unexpected command %0d psn %h", cslot, rcmds[j].kind, rcmds[j].psn
             ));
      end
    end
    foreach (scpls[j]) begin
      if (scpls[j].qpn == qpn_of[cslot]) begin
        fail($sformatf("slot %0d: unexpected completion index %0d", cslot, scpls[j].index));
      end
    end
    if (relerrs.size() != 0) fail("unexpected error completion");
    rcmds = rcmds.find(x) with (x.cslot != cslot);
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  localparam int OP_SEND = 0;
  localparam int OP_WRITE = 2;

  // coalesced ACKs retire in post order, a partial ACK retires nothing early
  task automatic case_coalesced();
    int s = 1;
    fill(s, 101, 24'd1000);
    post(s, 10, 0, 24'd1000, 1, OP_SEND, 1, 3, 3, 0);
    post(s, 11, 1, 24'd1001, 4, OP_WRITE, 0, 3, 3, 0);
    post(s, 12, 2, 24'd1005, 2, OP_SEND, 1, 3, 3, 0);
    post(s, 13, 3, 24'd1007, 1, OP_WRITE, 1, 3, 3, 0);
    post(s, 14, 4, 24'd1008, 3, OP_SEND, 0, 3, 3, 0);
    post(s, 15, 5, 24'd1011, 1, OP_SEND, 1, 3, 3, 0);
    ack(s, 24'd1003);
    settle();
    expect_retired(s, covered_by(s, 24'd1003));
    expect_quiet(s);
    ack(s, 24'd1010);
    settle();
    expect_retired(s, covered_by(s, 24'd1010));
    expect_quiet(s);
    ack(s, 24'd999);
    ack(s, 24'd1011);
    settle();
    expect_retired(s, covered_by(s, 24'd1011));
    expect_quiet(s);
    if (posted[s].size() != 0) fail("coalesced: WQEs left");
  endtask

  // the timer rewinds to 100, then the original ACK for 163 arrives
  task automatic case_late_ack();
    int s = 2;
    fill(s, 102, 24'd100);
    post(s, 7, 40, 24'd100, 64, OP_WRITE, 1, 3, 3, 3);
    repeat (11 * TICK_CYCLES) @(posedge clk);
    expect_rcmd(s, `DN_RCMDK_REWIND, 24'd100);
    ack(s, 24'd163);
    settle();
    expect_rcmd(s, `DN_RCMDK_ACK_ADVANCE, 24'd164);
    expect_retired(s, 1);
    // a later timer run finds nothing outstanding
    repeat (12 * TICK_CYCLES) @(posedge clk);
    expect_quiet(s);
  endtask

  // a sequence NAK rewinds once, a repeated NAK and one halfway through the
  // resent message are ignored until una passes the recovery point
  task automatic case_sequence_nak();
    int s = 3;
    int rewinds_then = retransmits;
    fill(s, 103, 24'd200);
    post(s, 20, 0, 24'd200, 10, OP_WRITE, 1, 3, 3, 0);
    post(s, 21, 1, 24'd210, 10, OP_WRITE, 1, 3, 3, 0);
    nak(s, 24'd203, `DN_NAK_PSN_SEQ);
    settle();
    expect_rcmd(s, `DN_RCMDK_REWIND, 24'd203);
    nak(s, 24'd203, `DN_NAK_PSN_SEQ);
    nak(s, 24'd207, `DN_NAK_PSN_SEQ);
    settle();
    expect_rcmd(s, `DN_RCMDK_ACK_ADVANCE, 24'd207);
    expect_quiet(s);
    if (retransmits - rewinds_then != 1)
      fail($sformatf("%0d rewinds for one loss", retransmits - rewinds_then));
    ack(s, 24'd219);
    settle();
    expect_rcmd(s, `DN_RCMDK_ACK_ADVANCE, 24'd220);
    expect_retired(s, 2);
    expect_quiet(s);
  endtask

  // rewind across the PSN wrap
  task automatic case_wrap();
    int s = 4;
    fill(s, 104, 24'hfffff0);
    post(s, 30, 7, 24'hfffff0, 32, OP_WRITE, 1, 3, 3, 0);
    post(s, 31, 8, 24'h000010, 1, OP_SEND, 1, 3, 3, 0);
    nak(s, 24'hfffffa, `DN_NAK_PSN_SEQ);
    settle();
    expect_rcmd(s, `DN_RCMDK_REWIND, 24'hfffffa);
    nak(s, 24'h000002, `DN_NAK_PSN_SEQ);
    settle();
    expect_rcmd(s, `DN_RCMDK_ACK_ADVANCE, 24'h000002);
    ack(s, 24'h000010);
    settle();
    expect_rcmd(s, `DN_RCMDK_ACK_ADVANCE, 24'h000011);
    expect_retired(s, 2);
    expect_quiet(s);
  endtask

  // RNR: pause, wait 2^code ticks, rewind and resume; exhaustion to ERROR
  task automatic case_rnr();
    int s = 5;
    fill(s, 105, 24'd400);
    post(s, 40, 0, 24'd400, 1, OP_SEND, 1, 3, 1, 0);
    post(s, 41, 1, 24'd401, 1, OP_SEND, 1, 3, 1, 0);
    rnr_nak(s, 24'd400, 5'd2);
    settle(20);
    expect_rcmd(s, `DN_RCMDK_PAUSE, 24'd400);
    expect_quiet(s);
    repeat (8 * TICK_CYCLES) @(posedge clk);
    expect_rcmd(s, `DN_RCMDK_REWIND, 24'd400);
    expect_rcmd(s, `DN_RCMDK_RESUME, 24'd400);
    rnr_nak(s, 24'd400, 5'd1);
    settle();
    expect_error(s, `DN_CQS_RNR_RETRY_EXC_ERR);
    expect_quiet(s);
    // the completion engine answers with the QP error, the rest is flushed
    qperr_valid <= 1'b1;
    qperr_data  <= {11'(s), 14'(105)};
    @(posedge clk);
    qperr_valid <= 1'b0;
    settle();
    expect_retired(s, 1, 4);
    expect_quiet(s);
  endtask

  // transport retries exhausted by a NAK and a timeout
  task automatic case_retry_exhausted();
    int s = 6;
    fill(s, 106, 24'd500);
    post(s, 50, 3, 24'd500, 2, OP_WRITE, 0, 1, 0, 1);
    nak(s, 24'd500, `DN_NAK_PSN_SEQ);
    settle(20);
    expect_rcmd(s, `DN_RCMDK_REWIND, 24'd500);
    repeat (12 * TICK_CYCLES) @(posedge clk);
    expect_error(s, `DN_CQS_RETRY_EXC_ERR);
    expect_quiet(s);
  endtask

  // NAK remote access error, then flushed WQEs complete in post order
  task automatic case_remote_error_and_flush();
    int s = 7;
    fill(s, 107, 24'd600);
    post(s, 60, 0, 24'd600, 1, OP_WRITE, 0, 3, 3, 0);
    post(s, 61, 1, 24'd601, 1, OP_WRITE, 0, 3, 3, 0);
    nak(s, 24'd600, `DN_NAK_REM_ACCESS);
    settle();
    expect_error(s, `DN_CQS_REM_ACCESS_ERR);
    expect_quiet(s);
    qperr_valid <= 1'b1;
    qperr_data  <= {11'(s), 14'(107)};
    @(posedge clk);
    qperr_valid <= 1'b0;
    settle();
    expect_retired(s, 1, 4);
    post(s, 62, 2, 24'd602, 1, OP_SEND, 0, 3, 3, 0, 1);
    post(s, 63, 3, 24'd603, 1, OP_SEND, 1, 3, 3, 0, 1);
    settle();
    expect_retired(s, 2);
    expect_quiet(s);
  endtask

  // the dynamic fields come back three cycles after the gather
  task automatic case_gather();
    int s = 1;
    longint asked;
    @(posedge clk);
    dyngather_valid <= 1'b1;
    dyngather_data  <= 11'(s);
    @(posedge clk);
    dyngather_valid <= 1'b0;
    asked = cycle - 1;
    repeat (2) @(posedge clk);
    @(negedge clk);
    if (gather_data[`DN_DYN_UNA_PSN] != 24'd1012 || gather_data[`DN_DYN_SQ_RETIRE] != 16'd6) begin
      fail($sformatf(
           "gather una %h retire %0d", gather_data[`DN_DYN_UNA_PSN], gather_data[`DN_DYN_SQ_RETIRE]
           ));
    end
    @(negedge clk);
    if (gather_data != '0) fail("gather data not zero outside its cycle");
  endtask

  // ==========================================================================
  // Random: coalesced ACKs on several QPs against the model
  // ==========================================================================
  dn_rand draw = new(1);

  task automatic case_random(int rounds);
    int          base_slot = 20;
    int          slots = 4;
    logic [23:0] next_psn       [4];
    int          next_index     [4];
    int          wslot = 100;
    for (int q = 0; q < slots; q++) begin
      next_psn[q]   = 24'hffff00 + 24'(q * 40);
      next_index[q] = 0;
      fill(base_slot + q, 200 + q, next_psn[q]);
    end
    for (int r = 0; r < rounds; r++) begin
      int q = draw.below(slots);
      int s = base_slot + q;
      int n = draw.range(1, 6);
      int covered = 0;
      logic [23:0] upto;
      for (int i = 0; i < n; i++) begin
        int packets = draw.range(1, 5);
        post(s, wslot, next_index[q], next_psn[q], packets, draw.percent(50) ? OP_SEND : OP_WRITE,
             draw.percent(60), 3, 3, 0);
        wslot = (wslot + 1) % 400 + 100;
        next_index[q]++;
        next_psn[q] += 24'(packets);
      end
      // ACK a random point, then everything
      upto = posted[s][draw.below(posted[s].size())].last;
      ack(s, upto);
      covered = covered_by(s, upto);
      settle(30 + 4 * n);
      expect_retired(s, covered);
      ack(s, next_psn[q] - 24'd1);
      settle(30 + 4 * n);
      expect_retired(s, posted[s].size());
      expect_quiet(s);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    draw.reseed(longint'(seed));
    out_rand.reseed(longint'(seed) * 5 + 1);
    rxrsp_valid = 1'b0;
    rxrsp_data = '0;
    wpsn_valid = 1'b0;
    wpsn_data = '0;
    dynfill_valid = 1'b0;
    dynfill_data = '0;
    dyngather_valid = 1'b0;
    dyngather_data = '0;
    qperr_valid = 1'b0;
    qperr_data = '0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    if (!init_done) fail("init_done low after reset");

    case_coalesced();
    case_gather();
    case_late_ack();
    case_sequence_nak();
    case_wrap();
    case_rnr();
    case_retry_exhausted();
    case_remote_error_and_flush();
    ready_chance = 40;
    case_random(40);

    $display("retransmits %0d timeouts %0d rx released %0d", retransmits, timeouts, rxdones);
    if (timeouts == 0) fail("no timeout seen");
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #(TIMEOUT * 3.125);
    $error("timeout");
    $finish;
  end

endmodule
