// ----------------------------------------------------------------------------
// tb.sv
// Requester reliability unit test: retirement, rewinds, placement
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
  logic                     sent_valid;
  logic [   `DN_SENT_W-1:0] sent_data;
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
  logic                     rdfail_valid;
  logic [  `DN_WSLOT_W-1:0] rdfail_wslot;
  logic [`DN_NUM_CLASS-1:0] wqe_short = '0;
  logic [   `DN_CSLOTS-1:0] sched_sending = '0;

  wire                      rxrd_valid;
  logic                     rxrd_ready;
  wire  [   `DN_RXRD_W-1:0] rxrd_data;
  logic                     rxrd_rsp_valid;
  logic [   `DN_DATA_W-1:0] rxrd_rsp_data;
  wire                      lwrd_valid;
  logic                     lwrd_ready;
  wire  [ `DN_WRDREQ_W-1:0] lwrd_data;
  logic                     lwrd_rsp_valid;
  logic [    `DN_WQE_W-1:0] lwrd_rsp_data;
  wire                      lkey_valid;
  logic                     lkey_ready;
  wire  [   `DN_KREQ_W-1:0] lkey_data;
  logic                     lkey_rsp_valid;
  logic [   `DN_KRSP_W-1:0] lkey_rsp_data;
  wire                      relwr_valid;
  logic                     relwr_ready;
  wire  [ `DN_WRBEAT_W-1:0] relwr_data;
  logic                     relwr_rsp_valid;
  logic [ `DN_WRDONE_W-1:0] relwr_rsp_data;
  logic [  `DN_WRNUM_W-1:0] wr_issued;
  logic [  `DN_WRNUM_W-1:0] wr_done;

  dn_rel dut (
      .clk                 (clk),
      .rst                 (rst),
      .cfg                 (cfg),
      .init_done           (init_done),
      .cnt_event           (cnt_event),
      .wr_issued           (wr_issued),
      .wr_done             (wr_done),
      .s_rxrsp_valid       (rxrsp_valid),
      .s_rxrsp_ready       (rxrsp_ready),
      .s_rxrsp_data        (rxrsp_data),
      .m_rxrd_rel_valid    (rxrd_valid),
      .m_rxrd_rel_ready    (rxrd_ready),
      .m_rxrd_rel_data     (rxrd_data),
      .s_rxrd_rel_rsp_valid(rxrd_rsp_valid),
      .s_rxrd_rel_rsp_data (rxrd_rsp_data),
      .m_rxdone_rel_valid  (rxdone_valid),
      .m_rxdone_rel_data   (rxdone_data),
      .s_wpsn_valid        (wpsn_valid),
      .s_wpsn_ready        (wpsn_ready),
      .s_wpsn_data         (wpsn_data),
      .m_rcmd_valid        (rcmd_valid),
      .m_rcmd_ready        (rcmd_ready),
      .m_rcmd_data         (rcmd_data),
      .s_sent_valid        (sent_valid),
      .s_sent_data         (sent_data),
      .wqe_short           (wqe_short),
      .sched_sending       (sched_sending),
      .m_lwrd_valid        (lwrd_valid),
      .m_lwrd_ready        (lwrd_ready),
      .m_lwrd_data         (lwrd_data),
      .s_lwrd_rsp_valid    (lwrd_rsp_valid),
      .s_lwrd_rsp_data     (lwrd_rsp_data),
      .m_lkey_valid        (lkey_valid),
      .m_lkey_ready        (lkey_ready),
      .m_lkey_data         (lkey_data),
      .s_lkey_rsp_valid    (lkey_rsp_valid),
      .s_lkey_rsp_data     (lkey_rsp_data),
      .m_relwr_valid       (relwr_valid),
      .m_relwr_ready       (relwr_ready),
      .m_relwr_data        (relwr_data),
      .s_relwr_rsp_valid   (relwr_rsp_valid),
      .s_relwr_rsp_data    (relwr_rsp_data),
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
      .s_qperr_data        (qperr_data),
      .s_rdfail_valid      (rdfail_valid),
      .s_rdfail_data       (rdfail_wslot)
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
    bit          drop;
    bit          rgen;
  } rcmd_t;

  typedef struct {
    int qpn;
    int index;
    int status;
    int opcode;
    int cqn;
    int byte_len;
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
                        wslot: int'(rcmd_data[`DN_RCMD_WSLOT]),
                        drop: rcmd_data[`DN_RCMD_DROP], rgen: rcmd_data[`DN_RCMD_RGEN]});
      end
      if (scpl_valid && scpl_ready) begin
        scpls.push_back(
            '{qpn: int'(scpl_data[`DN_CPL_QPN]), index: int'(scpl_data[`DN_CPL_INDEX]),
            status: int'(scpl_data[`DN_CPL_STATUS]), opcode: int'(scpl_data[`DN_CPL_OPCODE]),
            cqn: int'(scpl_data[`DN_CPL_CQN]), byte_len: int'(scpl_data[`DN_CPL_BYTE_LEN])});
      end
      if (relerr_valid && relerr_ready) begin
        relerrs.push_back(
            '{qpn: int'(relerr_data[`DN_CPL_QPN]), index: int'(relerr_data[`DN_CPL_INDEX]),
            status: int'(relerr_data[`DN_CPL_STATUS]), opcode: int'(relerr_data[`DN_CPL_OPCODE]),
            cqn: int'(relerr_data[`DN_CPL_CQN]), byte_len: int'(relerr_data[`DN_CPL_BYTE_LEN])});
      end
      // the completion engine takes the two queues in any order
      if (scpl_valid && relerr_valid) fail("error completion offered beside a send completion");
      if (cnt_event[`DN_CNT_RETRANSMIT]) retransmits++;
      if (cnt_event[`DN_CNT_TIMEOUT]) timeouts++;
      if (rxdone_valid) rxdones++;
      rcmd_ready   <= out_rand.percent(ready_chance);
      scpl_ready   <= out_rand.percent(ready_chance);
      relerr_ready <= out_rand.percent(ready_chance);
    end
  end

  // ==========================================================================
  // Placement environment: WQE bodies, keys, RX buffer, host writes
  // ==========================================================================
  // The models answer from the specification's formats only: a WQE body by
  // slot, an lkey by its region and 4 KB page map, an RX row by packet, and
  // host writes numbered when their first beat is taken.
  typedef struct {
    longint base;
    longint length;
    bit     write_ok;
    longint page_pa[int];
  } region_t;

  typedef struct {
    int     user;
    longint due;
    bit     error;
  } wresp_t;

  typedef struct {
    logic [`DN_KREQ_W-1:0] request;
    longint                due;
  } kreq_t;

  typedef struct {
    int     slot;
    longint due;
  } lreq_t;

  typedef struct {
    int     pid;
    int     row;
    longint due;
  } rreq_t;

  logic    [`DN_WQE_W-1:0] wqe_body          [int];
  region_t                 regions           [int];
  byte                     rx_packets        [int]     [$];
  byte                     host              [longint];
  byte                     expect_host       [longint];
  longint                  error_low = -1;
  longint                  error_high = -1;
  int                      place_users       [int];
  int                      pid_live          [int];
  wresp_t                  wresps            [$];
  kreq_t                   kreqs             [$];
  lreq_t                   lreqs             [$];
  rreq_t                   rreqs             [$];
  bit                      write_hold = 0;
  int                      retry_chance = 10;
  // cycle each packet was taken, and the longest wait for its release
  longint                  pid_taken         [int];
  longint                  release_wait_max = 0;
  longint                  release_wait_min = 0;
  // checks of this lkey are answered no earlier than cold_until
  longint                  cold_key = -1;
  longint                  cold_until = 0;
  int                      burst_left = 0;
  longint                  burst_address;
  int                      burst_beat;
  int                      burst_user;
  int                      key_answers = 0;
  int                      key_retries = 0;
  // With prompt models every port is ready and an lkey is answered as a key
  // cache hit, 7 cycles after its request is taken (microarchitecture,
  // section 9.1).
  bit                      prompt_models = 1'b0;
  localparam int           KEY_HIT_CYCLES = 7;
  // cycles of the first lkey check taken and answered and of the first and
  // last host write beats, while one response is placed at a time
  longint                  key_taken_at = 0;
  longint                  key_answered_at = 0;
  longint                  first_beat_at = 0;
  longint                  last_beat_at = 0;
  dn_rand                  env_rand = new(7);

  function automatic int scqn_of(int cslot);
    return (cslot * 7 + 3) % 1024;
  endfunction

  // physical address of a virtual one, or -1 outside the region's pages
  function automatic longint translate(int key, longint va);
    longint page;
    if (!regions.exists(key)) return -1;
    page = (va >> 12) - (regions[key].base >> 12);
    if (!regions[key].page_pa.exists(int'(page))) return -1;
    return regions[key].page_pa[int'(page)] + (va & 64'hfff);
  endfunction

  function automatic logic [`DN_KRSP_W-1:0] key_answer(logic [`DN_KREQ_W-1:0] request, bit retry);
    logic [`DN_KRSP_W-1:0] answer = '0;
    int key = int'(request[`DN_KREQ_KEY]);
    longint va = longint'(request[`DN_KREQ_VA]);
    longint length = longint'(request[`DN_KREQ_LEN]);
    answer[`DN_KRSP_TAG] = request[`DN_KREQ_TAG];
    if (request[`DN_KREQ_REMOTE] || request[`DN_KREQ_ACCESS] != 4'd1 ||
        request[`DN_KREQ_PD] != '0) begin
      errors++;
      $error("lkey request fields");
    end
    if (retry) begin
      answer[`DN_KRSP_STATUS] = `DN_KS_RETRY;
    end else if (!regions.exists(key)) begin
      answer[`DN_KRSP_STATUS] = `DN_KS_BAD_KEY;
    end else if (!regions[key].write_ok) begin
      answer[`DN_KRSP_STATUS] = `DN_KS_BAD_ACCESS;
    end else if (va < regions[key].base || va + length > regions[key].base + regions[key].length)
    begin
      answer[`DN_KRSP_STATUS] = `DN_KS_BOUNDS;
    end else begin
      answer[`DN_KRSP_STATUS]    = `DN_KS_OK;
      answer[`DN_KRSP_PA]        = 64'(translate(key, va));
      answer[`DN_KRSP_PAGE_LEFT] = 22'(4096 - (va & 64'hfff));
    end
    return answer;
  endfunction

  function automatic int writes_pending(int user);
    int count = 0;
    foreach (wresps[i]) if (wresps[i].user == user) count++;
    return count;
  endfunction

  task automatic env_reset();
    wresps.delete();
    kreqs.delete();
    lreqs.delete();
    rreqs.delete();
    burst_left = 0;
    pid_live.delete();
    pid_taken.delete();
    place_users.delete();
  endtask

  always @(posedge clk) begin
    if (rst) begin
      lwrd_ready      <= 1'b0;
      lwrd_rsp_valid  <= 1'b0;
      lkey_ready      <= 1'b0;
      lkey_rsp_valid  <= 1'b0;
      rxrd_ready      <= 1'b0;
      rxrd_rsp_valid  <= 1'b0;
      relwr_ready     <= 1'b0;
      relwr_rsp_valid <= 1'b0;
      wr_issued       <= '0;
      wr_done         <= '0;
    end else begin
      lwrd_rsp_valid  <= 1'b0;
      lkey_rsp_valid  <= 1'b0;
      rxrd_rsp_valid  <= 1'b0;
      relwr_rsp_valid <= 1'b0;

      // WQE bodies in order
      if (lwrd_valid && lwrd_ready) begin
        lreqs.push_back('{slot: int'(lwrd_data), due: cycle + 2});
      end
      if (lreqs.size() != 0 && lreqs[0].due <= cycle) begin
        if (!wqe_body.exists(lreqs[0].slot)) fail("WQE body read of an unknown slot");
        lwrd_rsp_valid <= 1'b1;
        lwrd_rsp_data  <= wqe_body[lreqs[0].slot];
        void'(lreqs.pop_front());
      end

      // lkey answers out of order, some retried
      if (lkey_valid && lkey_ready) begin
        longint due;
        due = cycle + (prompt_models ? KEY_HIT_CYCLES - 1 : env_rand.range(3, 14));
        if (longint'(lkey_data[`DN_KREQ_KEY]) == cold_key && due < cold_until) due = cold_until;
        kreqs.push_back('{request: lkey_data, due: due});
        if (key_taken_at == 0) key_taken_at = cycle;
      end
      begin
        int pick;
        bit retry;
        pick = -1;
        foreach (kreqs[i]) begin
          if (kreqs[i].due <= cycle && (pick < 0 || env_rand.percent(40))) pick = i;
        end
        if (pick >= 0) begin
          retry = env_rand.percent(retry_chance);
          lkey_rsp_valid <= 1'b1;
          lkey_rsp_data  <= key_answer(kreqs[pick].request, retry);
          if (key_answered_at == 0) key_answered_at = cycle + 1;
          if (retry) key_retries++;
          key_answers++;
          kreqs.delete(pick);
        end
      end

      // RX rows in order
      if (rxrd_valid && rxrd_ready) begin
        rreqs.push_back('{pid: int'(rxrd_data[`DN_RXRD_PID]), row: int'(rxrd_data[`DN_RXRD_ROW]),
                        due: cycle + 3});
      end
      if (rreqs.size() != 0 && rreqs[0].due <= cycle) begin
        logic [`DN_DATA_W-1:0] row;
        row = '0;
        if (!pid_live.exists(rreqs[0].pid))
          fail($sformatf("row read of packet %0d not held", rreqs[0].pid));
        else
          for (int b = 0; b < 128; b++) begin
            int at;
            at = rreqs[0].row * 128 + b;
            if (at < rx_packets[rreqs[0].pid].size()) row[b*8+:8] = rx_packets[rreqs[0].pid][at];
          end
        rxrd_rsp_valid <= 1'b1;
        rxrd_rsp_data  <= row;
        void'(rreqs.pop_front());
      end

      // host writes: bursts of one to four beats inside 512 bytes
      if (relwr_valid && relwr_ready) begin
        longint base;
        int beats;
        if (first_beat_at == 0) first_beat_at = cycle;
        last_beat_at = cycle;
        if (burst_left == 0) begin
          beats         = int'(relwr_data[`DN_WRBEAT_BEATS]);
          burst_address = longint'(relwr_data[`DN_WRBEAT_ADDR]);
          burst_user    = int'(relwr_data[`DN_WRBEAT_USER]);
          burst_beat    = 0;
          burst_left    = beats;
          if (beats < 1 || beats > 4 || burst_address[6:0] != 0 ||
              int'(burst_address[8:7]) + beats > 4) begin
            fail($sformatf("write burst at %h of %0d beats", burst_address, beats));
          end
          wr_issued <= wr_issued + 1'b1;
          wresps.push_back('{user: burst_user, due: cycle + env_rand.range(4, 40),
                           error: burst_address >= error_low && burst_address < error_high});
        end
        if (relwr_data[`DN_WRBEAT_LAST] != (burst_left == 1)) fail("write beat LAST misplaced");
        base = burst_address + 128 * burst_beat;
        for (int lane = 0; lane < 128; lane++) begin
          if (relwr_data[`DN_WRBEAT_STRB][lane]) begin
            if (!expect_host.exists(base + lane)) begin
              fail($sformatf("write to %h outside every expected placement", base + lane));
            end
            host[base+lane] = relwr_data[`DN_WRBEAT_DATA][lane*8+:8];
          end
        end
        burst_left--;
        burst_beat++;
      end
      if (!write_hold && wresps.size() != 0 && wresps[0].due <= cycle) begin
        relwr_rsp_valid <= 1'b1;
        relwr_rsp_data  <= {wresps[0].error, 20'(wresps[0].user)};
        wr_done         <= wr_done + 1'b1;
        void'(wresps.pop_front());
      end

      // packet release, and its wait from the event stage
      if (rxrsp_valid && rxrsp_ready) pid_taken[int'(rxrsp_data[`DN_RXPKT_PID])] = cycle;
      if (rxdone_valid) begin
        if (pid_live.exists(int'(rxdone_data))) pid_live.delete(int'(rxdone_data));
        if (pid_taken.exists(int'(rxdone_data))) begin
          longint wait_cycles;
          wait_cycles = cycle - pid_taken[int'(rxdone_data)];
          if (wait_cycles > release_wait_max) release_wait_max = wait_cycles;
          if (wait_cycles < release_wait_min) release_wait_min = wait_cycles;
          pid_taken.delete(int'(rxdone_data));
        end
      end

      lwrd_ready  <= prompt_models | env_rand.percent(80);
      lkey_ready  <= prompt_models | env_rand.percent(80);
      rxrd_ready  <= prompt_models | env_rand.percent(80);
      relwr_ready <= prompt_models | env_rand.percent(75);
    end
  end

  // A READ or atomic completes only once its placement writes are back.
  always @(posedge clk) begin
    if (!rst) begin
      if (rcmd_valid && rcmd_ready && (rcmd_data[`DN_RCMD_KIND] == `DN_RCMDK_RETIRE ||
          rcmd_data[`DN_RCMD_KIND] == `DN_RCMDK_CREDIT)) begin
        int user;
        user = int'({rcmd_data[`DN_RCMD_CSLOT], rcmd_data[`DN_RCMD_WSLOT]});
        if (place_users.exists(user) && writes_pending(user) != 0) begin
          fail($sformatf(
               "WQE slot %0d retired with %0d placement writes pending",
               rcmd_data[`DN_RCMD_WSLOT],
               writes_pending(
                   user
               )
               ));
        end
      end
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

  wqe_t posted[int][$];

  localparam int OP_READ_CODE = 4;
  localparam int OP_CMP_SWAP_CODE = 5;
  localparam int OP_FETCH_ADD_CODE = 6;
  int qpn_of[int];
  // release generation that the scheduler stages ranges with
  bit post_rgen = 1'b0;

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
                      int error = 0, int msg_len = 0);
    logic [`DN_WPSN_W-1:0] w = '0;
    wqe_t e;
    w[`DN_WPSN_QPN]       = 14'(qpn_of[cslot]);
    w[`DN_WPSN_CSLOT]     = 11'(cslot);
    w[`DN_WPSN_WSLOT]     = 9'(wslot);
    w[`DN_WPSN_INDEX]     = 16'(index);
    w[`DN_WPSN_FIRST_PSN] = first;
    w[`DN_WPSN_LAST_PSN]  = first + 24'(packets - 1);
    w[`DN_WPSN_OP]        = 8'(op);
    w[`DN_WPSN_SIGNALED]  = signaled;
    w[`DN_WPSN_FLUSHED]   = flushed;
    w[`DN_WPSN_ERROR]     = 8'(error);
    w[`DN_WPSN_RETRY_CNT] = 3'(retry);
    w[`DN_WPSN_RNR_RETRY] = 3'(rnr);
    w[`DN_WPSN_TIMEOUT]   = 5'(timeout_code);
    w[`DN_WPSN_SCQN]      = 10'(scqn_of(cslot));
    w[`DN_WPSN_PMTU]      = `DN_PMTU_1024;
    w[`DN_WPSN_MSG_LEN]   = 32'(msg_len);
    w[`DN_WPSN_RGEN]      = post_rgen;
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
    r[`DN_RXPKT_PID]    = 8'(cycle % 128);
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
  // a READ or atomic also returns its credit, after its RETIRE
  task automatic expect_credit(int cslot, wqe_t e);
    int found = -1;
    if (e.op != OP_READ_CODE && e.op != OP_CMP_SWAP_CODE && e.op != OP_FETCH_ADD_CODE) return;
    foreach (rcmds[j]) begin
      if (rcmds[j].kind == `DN_RCMDK_CREDIT && rcmds[j].cslot == cslot) begin
        found = j;
        break;
      end
    end
    if (found < 0 || rcmds[found].wslot != e.wslot) begin
      fail($sformatf("slot %0d: CREDIT of WQE slot %0d missing or out of order", cslot, e.wslot));
    end else begin
      rcmds.delete(found);
    end
  endtask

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
      expect_credit(cslot, e);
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
    expect_credit(cslot, e);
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
    // flushed WQEs carry the send PSN and use none
    post(s, 62, 2, 24'd602, 1, OP_SEND, 0, 3, 3, 0, 1);
    post(s, 63, 3, 24'd602, 1, OP_SEND, 1, 3, 3, 0, 1);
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
  // READ and atomic placement: stimulus and model
  // ==========================================================================
  typedef struct {
    longint va;
    int     length;
    int     key;
  } sge_t;

  int next_pid = 128;
  localparam int OP_READ = 4;
  localparam int OP_FETCH_ADD = 6;
  localparam int PMTU_BYTES = 1024;

  // scattered physical pages, each 4 KB page of the region on its own
  task automatic map_region(int key, longint base, longint length, bit write_ok, longint seed);
    region_t region;
    region.base     = base;
    region.length   = length;
    region.write_ok = write_ok;
    for (int page = 0; page <= int'(((base & 64'hfff) + length) >> 12); page++) begin
      region.page_pa[page] = (64'h4000 + seed * 64'h101 + longint'(page) * 64'h35) << 12;
    end
    regions[key] = region;
  endtask

  task automatic post_sges(int cslot, int wslot, int index, logic [23:0] first, int op,
                           sge_t sges[$], int retry = 3, int timeout_code = 0,
                           int pmtu = PMTU_BYTES);
    logic [`DN_WQE_W-1:0] body = '0;
    int total = 0;
    int packets;
    body[`DN_WQE_OP] = 8'(op);
    body[`DN_WQE_NUM_SGE] = 8'(sges.size());
    foreach (sges[i]) begin
      body[`DN_WQE_SGE_BASE+`DN_WQE_SGE_W*i+:64] = 64'(sges[i].va);
      body[`DN_WQE_SGE_BASE+`DN_WQE_SGE_W*i+64+:32] = 32'(sges[i].length);
      body[`DN_WQE_SGE_BASE+`DN_WQE_SGE_W*i+96+:32] = 32'(sges[i].key);
      total += sges[i].length;
    end
    wqe_body[wslot] = body;
    packets = (op == OP_READ && total > 0) ? (total + pmtu - 1) / pmtu : 1;
    place_users[int'({11'(cslot), 9'(wslot)})] = 1;
    post(cslot, wslot, index, first, packets, op, 1, retry, 3, timeout_code, 0, 0, total);
  endtask

  // expected host bytes of message bytes placed through the SGEs
  function automatic void expect_bytes(sge_t sges[$], int offset, byte data[$]);
    foreach (data[k]) begin
      int at = offset + k;
      foreach (sges[i]) begin
        if (at < sges[i].length) begin
          longint pa = translate(sges[i].key, sges[i].va + at);
          if (regions.exists(sges[i].key) && regions[sges[i].key].write_ok && pa >= 0) begin
            expect_host[pa] = data[k];
          end
          break;
        end
        at -= sges[i].length;
      end
    end
  endfunction

  task automatic read_response(int cslot, logic [7:0] opcode, logic [23:0] psn, byte data[$],
                               int header = 58, logic [63:0] value = '0);
    logic [`DN_RXPKT_W-1:0] r;
    r = read_packet(cslot, opcode, psn, data, header, value);
    @(posedge clk);
    rxrsp_valid <= 1'b1;
    rxrsp_data  <= r;
    do @(posedge clk); while (!rxrsp_ready);
    rxrsp_valid <= 1'b0;
  endtask

  // a response packet held in the RX model under a fresh packet id
  function automatic logic [`DN_RXPKT_W-1:0] read_packet(int cslot, logic [7:0] opcode,
                                                         logic [23:0] psn, byte data[$],
                                                         int header = 58,
                                                         logic [63:0] value = '0);
    logic [`DN_RXPKT_W-1:0] r = '0;
    int pid = next_pid;
    next_pid = (next_pid == 255) ? 128 : next_pid + 1;
    rx_packets[pid] = {};
    for (int b = 0; b < header; b++) rx_packets[pid].push_back(byte'(env_rand.below(256)));
    foreach (data[b]) rx_packets[pid].push_back(data[b]);
    for (int b = 0; b < 4; b++) rx_packets[pid].push_back(byte'(env_rand.below(256)));
    pid_live[pid]            = 1;
    r[`DN_RXPKT_PID]         = 8'(pid);
    r[`DN_RXPKT_CSLOT]       = 11'(cslot);
    r[`DN_RXPKT_QPN]         = 14'(qpn_of[cslot]);
    r[`DN_RXPKT_OPCODE]      = opcode;
    r[`DN_RXPKT_PSN]         = psn;
    r[`DN_RXPKT_PAYLOAD_OFF] = 12'(header);
    r[`DN_RXPKT_PAYLOAD_LEN] = 13'(data.size());
    r[`DN_RXPKT_ATOMIC_SWAP] = value;
    r[`DN_RXPKT_AETH]        = {`DN_AETH_ACK, `DN_AETH_CREDIT_NONE, 24'd0};
    return r;
  endfunction

  function automatic void random_bytes(ref byte data[$], input int count);
    data = {};
    for (int b = 0; b < count; b++) data.push_back(byte'(env_rand.below(256)));
  endfunction

  task automatic check_memory(string name);
    int wrong = 0;
    foreach (expect_host[a]) begin
      if (!host.exists(a) || host[a] != expect_host[a]) wrong++;
    end
    if (wrong != 0)
      fail($sformatf("%s: %0d of %0d bytes wrong in host memory", name, wrong, expect_host.size()));
    expect_host.delete();
    host.delete();
  endtask

  task automatic check_released(string name);
    if (pid_live.size() != 0)
      fail($sformatf("%s: %0d packets not released", name, pid_live.size()));
  endtask

  function automatic bit retired_slot(int cslot, int wslot);
    foreach (rcmds[j]) begin
      if (rcmds[j].kind == `DN_RCMDK_RETIRE && rcmds[j].cslot == cslot && rcmds[j].wslot == wslot)
        return 1;
    end
    return 0;
  endfunction

  // completion fields beyond index and status
  task automatic check_read_fields(int cslot, int index, int byte_len);
    foreach (scpls[j]) begin
      if (scpls[j].qpn == qpn_of[cslot] && scpls[j].index == index) begin
        if (scpls[j].cqn != scqn_of(cslot) || scpls[j].byte_len != byte_len) begin
          fail($sformatf(
               "slot %0d index %0d: CQN %0d length %0d, model %0d and %0d",
               cslot,
               index,
               scpls[j].cqn,
               scpls[j].byte_len,
               scqn_of(
                   cslot
               ),
               byte_len
               ));
        end
        return;
      end
    end
    fail($sformatf("slot %0d index %0d: no completion to check", cslot, index));
  endtask

  // a READ of three packets over three SGEs, one empty and one across a
  // page end, between two SENDs; it completes only after its writes
  task automatic case_read_place();
    int s = 8;
    sge_t sges[$];
    byte part[$];
    byte message[$];
    fill(s, 108, 24'd800);
    map_region(32'h1100, 64'h7000_0f00, 64'h3000, 1, 1);
    sges = '{
        '{va: 64'h7000_0f40, length: 700, key: 32'h1100},
        '{va: 64'h7000_1300, length: 0, key: 32'h1100},
        '{va: 64'h7000_1385, length: 1500, key: 32'h1100}
    };
    post(s, 80, 0, 24'd800, 1, OP_SEND, 1, 3, 3, 0);
    post_sges(s, 81, 1, 24'd801, OP_READ, sges);
    post(s, 82, 2, 24'd804, 1, OP_SEND, 1, 3, 3, 0);
    random_bytes(message, 2200);
    write_hold = 1;
    part = message[0:1023];
    expect_bytes(sges, 0, part);
    read_response(s, `DN_OP_READ_RESP_FIRST, 24'd801, part, 58);
    part = message[1024:2047];
    expect_bytes(sges, 1024, part);
    read_response(s, `DN_OP_READ_RESP_MIDDLE, 24'd802, part, 30);
    part = message[2048:2199];
    expect_bytes(sges, 2048, part);
    read_response(s, `DN_OP_READ_RESP_LAST, 24'd803, part, 71);
    ack(s, 24'd804);
    settle(400);
    expect_retired(s, 1);
    if (retired_slot(s, 81) || retired_slot(s, 82)) fail("READ retired before its writes");
    foreach (scpls[j]) if (scpls[j].qpn == 108) fail("completion before the READ's writes");
    write_hold = 0;
    settle(300);
    check_read_fields(s, 1, 2200);
    expect_retired(s, 2);
    expect_quiet(s);
    check_memory("read placement");
    check_released("read placement");
  endtask

  // fetch and add: the original value lands across a beat boundary
  task automatic case_atomic();
    int s = 9;
    sge_t sges[$];
    byte value[$];
    byte none[$];
    logic [63:0] original = 64'h1122_3344_5566_7788;
    fill(s, 109, 24'd900);
    map_region(32'h2200, 64'h8000_0000, 64'h1000, 1, 2);
    sges = '{'{va: 64'h8000_007c, length: 8, key: 32'h2200}};
    post_sges(s, 90, 0, 24'd900, OP_FETCH_ADD, sges);
    for (int b = 0; b < 8; b++) value.push_back(byte'(original[b*8+:8]));
    expect_bytes(sges, 0, value);
    write_hold = 1;
    read_response(s, `DN_OP_ATOMIC_ACK, 24'd900, none, 62, original);
    settle(150);
    if (retired_slot(s, 90)) fail("atomic retired before its write");
    write_hold = 0;
    settle(150);
    expect_retired(s, 1);
    expect_quiet(s);
    check_memory("atomic placement");
    check_released("atomic placement");
  endtask

  // an lkey without local write: status 3, the acknowledged SEND behind it
  // is flushed
  task automatic case_lkey_fail();
    int s = 10;
    sge_t sges[$];
    byte data[$];
    fill(s, 110, 24'd1000);
    map_region(32'h3300, 64'h9000_0000, 64'h1000, 0, 3);
    sges = '{'{va: 64'h9000_0010, length: 200, key: 32'h3300}};
    post_sges(s, 100, 0, 24'd1000, OP_READ, sges);
    post(s, 101, 1, 24'd1001, 1, OP_SEND, 0, 3, 3, 0);
    random_bytes(data, 200);
    read_response(s, `DN_OP_READ_RESP_ONLY, 24'd1000, data, 58);
    ack(s, 24'd1001);
    settle(300);
    expect_error(s, `DN_CQS_LOC_PROT_ERR);
    expect_retired(s, 1, `DN_CQS_WR_FLUSH_ERR);
    expect_quiet(s);
    if (host.size() != 0) fail("lkey failure wrote host memory");
    check_released("lkey failure");
  endtask

  // A WRITE whose later packet fails its key check after the first packet
  // left: the failed range in the WQE's own slot completes it once with
  // status 3, and the flushed SEND behind it completes once with status 4.
  task automatic case_failed_later_packet();
    int s = 18;
    fill(s, 118, 24'd1200);
    post(s, 120, 0, 24'd1200, 4, OP_WRITE, 0, 3, 3, 0);
    post(s, 120, 0, 24'd1201, 1, OP_WRITE, 0, 3, 3, 0, 0, `DN_CQS_LOC_PROT_ERR);
    void'(posted[s].pop_back());
    ack(s, 24'd1200);
    settle();
    expect_error(s, `DN_CQS_LOC_PROT_ERR);
    expect_quiet(s);
    qperr_valid <= 1'b1;
    qperr_data  <= {11'(s), 14'(118)};
    @(posedge clk);
    qperr_valid <= 1'b0;
    post(s, 121, 1, 24'd1201, 1, OP_SEND, 1, 3, 3, 0, 1);
    settle();
    expect_retired(s, 1, `DN_CQS_WR_FLUSH_ERR);
    expect_quiet(s);
    if (posted[s].size() != 0) fail("failed later packet: WQEs left uncompleted");
  endtask

  // A payload read of the second of three WRITEs fails, and the completion
  // engine moves the QP to ERROR: the flush gives that WQE status 6 and the
  // others status 4. A WRITE that reuses the slot later is flushed with 4.
  task automatic case_payload_read_error();
    int s = 33;
    fill(s, 133, 24'd3300);
    post(s, 330, 0, 24'd3300, 2, OP_WRITE, 1, 3, 3, 0);
    post(s, 331, 1, 24'd3302, 3, OP_WRITE, 0, 3, 3, 0);
    post(s, 332, 2, 24'd3305, 1, OP_WRITE, 0, 3, 3, 0);
    settle(20);
    @(posedge clk);
    rdfail_valid <= 1'b1;
    rdfail_wslot <= 9'd331;
    @(posedge clk);
    rdfail_valid <= 1'b0;
    settle(20);
    expect_quiet(s);
    qperr_valid <= 1'b1;
    qperr_data  <= {11'(s), 14'(133)};
    @(posedge clk);
    qperr_valid <= 1'b0;
    settle();
    expect_retired(s, 1, 4);
    expect_retired(s, 1, 6);
    expect_retired(s, 1, 4);
    post(s, 331, 3, 24'd3306, 1, OP_WRITE, 1, 3, 3, 0, 1);
    settle();
    expect_retired(s, 1, 4);
    expect_quiet(s);
    if (posted[s].size() != 0) fail("payload read error: WQEs left uncompleted");
  endtask

  // a host write error on a READ's placement: status 6
  task automatic case_write_error();
    int s = 11;
    sge_t sges[$];
    byte data[$];
    fill(s, 111, 24'd1050);
    map_region(32'h4400, 64'ha000_0000, 64'h1000, 1, 4);
    sges = '{'{va: 64'ha000_0100, length: 300, key: 32'h4400}};
    post_sges(s, 105, 0, 24'd1050, OP_READ, sges);
    error_low  = translate(32'h4400, 64'ha000_0100) & ~64'h7f;
    error_high = error_low + 512;
    random_bytes(data, 300);
    expect_bytes(sges, 0, data);
    read_response(s, `DN_OP_READ_RESP_ONLY, 24'd1050, data, 58);
    settle(300);
    expect_error(s, `DN_CQS_LOC_ACCESS_ERR);
    expect_quiet(s);
    error_low  = -1;
    error_high = -1;
    expect_host.delete();
    host.delete();
    check_released("write error");
  endtask

  // rule R7: an RNR NAK beyond a READ whose responses were lost is an implied
  // NAK only, a rewind to the READ and no pause
  task automatic case_rnr_past_read();
    int s = 12;
    sge_t sges[$];
    byte message[$];
    byte part[$];
    fill(s, 112, 24'd1100);
    map_region(32'h5500, 64'hb000_0000, 64'h2000, 1, 5);
    sges = '{'{va: 64'hb000_0000, length: 2048, key: 32'h5500}};
    post(s, 110, 0, 24'd1100, 1, OP_SEND, 1, 3, 3, 0);
    post_sges(s, 111, 1, 24'd1101, OP_READ, sges);
    post(s, 112, 2, 24'd1103, 1, OP_SEND, 1, 3, 3, 0);
    rnr_nak(s, 24'd1103, 5'd3);
    settle();
    expect_retired(s, 1);
    expect_rcmd(s, `DN_RCMDK_REWIND, 24'd1101);
    expect_quiet(s);
    random_bytes(message, 2048);
    part = message[0:1023];
    expect_bytes(sges, 0, part);
    read_response(s, `DN_OP_READ_RESP_FIRST, 24'd1101, part, 58);
    part = message[1024:2047];
    expect_bytes(sges, 1024, part);
    read_response(s, `DN_OP_READ_RESP_LAST, 24'd1102, part, 58);
    ack(s, 24'd1103);
    settle(300);
    // una moves three times during the recovery the rewind started
    expect_rcmd(s, `DN_RCMDK_ACK_ADVANCE, 24'd1102);
    expect_rcmd(s, `DN_RCMDK_ACK_ADVANCE, 24'd1103);
    expect_rcmd(s, `DN_RCMDK_ACK_ADVANCE, 24'd1104);
    expect_retired(s, 2);
    expect_quiet(s);
    check_memory("implied NAK");
    check_released("implied NAK");
  endtask

  // rule R7: an RNR NAK at the expected PSN of a READ (the READ dropped at
  // the responder's receive cap) covers only the SEND before it and pauses
  // the QP, then the READ is sent again
  task automatic case_rnr_at_read();
    int s = 16;
    sge_t sges[$];
    byte message[$];
    fill(s, 116, 24'd1600);
    map_region(32'h5600, 64'hb100_0000, 64'h2000, 1, 7);
    sges = '{'{va: 64'hb100_0000, length: 1024, key: 32'h5600}};
    post(s, 160, 0, 24'd1600, 1, OP_SEND, 1, 3, 3, 0);
    post_sges(s, 161, 1, 24'd1601, OP_READ, sges);
    rnr_nak(s, 24'd1601, 5'd2);
    settle(20);
    expect_retired(s, 1);
    expect_rcmd(s, `DN_RCMDK_ACK_ADVANCE, 24'd1601);
    expect_rcmd(s, `DN_RCMDK_PAUSE, 24'd1601);
    expect_quiet(s);
    repeat (8 * TICK_CYCLES) @(posedge clk);
    expect_rcmd(s, `DN_RCMDK_REWIND, 24'd1601);
    expect_rcmd(s, `DN_RCMDK_RESUME, 24'd1601);
    random_bytes(message, 1024);
    expect_bytes(sges, 0, message);
    read_response(s, `DN_OP_READ_RESP_ONLY, 24'd1601, message, 58);
    settle(300);
    expect_rcmd(s, `DN_RCMDK_ACK_ADVANCE, 24'd1602);
    expect_retired(s, 1);
    expect_quiet(s);
    check_memory("RNR at READ");
    check_released("RNR at READ");
  endtask

  // rule R11: frames that keep leaving hold the timer back past its timeout,
  // and it expires one timeout after the last of them
  task automatic case_timer_restart();
    int s = 17;
    int rewinds_then = retransmits;
    int timeouts_then = timeouts;
    fill(s, 117, 24'd1700);
    post(s, 170, 0, 24'd1700, 4, OP_WRITE, 1, 3, 3, 3);
    for (int f = 0; f < 10; f++) begin
      repeat (4 * TICK_CYCLES) @(posedge clk);
      sent_valid <= 1'b1;
      sent_data  <= `DN_SENT_W'(s);
      @(posedge clk);
      sent_valid <= 1'b0;
    end
    if (retransmits != rewinds_then || timeouts != timeouts_then) begin
      fail("timer expired while frames were leaving");
    end
    expect_quiet(s);
    // the first expiry comes 8 ticks after the last frame, a second 8 later
    repeat (12 * TICK_CYCLES) @(posedge clk);
    if (timeouts != timeouts_then + 1) fail("no single expiry after the last frame");
    expect_rcmd(s, `DN_RCMDK_REWIND, 24'd1700);
    ack(s, 24'd1703);
    settle();
    expect_rcmd(s, `DN_RCMDK_ACK_ADVANCE, 24'd1704);
    expect_retired(s, 1);
    expect_quiet(s);
  endtask

  // rule R11: the ACK of the last outstanding PSN meets the due expiry in
  // one cycle, so nothing is rewound and no retry is spent
  task automatic case_ack_meets_timer();
    int s = 13;
    logic [`DN_RXPKT_W-1:0] r = '0;
    int rewinds_then = retransmits;
    int timeouts_then = timeouts;
    logic [23:0] due_now;
    bit met = 0;
    fill(s, 113, 24'd1200);
    due_now = 24'(dut.now_reg) + 24'd4;
    post(s, 120, 0, 24'd1200, 1, OP_SEND, 1, 3, 3, 2);
    r[`DN_RXPKT_PID]    = 8'd5;
    r[`DN_RXPKT_CSLOT]  = 11'(s);
    r[`DN_RXPKT_QPN]    = 14'(113);
    r[`DN_RXPKT_OPCODE] = `DN_OP_ACK;
    r[`DN_RXPKT_PSN]    = 24'd1200;
    r[`DN_RXPKT_AETH]   = {`DN_AETH_ACK, `DN_AETH_CREDIT_NONE, 24'd0};
    for (int c = 0; c < 40 * TICK_CYCLES && !met; c++) begin
      @(negedge clk);
      if (dut.retx_fire_valid && int'(dut.retx_fire_slot) == s && !psn_older(
              24'(dut.now_reg), due_now
          )) begin
        rxrsp_valid = 1'b1;
        rxrsp_data  = r;
        met         = 1;
      end
    end
    if (!met) fail("timer expiry of the ACK case not seen");
    do @(posedge clk); while (!rxrsp_ready);
    rxrsp_valid <= 1'b0;
    settle(20 * TICK_CYCLES);
    expect_retired(s, 1);
    expect_quiet(s);
    if (retransmits != rewinds_then || timeouts != timeouts_then) begin
      fail("expiry in the ACK's cycle rewound the QP");
    end
  endtask

  // reset in mid-traffic with writes held and rows half read, then a fill
  // and a WQE range in the first cycle after reset
  task automatic case_reset();
    int s = 14;
    sge_t sges[$];
    byte data[$];
    logic [`DN_QPC_DYN_W-1:0] dyn = '0;
    logic [`DN_WPSN_W-1:0] w = '0;
    fill(s, 114, 24'd1300);
    map_region(32'h6600, 64'hc000_0000, 64'h2000, 1, 6);
    sges = '{'{va: 64'hc000_0033, length: 3000, key: 32'h6600}};
    post(s, 140, 0, 24'd1300, 2, OP_WRITE, 1, 3, 3, 3);
    post_sges(s, 141, 1, 24'd1302, OP_READ, sges);
    write_hold = 1;
    random_bytes(data, 1024);
    fork
      read_response(s, `DN_OP_READ_RESP_FIRST, 24'd1302, data, 58);
      ack(s, 24'd1300);
    join
    repeat (6) @(posedge clk);
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    env_reset();
    write_hold = 0;
    rcmds.delete();
    scpls.delete();
    relerrs.delete();
    expect_host.delete();
    host.delete();
    rxrsp_valid <= 1'b0;
    wpsn_valid  <= 1'b0;

    // first cycle after reset: a fill and a range for slot 15
    dyn[`DN_DYN_UNA_PSN] = 24'd1400;
    dyn[`DN_DYN_SQ_PSN] = 24'd1400;
    dyn[`DN_DYN_RD_RESP_PSN] = 24'd1400;
    dyn[`DN_DYN_STATE] = `DN_QPS_RTS;
    w[`DN_WPSN_QPN] = 14'd115;
    w[`DN_WPSN_CSLOT] = 11'd15;
    w[`DN_WPSN_WSLOT] = 9'd150;
    w[`DN_WPSN_INDEX] = 16'd0;
    w[`DN_WPSN_FIRST_PSN] = 24'd1400;
    w[`DN_WPSN_LAST_PSN] = 24'd1400;
    w[`DN_WPSN_OP] = 8'(OP_SEND);
    w[`DN_WPSN_SIGNALED] = 1'b1;
    w[`DN_WPSN_RETRY_CNT] = 3'd3;
    w[`DN_WPSN_RNR_RETRY] = 3'd3;
    w[`DN_WPSN_SCQN] = 10'(scqn_of(15));
    w[`DN_WPSN_PMTU] = `DN_PMTU_1024;
    rst           <= 1'b0;
    dynfill_valid <= 1'b1;
    dynfill_data  <= {dyn, 11'd15};
    wpsn_valid    <= 1'b1;
    wpsn_data     <= w;
    @(posedge clk);
    dynfill_valid <= 1'b0;
    if (!wpsn_ready) fail("range not taken in the first cycle after reset");
    wpsn_valid <= 1'b0;
    qpn_of[15] = 115;
    posted[15] = '{
        '{
            wslot: 150,
            index: 0,
            first: 24'd1400,
            last: 24'd1400,
            op: OP_SEND,
            signaled: 1,
            flushed: 0
        }
    };
    posted[s] = {};
    ack(15, 24'd1400);
    settle();
    expect_retired(15, 1);
    expect_quiet(15);
    expect_quiet(s);
  endtask

  // ==========================================================================
  // Event rate: ACKs offered back to back
  // ==========================================================================
  localparam real RATE_TARGET = 2.0;

  // only the READ response rate, which then must meet the target
  bit read_rate_only = 1'b0;

  initial read_rate_only = $test$plusargs("read_rate_only");

  function automatic logic [`DN_RXPKT_W-1:0] ack_packet(int cslot, logic [23:0] psn);
    logic [`DN_RXPKT_W-1:0] r = '0;
    r[`DN_RXPKT_PID]    = 8'(psn % 128);
    r[`DN_RXPKT_CSLOT]  = 11'(cslot);
    r[`DN_RXPKT_QPN]    = 14'(qpn_of[cslot]);
    r[`DN_RXPKT_OPCODE] = `DN_OP_ACK;
    r[`DN_RXPKT_PSN]    = psn;
    r[`DN_RXPKT_AETH]   = {`DN_AETH_ACK, `DN_AETH_CREDIT_NONE, 24'd0};
    return r;
  endfunction

  // offers the packets with valid held high and returns each handshake cycle
  task automatic stream(logic [`DN_RXPKT_W-1:0] packets[$], ref longint taken[$]);
    int sent = 0;
    taken = {};
    @(posedge clk);
    rxrsp_valid <= 1'b1;
    rxrsp_data  <= packets[0];
    while (sent < packets.size()) begin
      @(posedge clk);
      if (rxrsp_ready) begin
        taken.push_back(cycle);
        sent++;
        if (sent < packets.size()) rxrsp_data <= packets[sent];
        else rxrsp_valid <= 1'b0;
      end
    end
  endtask

  // Eight QPs with 24 one-packet SENDs each take one ACK per WQE, in turns.
  // Then one ACK retires 40 WQEs of one QP and eight ACKs of other QPs
  // follow it at once.
  task automatic case_rate();
    localparam int QPS = 8;
    localparam int WQES = 24;
    localparam int LONG = 40;
    int base_slot = 60;
    int wslot = 250;
    logic [`DN_RXPKT_W-1:0] packets[$];
    longint taken[$];
    real per_event;
    longint span;
    for (int q = 0; q < QPS; q++) begin
      fill(base_slot + q, 160 + q, 24'(q * 1000));
      for (int w = 0; w < WQES; w++) begin
        post(base_slot + q, wslot, w, 24'(q * 1000 + w), 1, OP_SEND, 0, 3, 3, 0);
        wslot++;
      end
    end
    for (int w = 0; w < WQES; w++) begin
      for (int q = 0; q < QPS; q++) begin
        packets.push_back(ack_packet(base_slot + q, 24'(q * 1000 + w)));
      end
    end
    stream(packets, taken);
    per_event = real'(taken[$] - taken[0]) / real'(taken.size() - 1);
    $display("event rate: %0d ACKs in %0d cycles, %.2f cycles per event", taken.size(),
             taken[$] - taken[0] + 1, per_event);
    if (per_event > RATE_TARGET) begin
      fail($sformatf("event rate %.2f cycles per event, target %.1f", per_event, RATE_TARGET));
    end
    settle(200);
    for (int q = 0; q < QPS; q++) begin
      expect_retired(base_slot + q, WQES);
      expect_quiet(base_slot + q);
    end

    for (int w = 0; w < LONG; w++) begin
      post(base_slot, wslot, WQES + w, 24'(WQES + w), 1, OP_SEND, 0, 3, 3, 0);
      wslot++;
    end
    for (int q = 1; q < QPS; q++) begin
      post(base_slot + q, wslot, WQES, 24'(q * 1000 + WQES), 1, OP_SEND, 0, 3, 3, 0);
      wslot++;
    end
    packets = {ack_packet(base_slot, 24'(WQES + LONG - 1))};
    for (int q = 1; q < QPS; q++) begin
      packets.push_back(ack_packet(base_slot + q, 24'(q * 1000 + WQES)));
    end
    stream(packets, taken);
    span = taken[$] - taken[0];
    $display("coalesced ACK of %0d WQEs: the %0d ACKs behind it taken in %0d cycles", LONG,
             QPS - 1, span);
    if (real'(span) > RATE_TARGET * real'(QPS - 1)) begin
      fail($sformatf("ACKs behind a coalesced ACK waited %0d cycles", span));
    end
    settle(300);
    expect_retired(base_slot, LONG);
    for (int q = 0; q < QPS; q++) begin
      if (q != 0) expect_retired(base_slot + q, 1);
      expect_quiet(base_slot + q);
    end
  endtask

  // ACKs back to back while other slots are filled and gathered, so the
  // write-back meets fills on the write port and events meet gathers on the
  // read port
  task automatic gather_expect(int cslot, logic [23:0] una);
    @(posedge clk);
    dyngather_valid <= 1'b1;
    dyngather_data  <= 11'(cslot);
    @(posedge clk);
    dyngather_valid <= 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    if (gather_data[`DN_DYN_UNA_PSN] != una || gather_data[`DN_DYN_SQ_RETIRE] != 16'd0) begin
      fail($sformatf("slot %0d: gather una %h retire %0d, model %h and 0", cslot,
                     gather_data[`DN_DYN_UNA_PSN], gather_data[`DN_DYN_SQ_RETIRE], una));
    end
  endtask

  task automatic case_collide();
    localparam int QPS = 4;
    localparam int WQES = 16;
    int base_slot = 80;
    int wslot = 400;
    logic [`DN_RXPKT_W-1:0] packets[$];
    longint taken[$];
    for (int q = 0; q < QPS; q++) begin
      fill(base_slot + q, 180 + q, 24'(q * 500));
      for (int w = 0; w < WQES; w++) begin
        post(base_slot + q, wslot, w, 24'(q * 500 + w), 1, OP_SEND, w % 4 == 0, 3, 3, 0);
        wslot++;
      end
    end
    for (int q = 0; q < 4; q++) fill(90 + q, 190 + q, 24'(7000 + q));
    for (int w = 0; w < WQES; w++) begin
      for (int q = 0; q < QPS; q++) begin
        packets.push_back(ack_packet(base_slot + q, 24'(q * 500 + w)));
      end
    end
    fork
      stream(packets, taken);
      for (int i = 0; i < 24; i++) begin
        fill(94 + i % 4, 194 + i % 4, 24'(8000 + i));
        repeat (i % 3) @(posedge clk);
      end
      for (int i = 0; i < 8; i++) begin
        gather_expect(90 + i % 4, 24'(7000 + i % 4));
      end
    join
    settle(200);
    for (int q = 0; q < QPS; q++) begin
      expect_retired(base_slot + q, WQES);
      expect_quiet(base_slot + q);
    end
    for (int q = 0; q < 4; q++) gather_expect(94 + q, 24'(8020 + q));
  endtask

  // Eight QPs with eight 64-byte READs each take their READ responses back
  // to back, in turns.
  task automatic case_read_rate();
    localparam int QPS = 8;
    localparam int READS = 8;
    localparam int BYTES = 64;
    int base_slot = 70;
    int wslot = 300;
    sge_t sges[int][int][$];
    logic [`DN_RXPKT_W-1:0] packets[$];
    longint taken[$];
    real per_event;
    for (int q = 0; q < QPS; q++) begin
      fill(base_slot + q, 170 + q, 24'(q * 1000));
      map_region(32'h7700 + q * 256, 64'hd000_0000 + q * 64'h10000, 64'h1000, 1, 10 + q);
      for (int k = 0; k < READS; k++) begin
        sges[q][k] = '{'{va: 64'hd000_0000 + q * 64'h10000 + k * 128, length: BYTES,
                         key: 32'h7700 + q * 256}};
        post_sges(base_slot + q, wslot, k, 24'(q * 1000 + k), OP_READ, sges[q][k]);
        wslot++;
      end
    end
    for (int k = 0; k < READS; k++) begin
      for (int q = 0; q < QPS; q++) begin
        byte data[$];
        random_bytes(data, BYTES);
        expect_bytes(sges[q][k], 0, data);
        packets.push_back(read_packet(base_slot + q, `DN_OP_READ_RESP_ONLY, 24'(q * 1000 + k),
                                      data, 58));
      end
    end
    stream(packets, taken);
    per_event = real'(taken[$] - taken[0]) / real'(taken.size() - 1);
    $display("READ response rate: %0d responses of %0d bytes in %0d cycles, %.2f cycles per event",
             taken.size(), BYTES, taken[$] - taken[0] + 1, per_event);
    if (read_rate_only && per_event > RATE_TARGET) begin
      fail($sformatf("READ response rate %.2f cycles per event, target %.1f", per_event,
                     RATE_TARGET));
    end
    settle(1500);
    $display("READ rate: wait from the event stage to release %0d to %0d cycles",
             release_wait_min, release_wait_max);
    for (int q = 0; q < QPS; q++) begin
      expect_retired(base_slot + q, READS);
      expect_quiet(base_slot + q);
    end
    check_memory("READ rate");
    check_released("READ rate");
  endtask

  // READ responses of 4,096 and 64 bytes, one at a time, with every port
  // ready and every lkey answered as a cache hit. A response must be placed
  // and released within 108 cycles of its first beat (specification, section
  // 10.4). The frame's 33 beats take 32 cycles after the first, and the
  // receive path to the event stage is allotted 8 more (microarchitecture,
  // section 10.3), which leaves placement 68 cycles from the event stage's
  // take.
  task automatic case_read_cached();
    localparam int READS = 6;
    localparam longint PLACE_BOUND = 68;
    int base_slot = 90;
    int wslot = 420;
    int sizes[2] = '{4096, 64};
    sge_t sges[$];
    logic [`DN_RXPKT_W-1:0] packets[$];
    longint taken[$];
    prompt_models = 1'b1;
    retry_chance  = 0;
    fill(base_slot, 190, 24'd9000);
    map_region(32'h7a00, 64'he000_0000, 64'h8000, 1, 30);
    for (int k = 0; k < READS; k++) begin
      sges.push_back('{va: 64'he000_0000 + k * 64'h1000, length: sizes[k % 2], key: 32'h7a00});
      post_sges(base_slot, wslot + k, k, 24'(9000 + k), OP_READ, '{sges[k]}, 3, 0, 4096);
    end
    // the touches of the posted READs are answered before the first response
    settle(200);
    for (int k = 0; k < READS; k++) begin
      byte data[$];
      random_bytes(data, sizes[k % 2]);
      expect_bytes('{sges[k]}, 0, data);
      packets = '{read_packet(base_slot, `DN_OP_READ_RESP_ONLY, 24'(9000 + k), data, 58)};
      release_wait_max = 0;
      release_wait_min = TIMEOUT;
      key_taken_at     = 0;
      key_answered_at  = 0;
      first_beat_at    = 0;
      last_beat_at     = 0;
      stream(packets, taken);
      settle(150);
      $display("cached READ: %0d bytes released %0d cycles after the event stage took it",
               sizes[k % 2], release_wait_max);
      $display("cached READ: lkey asked at %0d, answered at %0d, write beats %0d to %0d",
               key_taken_at - taken[0], key_answered_at - taken[0], first_beat_at - taken[0],
               last_beat_at - taken[0]);
      if (release_wait_max > PLACE_BOUND) begin
        fail($sformatf("cached READ response of %0d bytes released after %0d cycles, bound %0d",
                       sizes[k % 2], release_wait_max, PLACE_BOUND));
      end
    end
    settle(400);
    expect_retired(base_slot, READS);
    expect_quiet(base_slot);
    check_memory("cached READ");
    check_released("cached READ");
    prompt_models = 1'b0;
    retry_chance  = 10;
  endtask

  // One QP's lkey stays cold while the READ responses of seven others come
  // at the event rate. Theirs are placed and released while it waits, and
  // its own follow once its key is answered.
  task automatic case_read_pass_cold();
    localparam int QPS = 8;
    localparam int READS = 8;
    localparam int BYTES = 64;
    localparam int COLD = 1500;
    int base_slot = 90;
    int wslot = 420;
    sge_t sges[int][int][$];
    logic [`DN_RXPKT_W-1:0] packets[$];
    int pid_qp[int];
    longint taken[$];
    real per_event;
    int passed;
    int held;
    for (int q = 0; q < QPS; q++) begin
      fill(base_slot + q, 190 + q, 24'(q * 1000 + 500));
      map_region(32'h9900 + q * 256, 64'he000_0000 + q * 64'h10000, 64'h1000, 1, 30 + q);
      for (int k = 0; k < READS; k++) begin
        sges[q][k] = '{'{va: 64'he000_0000 + q * 64'h10000 + k * 128, length: BYTES,
                         key: 32'h9900 + q * 256}};
        post_sges(base_slot + q, wslot, k, 24'(q * 1000 + 500 + k), OP_READ, sges[q][k]);
        wslot++;
      end
    end
    for (int k = 0; k < READS; k++) begin
      for (int q = 0; q < QPS; q++) begin
        byte data[$];
        random_bytes(data, BYTES);
        expect_bytes(sges[q][k], 0, data);
        packets.push_back(read_packet(base_slot + q, `DN_OP_READ_RESP_ONLY,
                                      24'(q * 1000 + 500 + k), data, 58));
        pid_qp[int'(packets[$][`DN_RXPKT_PID])] = q;
      end
    end
    cold_key   = 32'h9900;
    cold_until = cycle + COLD;
    stream(packets, taken);
    per_event = real'(taken[$] - taken[0]) / real'(taken.size() - 1);
    $display("READ responses past a cold lkey: %0d in %0d cycles, %.2f cycles per event",
             taken.size(), taken[$] - taken[0] + 1, per_event);
    if (per_event > RATE_TARGET) begin
      fail($sformatf("READ responses past a cold lkey at %.2f cycles per event, target %.1f",
                     per_event, RATE_TARGET));
    end
    while (cycle < cold_until - 8) @(posedge clk);
    passed = 0;
    held   = 0;
    foreach (pid_qp[pid]) begin
      if (pid_qp[pid] != 0 && pid_live.exists(pid)) passed++;
      if (pid_qp[pid] == 0 && pid_live.exists(pid)) held++;
    end
    $display("cold lkey: %0d responses of other QPs still held, %0d of its own waiting", passed,
             held);
    if (passed != 0) fail($sformatf("%0d responses held behind a cold lkey", passed));
    if (held != READS) fail($sformatf("%0d of %0d cold responses waiting", held, READS));
    cold_key = -1;
    settle(1500);
    for (int q = 0; q < QPS; q++) begin
      expect_retired(base_slot + q, READS);
      expect_quiet(base_slot + q);
    end
    check_memory("READ past a cold lkey");
    check_released("READ past a cold lkey");
  endtask

  // One QP whose lkey stays cold streams a 64-packet READ, and four QPs of
  // 64-byte READs follow. Once the pool is down to its reserve of 24 entries,
  // the cold QP's jobs wait in its park list, so every one of its responses
  // is kept, every other response is released before the cold answer, and
  // the cold READ then completes without a rewind or a retry.
  task automatic case_pool_share();
    localparam int OTHERS = 4;
    localparam int READS = 16;
    localparam int BYTES = 64;
    localparam int PACKETS = 64;
    localparam int COLD = 3000;
    int cold_slot = 40;
    int base_slot = 41;
    int wslot = 440;
    logic [23:0] cold_first = 24'h007000;
    sge_t cold_sges[$];
    sge_t sges[int][int][$];
    byte message[$];
    byte part[$];
    logic [`DN_RXPKT_W-1:0] packets[$];
    int pid_qp[int];
    longint taken[$];
    real per_event;
    int passed;
    int held;
    int refused;
    int rewinds;
    int rewinds_then;
    fill(cold_slot, 140, cold_first);
    map_region(32'ha100, 64'h1_0000_0000, 64'h10000, 1, 50);
    cold_sges = '{'{va: 64'h1_0000_0000, length: PACKETS * PMTU_BYTES, key: 32'ha100}};
    post_sges(cold_slot, wslot, 0, cold_first, OP_READ, cold_sges);
    wslot++;
    for (int q = 0; q < OTHERS; q++) begin
      fill(base_slot + q, 141 + q, 24'(q * 1000 + 600));
      map_region(32'ha200 + q * 256, 64'hf000_0000 + q * 64'h10000, 64'h1000, 1, 51 + q);
      for (int k = 0; k < READS; k++) begin
        sges[q][k] = '{'{va: 64'hf000_0000 + q * 64'h10000 + k * 128, length: BYTES,
                         key: 32'ha200 + q * 256}};
        post_sges(base_slot + q, wslot, k, 24'(q * 1000 + 600 + k), OP_READ, sges[q][k]);
        wslot++;
      end
    end
    random_bytes(message, PACKETS * PMTU_BYTES);
    for (int k = 0; k < PACKETS; k++) begin
      logic [7:0] opcode;
      opcode = (k == 0) ? `DN_OP_READ_RESP_FIRST :
               (k == PACKETS - 1) ? `DN_OP_READ_RESP_LAST : `DN_OP_READ_RESP_MIDDLE;
      part = message[k*PMTU_BYTES+:PMTU_BYTES];
      expect_bytes(cold_sges, k * PMTU_BYTES, part);
      packets.push_back(read_packet(cold_slot, opcode, cold_first + 24'(k), part, 58));
      pid_qp[int'(packets[$][`DN_RXPKT_PID])] = -1;
    end
    for (int k = 0; k < OTHERS * READS; k++) begin
      byte data[$];
      int q = k % OTHERS;
      int r = k / OTHERS;
      random_bytes(data, BYTES);
      expect_bytes(sges[q][r], 0, data);
      packets.push_back(read_packet(base_slot + q, `DN_OP_READ_RESP_ONLY,
                                    24'(q * 1000 + 600 + r), data, 58));
      pid_qp[int'(packets[$][`DN_RXPKT_PID])] = q;
    end
    rewinds_then = retransmits;
    cold_key   = 32'ha100;
    cold_until = cycle + COLD;
    stream(packets, taken);
    per_event = real'(taken[$] - taken[0]) / real'(taken.size() - 1);
    while (cycle < cold_until - 8) @(posedge clk);
    passed  = 0;
    held    = 0;
    refused = 0;
    foreach (pid_qp[pid]) begin
      if (pid_qp[pid] >= 0 && pid_live.exists(pid)) passed++;
      if (pid_qp[pid] < 0 && pid_live.exists(pid)) held++;
    end
    refused = PACKETS - held;
    $display("pool share: %0d responses in %0d cycles, %.2f cycles per event", taken.size(),
             taken[$] - taken[0] + 1, per_event);
    $display("pool share: cold QP waits with %0d, %0d refused, %0d of other QPs still held",
             held, refused, passed);
    if (per_event > RATE_TARGET) begin
      fail($sformatf("pool share: %.2f cycles per event, target %.1f", per_event, RATE_TARGET));
    end
    if (passed != 0) fail($sformatf("pool share: %0d responses held behind a cold QP", passed));
    if (held != PACKETS) fail($sformatf("pool share: cold QP waits with %0d of %0d", held,
                                        PACKETS));
    cold_key = -1;
    settle(3000);
    for (int q = 0; q < OTHERS; q++) begin
      expect_retired(base_slot + q, READS);
      expect_quiet(base_slot + q);
    end
    rewinds = commands_of(cold_slot, `DN_RCMDK_REWIND);
    if (rewinds != 0) fail($sformatf("pool share: %0d rewinds of the cold QP", rewinds));
    expect_retired(cold_slot, 1);
    expect_quiet(cold_slot);
    if (retransmits != rewinds_then)
      fail($sformatf("pool share: %0d retries on a link that lost nothing",
                     retransmits - rewinds_then));
    check_memory("pool share");
    check_released("pool share");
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
  // Slot release, refetch and ranges of the old generation
  // ==========================================================================
  // A frame leaves just after the QP's ranges arm its timer, and the class
  // stays short until the QP has been quiet for the release wait.
  task automatic release_quiet_qp(int cslot);
    @(posedge clk);
    sent_valid <= 1'b1;
    sent_data  <= `DN_SENT_W'(cslot);
    @(posedge clk);
    sent_valid <= 1'b0;
    repeat (48 * TICK_CYCLES) @(posedge clk);
    wqe_short <= '0;
    settle();
  endtask

  // the first count WQEs of the QP dropped in post order, READs with credit
  task automatic expect_dropped(int cslot, int count, bit rgen);
    for (int i = 0; i < count; i++) begin
      wqe_t e;
      int   found = -1;
      e = posted[cslot].pop_front();
      foreach (rcmds[j]) begin
        if (rcmds[j].kind == `DN_RCMDK_RETIRE && rcmds[j].cslot == cslot) begin
          found = j;
          break;
        end
      end
      if (found < 0 || rcmds[found].wslot != e.wslot || !rcmds[found].drop ||
          rcmds[found].psn != e.first || rcmds[found].rgen != rgen) begin
        fail($sformatf("slot %0d: drop of WQE slot %0d at %h generation %0d missing", cslot,
                       e.wslot, e.first, rgen));
      end else begin
        rcmds.delete(found);
      end
      expect_credit(cslot, e);
    end
  endtask

  function automatic int commands_of(int cslot, int kind);
    int count = 0;
    foreach (rcmds[j]) if (rcmds[j].cslot == cslot && rcmds[j].kind == kind) count++;
    return count;
  endfunction

  // Una moves four times while the released QP waits for its refetched
  // WQEs. One refetch notice carries the floor, and the refetched ranges
  // take the later una as advances: the first is passed, the second entered.
  task automatic case_refetch_floor();
    int s = 30;
    int notices;
    fill(s, 130, 24'h005000);
    wqe_short <= 8'h01;
    post(s, 300, 0, 24'h005000, 4, OP_WRITE, 1, 3, 3, 8);
    post(s, 301, 1, 24'h005004, 4, OP_WRITE, 1, 3, 3, 8);
    release_quiet_qp(s);
    expect_dropped(s, 2, 1'b1);
    expect_quiet(s);
    ack(s, 24'h005001);
    settle();
    expect_rcmd(s, `DN_RCMDK_REFETCH, 24'h005002);
    expect_quiet(s);
    for (int k = 2; k < 6; k++) ack(s, 24'h005000 + 24'(k));
    settle();
    notices = commands_of(s, `DN_RCMDK_REFETCH);
    if (notices != 0) fail($sformatf("refetch floor: %0d more refetch notices while una moved",
                                     notices));
    expect_quiet(s);
    post_rgen = 1'b1;
    post(s, 302, 0, 24'h005000, 4, OP_WRITE, 1, 3, 3, 8);
    post(s, 303, 1, 24'h005004, 4, OP_WRITE, 1, 3, 3, 8);
    post_rgen = 1'b0;
    settle();
    expect_rcmd(s, `DN_RCMDK_ACK_ADVANCE, 24'h005004);
    expect_retired(s, 1);
    expect_rcmd(s, `DN_RCMDK_ACK_ADVANCE, 24'h005006);
    expect_quiet(s);
    ack(s, 24'h005007);
    settle();
    rcmds = rcmds.find(x) with (x.cslot != s || x.kind != `DN_RCMDK_ACK_ADVANCE);
    expect_retired(s, 1);
    expect_quiet(s);
    $display("refetch floor: %0d refetch notices after the first for four moves of una",
             notices);
  endtask

  // An acknowledgement during the resend after a refetch covers the first
  // refetched WQE and the next one, whose range has not come back yet. The
  // advance goes to the end of the first, where the scheduler starts the
  // second, and the second's range takes the advance to una.
  task automatic case_refetch_overtaken();
    int s = 32;
    fill(s, 132, 24'h007000);
    wqe_short <= 8'h01;
    post(s, 320, 0, 24'h007000, 2, OP_WRITE, 1, 3, 3, 8);
    post(s, 321, 1, 24'h007002, 1, OP_WRITE, 1, 3, 3, 8);
    release_quiet_qp(s);
    expect_dropped(s, 2, 1'b1);
    expect_quiet(s);
    ack(s, 24'h007000);
    settle();
    expect_rcmd(s, `DN_RCMDK_REFETCH, 24'h007001);
    expect_quiet(s);
    post_rgen = 1'b1;
    post(s, 322, 0, 24'h007000, 2, OP_WRITE, 1, 3, 3, 8);
    settle();
    expect_rcmd(s, `DN_RCMDK_ACK_ADVANCE, 24'h007001);
    expect_quiet(s);
    ack(s, 24'h007002);
    settle();
    expect_rcmd(s, `DN_RCMDK_ACK_ADVANCE, 24'h007002);
    expect_retired(s, 1);
    expect_quiet(s);
    post(s, 323, 1, 24'h007002, 1, OP_WRITE, 1, 3, 3, 8);
    post_rgen = 1'b0;
    settle();
    expect_rcmd(s, `DN_RCMDK_ACK_ADVANCE, 24'h007003);
    expect_retired(s, 1);
    expect_quiet(s);
  endtask

  // A READ staged between the release and its restart arrives with the old
  // generation. Its drop returns the READ credit, and its response finds no
  // READ open, so it neither rewinds nor refetches. The refetched READ is
  // then answered and completes.
  task automatic case_stale_read();
    int s = 31;
    int rewinds_then;
    sge_t sges[$];
    byte data[$];
    fill(s, 131, 24'h006000);
    map_region(32'h7700, 64'hd000_0000, 64'h1000, 1, 9);
    sges = '{'{va: 64'hd000_0010, length: 64, key: 32'h7700}};
    wqe_short <= 8'h01;
    post(s, 310, 0, 24'h006000, 2, OP_WRITE, 1, 3, 3, 8);
    release_quiet_qp(s);
    expect_dropped(s, 1, 1'b1);
    expect_quiet(s);
    post_sges(s, 311, 1, 24'h006002, OP_READ, sges, 3, 8);
    settle();
    expect_dropped(s, 1, 1'b1);
    expect_quiet(s);
    rewinds_then = retransmits;
    random_bytes(data, 64);
    read_response(s, `DN_OP_READ_RESP_ONLY, 24'h006002, data, 58);
    settle();
    expect_quiet(s);
    if (retransmits != rewinds_then) fail("stale READ: its response cost a retry");
    check_released("stale READ response");
    ack(s, 24'h006001);
    settle();
    expect_rcmd(s, `DN_RCMDK_REFETCH, 24'h006002);
    expect_quiet(s);
    post_rgen = 1'b1;
    post(s, 312, 0, 24'h006000, 2, OP_WRITE, 1, 3, 3, 8);
    post_sges(s, 313, 1, 24'h006002, OP_READ, sges, 3, 8);
    post_rgen = 1'b0;
    settle();
    expect_rcmd(s, `DN_RCMDK_ACK_ADVANCE, 24'h006002);
    expect_retired(s, 1);
    expect_bytes(sges, 0, data);
    read_response(s, `DN_OP_READ_RESP_ONLY, 24'h006002, data, 58);
    settle(400);
    rcmds = rcmds.find(x) with (x.cslot != s || x.kind != `DN_RCMDK_ACK_ADVANCE);
    expect_retired(s, 1);
    expect_quiet(s);
    if (retransmits != rewinds_then) fail("stale READ: the refetched READ cost a retry");
    check_memory("stale READ");
    check_released("stale READ");
    $display("stale READ: %0d retries counted for its response and the refetched READ",
             retransmits - rewinds_then);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int seed;
    // the simulator's seed draws the stimulus unless +seed names one
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom_range(1, 1_000_000));
    $display("stimulus seed %0d", seed);
    draw.reseed(longint'(seed));
    out_rand.reseed(longint'(seed) * 5 + 1);
    env_rand.reseed(longint'(seed) * 11 + 3);
    rxrsp_valid = 1'b0;
    rxrsp_data = '0;
    wpsn_valid = 1'b0;
    wpsn_data = '0;
    sent_valid = 1'b0;
    sent_data = '0;
    dynfill_valid = 1'b0;
    dynfill_data = '0;
    dyngather_valid = 1'b0;
    dyngather_data = '0;
    qperr_valid = 1'b0;
    qperr_data = '0;
    rdfail_valid = 1'b0;
    rdfail_wslot = '0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    if (!init_done) fail("init_done low after reset");

    if (read_rate_only) begin
      ready_chance = 100;
      release_wait_max = 0;
      release_wait_min = TIMEOUT;
      case_read_rate();
      case_read_cached();
      $display("rx released %0d key answers %0d retried %0d", rxdones, key_answers, key_retries);
      if (errors == 0) $display("PASS");
      else $display("FAIL: %0d errors", errors);
      $finish;
    end

    case_coalesced();
    case_gather();
    case_late_ack();
    case_sequence_nak();
    case_wrap();
    case_rnr();
    case_retry_exhausted();
    case_remote_error_and_flush();
    case_read_place();
    case_atomic();
    case_lkey_fail();
    case_failed_later_packet();
    case_payload_read_error();
    case_write_error();
    case_rnr_past_read();
    case_rnr_at_read();
    case_ack_meets_timer();
    case_timer_restart();
    ready_chance = 100;
    case_rate();
    case_collide();
    release_wait_max = 0;
    release_wait_min = TIMEOUT;
    case_read_rate();
    case_read_pass_cold();
    case_pool_share();
    ready_chance = 40;
    case_random(40);
    case_refetch_floor();
    case_refetch_overtaken();
    case_stale_read();
    ready_chance = 100;
    case_read_cached();
    ready_chance = 70;
    case_reset();

    $display("retransmits %0d timeouts %0d rx released %0d key answers %0d retried %0d",
             retransmits, timeouts, rxdones, key_answers, key_retries);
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
