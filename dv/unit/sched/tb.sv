// ----------------------------------------------------------------------------
// tb.sv
// Unit test of the transmit scheduler with the payload buffer
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module tb;
  import dn_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int CSLOTS = 1040;
  localparam int WSLOTS = 512;
  localparam int MAX_QP = 64;
  localparam int LINE_RATE_MILLI = 78125;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                      clk;
  logic                      rst;
  logic [     `DN_CFG_W-1:0] cfg;
  wire                       sched_init_done;
  wire                       pbuf_init_done;

  logic                      s_wqev_valid;
  wire                       s_wqev_ready;
  logic [    `DN_WQEV_W-1:0] s_wqev_data;
  wire                       m_swrd_valid;
  logic                      m_swrd_ready;
  wire  [   `DN_WSLOT_W-1:0] m_swrd_data;
  logic                      s_swrd_rsp_valid;
  logic [     `DN_WQE_W-1:0] s_swrd_rsp_data;
  wire                       m_wfree_valid;
  logic                      m_wfree_ready;
  wire  [   `DN_WFREE_W-1:0] m_wfree_data;
  wire                       m_skey_valid;
  logic                      m_skey_ready;
  wire  [    `DN_KREQ_W-1:0] m_skey_data;
  logic                      s_skey_rsp_valid;
  logic [    `DN_KRSP_W-1:0] s_skey_rsp_data;
  wire                       m_prd_valid;
  logic                      m_prd_ready;
  wire  [  `DN_PRDREQ_W-1:0] m_prd_data;
  logic                      s_prddone_valid;
  logic [ `DN_PRDDONE_W-1:0] s_prddone_data;
  logic [  `DN_NUM_CLASS:0] prd_room;
  wire                       m_pkt_valid;
  logic                      m_pkt_ready;
  wire  [     `DN_PKT_W-1:0] m_pkt_data;
  wire                       m_sctx_valid;
  logic                      m_sctx_ready;
  wire  [  `DN_CTXREQ_W-1:0] m_sctx_data;
  logic                      s_sctx_rsp_valid;
  logic [  `DN_CTXRSP_W-1:0] s_sctx_rsp_data;
  logic                      s_dynfill_valid;
  logic [ `DN_DYNFILL_W-1:0] s_dynfill_data;
  logic                      s_dyngather_valid;
  logic [   `DN_CSLOT_W-1:0] s_dyngather_data;
  wire  [             511:0] m_gather_data;
  logic                      s_qperr_valid;
  wire                       rdfail_valid;
  // no payload read fails here, so the slot is not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire  [   `DN_WSLOT_W-1:0] rdfail_wslot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   `DN_QPERR_W-1:0] s_qperr_data;
  logic                      s_rjob_valid;
  wire                       s_rjob_ready;
  logic [    `DN_RJOB_W-1:0] s_rjob_data;
  wire                       m_rjdone_valid;
  wire  [  `DN_RJDONE_W-1:0] m_rjdone_data;
  wire                       m_wpsn_valid;
  logic                      m_wpsn_ready;
  wire  [    `DN_WPSN_W-1:0] m_wpsn_data;
  logic                      s_rcmd_valid;
  wire                       s_rcmd_ready;
  logic [    `DN_RCMD_W-1:0] s_rcmd_data;
  wire                       alloc_valid;
  wire                       alloc_ready;
  wire  [   `DN_ALLOC_W-1:0] alloc_data;
  wire                       alloc_rsp_valid;
  wire  [`DN_ALLOCRSP_W-1:0] alloc_rsp_data;
  wire                       dfree_valid;
  wire                       dfree_ready;
  wire  [    `DN_CELL_W-1:0] dfree_data;
  wire  [   `DN_NUM_CLASS:0] class_room;
  logic                      s_prow_valid;
  logic [    `DN_PROW_W-1:0] s_prow_data;
  logic                      s_pbrd_valid;
  wire                       s_pbrd_ready;
  logic [    `DN_PBRD_W-1:0] s_pbrd_data;
  wire                       m_pbrd_rsp_valid;
  wire  [    `DN_DATA_W-1:0] m_pbrd_rsp_data;
  logic                      s_pbfree_valid;
  logic [    `DN_CELL_W-1:0] s_pbfree_data;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dn_sched dut (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (sched_init_done),
      .s_wqev_valid     (s_wqev_valid),
      .s_wqev_ready     (s_wqev_ready),
      .s_wqev_data      (s_wqev_data),
      .m_swrd_valid     (m_swrd_valid),
      .m_swrd_ready     (m_swrd_ready),
      .m_swrd_data      (m_swrd_data),
      .s_swrd_rsp_valid (s_swrd_rsp_valid),
      .s_swrd_rsp_data  (s_swrd_rsp_data),
      .m_wfree_valid    (m_wfree_valid),
      .m_wfree_ready    (m_wfree_ready),
      .m_wfree_data     (m_wfree_data),
      .m_skey_valid     (m_skey_valid),
      .m_skey_ready     (m_skey_ready),
      .m_skey_data      (m_skey_data),
      .s_skey_rsp_valid (s_skey_rsp_valid),
      .s_skey_rsp_data  (s_skey_rsp_data),
      .m_prd_valid      (m_prd_valid),
      .m_prd_ready      (m_prd_ready),
      .m_prd_data       (m_prd_data),
      .s_prddone_valid  (s_prddone_valid),
      .s_prddone_data   (s_prddone_data),
      .prd_room         (prd_room),
      .m_pkt_valid      (m_pkt_valid),
      .m_pkt_ready      (m_pkt_ready),
      .m_pkt_data       (m_pkt_data),
      .m_sctx_valid     (m_sctx_valid),
      .m_sctx_ready     (m_sctx_ready),
      .m_sctx_data      (m_sctx_data),
      .s_sctx_rsp_valid (s_sctx_rsp_valid),
      .s_sctx_rsp_data  (s_sctx_rsp_data),
      .s_dynfill_valid  (s_dynfill_valid),
      .s_dynfill_data   (s_dynfill_data),
      .s_dyngather_valid(s_dyngather_valid),
      .s_dyngather_data (s_dyngather_data),
      .m_gather_data    (m_gather_data),
      .s_qperr_valid    (s_qperr_valid),
      .s_qperr_data     (s_qperr_data),
      .s_rjob_valid     (s_rjob_valid),
      .s_rjob_ready     (s_rjob_ready),
      .s_rjob_data      (s_rjob_data),
      .m_rjdone_valid   (m_rjdone_valid),
      .m_rjdone_data    (m_rjdone_data),
      .m_rrefuse_valid  (),
      .m_rrefuse_ready  (1'b1),
      .m_rrefuse_data   (),
      .m_wpsn_valid     (m_wpsn_valid),
      .m_wpsn_ready     (m_wpsn_ready),
      .m_wpsn_data      (m_wpsn_data),
      .s_rcmd_valid     (s_rcmd_valid),
      .s_rcmd_ready     (s_rcmd_ready),
      .s_rcmd_data      (s_rcmd_data),
      .m_rdfail_valid   (rdfail_valid),
      .m_rdfail_data    (rdfail_wslot),
      .m_alloc_valid    (alloc_valid),
      .m_alloc_ready    (alloc_ready),
      .m_alloc_data     (alloc_data),
      .s_alloc_rsp_valid(alloc_rsp_valid),
      .s_alloc_rsp_data (alloc_rsp_data),
      .m_dfree_valid    (dfree_valid),
      .m_dfree_ready    (dfree_ready),
      .m_dfree_data     (dfree_data),
      .class_room       (class_room)
  );

  dn_pbuf u_pbuf (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (pbuf_init_done),
      .s_prow_valid     (s_prow_valid),
      .s_prow_data      (s_prow_data),
      .s_pbrd_valid     (s_pbrd_valid),
      .s_pbrd_ready     (s_pbrd_ready),
      .s_pbrd_data      (s_pbrd_data),
      .m_pbrd_rsp_valid (m_pbrd_rsp_valid),
      .m_pbrd_rsp_data  (m_pbrd_rsp_data),
      .s_pbfree_valid   (s_pbfree_valid),
      .s_pbfree_data    (s_pbfree_data),
      .s_alloc_valid    (alloc_valid),
      .s_alloc_ready    (alloc_ready),
      .s_alloc_data     (alloc_data),
      .m_alloc_rsp_valid(alloc_rsp_valid),
      .m_alloc_rsp_data (alloc_rsp_data),
      .s_dfree_valid    (dfree_valid),
      .s_dfree_ready    (dfree_ready),
      .s_dfree_data     (dfree_data),
      .class_room       (class_room)
  );

  // ==========================================================================
  // Common state
  // ==========================================================================
  dn_rand rng;
  longint cycle;
  int     errors;
  int     stall_percent;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic fail(input string text);
    errors++;
    if (errors < 200) $error("cycle %0d: %s", cycle, text);
  endtask

  // A stalled scheduler ends the run here rather than at the wall-clock
  // limit. A full run of every phase takes about 1.2 million cycles.
  localparam longint unsigned WATCHDOG_CYCLES = 5_000_000;

  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL: sched unit test, no end after %0d cycles", cycle);
    end
  end

  // The first phase with errors ends the run, because the later phases only
  // wait on what it left stuck.
  task automatic end_phase(input string phase);
    if (errors != 0) begin
      $display("FAIL: sched unit test, %0d errors by the end of %s at cycle %0d", errors, phase,
               cycle);
      $finish;
    end
  endtask

  function automatic byte unsigned host_byte(longint unsigned address);
    return byte'(address ^ (address >> 8) ^ (address >> 16) ^ 8'h5a);
  endfunction

  // ==========================================================================
  // QPs and WQEs
  // ==========================================================================
  typedef struct {
    int     op;
    int     flags;
    int     num_sge;
    longint addr[4];
    int     len[4];
    int     key[4];
    longint raddr;
    int     total;
    int     index;
    int     wslot;
    longint posted;
  } wqe_t;

  typedef struct {
    bit active;
    int qpn;
    int cls;
    int pmtu;
    int max_rd;
    int first_psn;
    int psn;
    int index;
    int wqe_pos;
    int offset;
    int ack_count;
    int sent_psn;
    int range_psn;
  } qp_t;

  qp_t  qps         [MAX_QP];
  wqe_t posts       [MAX_QP] [$];
  wqe_t slot_wqe    [WSLOTS];
  bit   slot_busy   [WSLOTS];
  bit   slot_retired[WSLOTS];
  int   slot_qp     [WSLOTS];
  int   free_slots  [     $];

  function automatic int pmtu_bytes(int code);
    return 1 << (code + 7);
  endfunction

  function automatic int packets_of(wqe_t w, int pmtu_code);
    int pmtu;
    pmtu = pmtu_bytes(pmtu_code);
    if (w.op == `DN_WOP_CMP_SWAP || w.op == `DN_WOP_FETCH_ADD) return 1;
    if (w.total == 0) return 1;
    return (w.total + pmtu - 1) / pmtu;
  endfunction

  // ==========================================================================
  // WQE source
  // ==========================================================================
  typedef struct {
    int qp;
    int wslot;
  } post_t;

  post_t post_queue[$];
  longint post_cycle[WSLOTS];

  task automatic post_wqe(input int q, input wqe_t w);
    int slot;
    slot = free_slots.pop_front();
    w.wslot = slot;
    w.index = qps[q].index;
    qps[q].index++;
    slot_wqe[slot]     = w;
    slot_busy[slot]    = 1;
    slot_retired[slot] = 0;
    slot_qp[slot]      = q;
    posts[q].push_back(w);
    post_queue.push_back('{qp: q, wslot: slot});
  endtask

  always @(posedge clk) begin
    if (rst) begin
      s_wqev_valid <= 1'b0;
    end else begin
      if (s_wqev_valid && s_wqev_ready) begin
        post_cycle[s_wqev_data[`DN_WQEV_WSLOT]] = cycle;
        s_wqev_valid <= 1'b0;
      end
      if ((!s_wqev_valid || s_wqev_ready) && post_queue.size() > 0 && sched_init_done &&
          !rng.percent(
              stall_percent
          )) begin
        post_t p;
        wqe_t  w;
        p = post_queue.pop_front();
        w = slot_wqe[p.wslot];
        s_wqev_valid                <= 1'b1;
        s_wqev_data                 <= '0;
        s_wqev_data[`DN_WQEV_QPN]   <= 14'(qps[p.qp].qpn);
        s_wqev_data[`DN_WQEV_CSLOT] <= 11'(p.qp);
        s_wqev_data[`DN_WQEV_WSLOT] <= 9'(p.wslot);
        s_wqev_data[`DN_WQEV_INDEX] <= 16'(w.index);
        s_wqev_data[`DN_WQEV_OP]    <= 8'(w.op);
        s_wqev_data[`DN_WQEV_FLAGS] <= 3'(w.flags);
        s_wqev_data[`DN_WQEV_CLASS] <= 4'(qps[p.qp].cls);
      end
    end
  end

  // WQE body reads, in order, two cycles
  logic [`DN_WQE_W-1:0] body_pipe [2];
  logic                 body_valid[2];

  function automatic logic [`DN_WQE_W-1:0] body_of(int slot);
    logic [`DN_WQE_W-1:0] body;
    wqe_t w;
    w                     = slot_wqe[slot];
    body                  = '0;
    body[`DN_WQE_OP]      = 8'(w.op);
    body[`DN_WQE_FLAGS]   = 8'(w.flags);
    body[`DN_WQE_NUM_SGE] = 8'(w.num_sge);
    body[`DN_WQE_IMM]     = 32'hc0de0000 + 32'(slot);
    body[`DN_WQE_RADDR]   = w.raddr;
    body[`DN_WQE_RKEY]    = 32'h0000_1100 + 32'(slot);
    for (int s = 0; s < 4; s++) begin
      body[512+128*s+:64]    = w.addr[s];
      body[512+128*s+64+:32] = w.len[s];
      body[512+128*s+96+:32] = w.key[s];
    end
    return body;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      body_valid[0]    <= 1'b0;
      body_valid[1]    <= 1'b0;
      s_swrd_rsp_valid <= 1'b0;
      m_swrd_ready     <= 1'b0;
    end else begin
      m_swrd_ready     <= !rng.percent(stall_percent);
      body_valid[0]    <= m_swrd_valid && m_swrd_ready;
      body_pipe[0]     <= body_of(m_swrd_data);
      body_valid[1]    <= body_valid[0];
      body_pipe[1]     <= body_pipe[0];
      s_swrd_rsp_valid <= body_valid[1];
      s_swrd_rsp_data  <= body_pipe[1];
      if (m_swrd_valid && m_swrd_ready && !slot_busy[m_swrd_data]) begin
        fail($sformatf("body read of free slot %0d", m_swrd_data));
      end
    end
  end

  // WQE slots freed
  int wfrees;

  always @(posedge clk) begin
    if (rst) begin
      m_wfree_ready <= 1'b0;
    end else begin
      m_wfree_ready <= !rng.percent(stall_percent);
      if (m_wfree_valid && m_wfree_ready) begin
        int slot;
        slot = m_wfree_data[`DN_WFREE_WSLOT];
        wfrees++;
        if (!slot_busy[slot] || !slot_retired[slot]) begin
          fail($sformatf("slot %0d freed before it retired", slot));
        end else if (m_wfree_data[`DN_WFREE_QPN] != 14'(qps[slot_qp[slot]].qpn)) begin
          fail($sformatf("slot %0d freed with the wrong QPN", slot));
        end
        slot_busy[slot] = 0;
        free_slots.push_back(slot);
      end
    end
  end

  // ==========================================================================
  // Key, context and DMA stubs
  // ==========================================================================
  typedef struct {
    longint due;
    logic [`DN_KRSP_W-1:0] data;
  } key_rsp_t;

  key_rsp_t key_queue   [$];
  int       miss_key;
  int       misses_left;
  // Like the key cache, a check that misses is answered once its fill
  // returns, and checks that hit pass it.
  int       key_miss_percent;
  int       key_miss_cold;
  // Checks of this key are answered with a host memory error.
  int       host_error_key;
  int       key_miss_latency;
  int       key_checks;
  int       key_misses;
  // next line step of each context and SGE, and the steps answered with a
  // retry, which are sent again
  int       whole_step [int];
  int       whole_retried [int][$];

  always @(posedge clk) begin
    if (rst) begin
      m_skey_ready     <= 1'b0;
      s_skey_rsp_valid <= 1'b0;
      key_queue.delete();
    end else begin
      m_skey_ready     <= !rng.percent(stall_percent);
      s_skey_rsp_valid <= 1'b0;
      if (m_skey_valid && m_skey_ready) begin
        key_rsp_t r;
        longint unsigned va;
        va = m_skey_data[`DN_KREQ_VA];

        // rights asked for: none for a local gather, local write at most for
        // a whole-WQE check, remote read for a READ response
        if (m_skey_data[`DN_KREQ_ACCESS] !=
            (m_skey_data[`DN_KREQ_REMOTE] ? (4'd1 << `DN_ACC_REM_READ) : 4'd0) &&
            !(m_skey_data[`DN_KREQ_TAG] & 16'h0080 &&
              m_skey_data[`DN_KREQ_ACCESS] == (4'd1 << `DN_ACC_LOCAL_WRITE))) begin
          fail($sformatf("key check asks for rights %h, remote %0b",
                         m_skey_data[`DN_KREQ_ACCESS], m_skey_data[`DN_KREQ_REMOTE]));
        end

        // Whole-WQE checks walk each SGE one translation line a step, from
        // step 0 to the step of its last 4 KB page's line. A walk goes on from
        // a retried step.
        if (m_skey_data[`DN_KREQ_TAG] & 16'h0080) begin
          int whole;
          int step;
          int found[$];
          longint unsigned pages;
          whole = int'(m_skey_data[`DN_KREQ_TAG] & 16'h00ff);
          step  = int'(m_skey_data[`DN_KREQ_STEP]);
          pages = ((va % 4096) + longint'(m_skey_data[`DN_KREQ_LEN]) - 1) / 4096;
          if (!m_skey_data[`DN_KREQ_LINE_CHECK]) begin
            fail("whole-WQE check without the line check");
          end else if (longint'(step) > (pages + 15) / 16) begin
            fail($sformatf("whole-WQE check step %0d past the last line of %0d pages", step,
                           pages + 1));
          end else begin
            if (whole_retried.exists(whole)) begin
              found = whole_retried[whole].find_first_index(x) with (x == step);
            end
            if (found.size() != 0) begin
              whole_retried[whole].delete(found[0]);
            end else if (step != 0 &&
                         (!whole_step.exists(whole) || whole_step[whole] != step)) begin
              fail($sformatf("whole-WQE check step %0d out of order", step));
            end
          end
          whole_step[whole] = step + 1;
          if (int'(m_skey_data[`DN_KREQ_KEY]) == miss_key && misses_left > 0) begin
            whole_retried[whole].push_back(step);
          end
        end

        r.data = '0;
        r.data[`DN_KRSP_TAG] = m_skey_data[`DN_KREQ_TAG];
        r.due = cycle + 3;
        key_checks++;
        if (int'(m_skey_data[`DN_KREQ_KEY]) == miss_key && misses_left > 0) begin
          misses_left--;
          r.data[`DN_KRSP_STATUS] = `DN_KS_RETRY;
          r.due = cycle + 200;
        end else if (int'(m_skey_data[`DN_KREQ_KEY]) == host_error_key) begin
          r.data[`DN_KRSP_STATUS] = `DN_KS_HOST_ERR;
        end else begin
          r.data[`DN_KRSP_STATUS]    = `DN_KS_OK;
          r.data[`DN_KRSP_PA]        = va;
          r.data[`DN_KRSP_PAGE_LEFT] = 22'(4096 - (va % 4096));
          if (rng.percent(key_miss_percent)) begin
            key_misses++;
            r.due = cycle + key_miss_latency + rng.below(64);
          end
        end
        key_queue.push_back(r);
      end
      begin
        int pick;
        pick = -1;
        for (int i = 0; i < key_queue.size(); i++) begin
          if (key_queue[i].due <= cycle && (pick < 0 || key_queue[i].due < key_queue[pick].due)) pick = i;
        end
        if (pick >= 0) begin
          s_skey_rsp_valid <= 1'b1;
          s_skey_rsp_data  <= key_queue[pick].data;
          key_queue.delete(pick);
        end
      end
    end
  end

  // connection segments, answered in order four cycles after the request
  typedef struct {
    longint due;
    logic [`DN_CTXREQ_W-1:0] req;
  } sctx_t;

  sctx_t sctx_queue[$];
  int    short_pins;

  always @(posedge clk) begin
    if (rst) begin
      m_sctx_ready     <= 1'b0;
      s_sctx_rsp_valid <= 1'b0;
      sctx_queue.delete();
    end else begin
      m_sctx_ready     <= !rng.percent(stall_percent);
      s_sctx_rsp_valid <= 1'b0;
      if (m_sctx_valid && m_sctx_ready) begin
        sctx_queue.push_back('{due: cycle + 4, req: m_sctx_data});
      end
      if (sctx_queue.size() > 0 && sctx_queue[0].due <= cycle) begin
        int q;
        logic [`DN_QPC_CONN_W-1:0] conn;
        logic [`DN_CTXREQ_W-1:0] sctx_req;
        sctx_req = sctx_queue.pop_front().req;
        q = -1;
        foreach (qps[i]) if (qps[i].active && qps[i].qpn == int'(sctx_req[`DN_CTXREQ_QPN])) q = i;
        conn = '0;
        if (q >= 0) begin
          conn[`DN_QPC_PMTU]        = 3'(qps[q].pmtu);
          conn[`DN_QPC_PD]          = 16'h0042;
          conn[`DN_QPC_MAX_RD_ATOM] = 4'(qps[q].max_rd);
          conn[`DN_QPC_CLASS]       = 3'(qps[q].cls);
          conn[`DN_QPC_SCQN]        = 10'(q);
        end
        s_sctx_rsp_valid                   <= 1'b1;
        s_sctx_rsp_data                    <= '0;
        s_sctx_rsp_data[`DN_CTXRSP_STATUS] <= (q >= 0) ? `DN_CTXS_OK : `DN_CTXS_NO_QP;
        s_sctx_rsp_data[`DN_CTXRSP_QPN]    <= sctx_req[`DN_CTXREQ_QPN];
        s_sctx_rsp_data[`DN_CTXRSP_TAG]    <= sctx_req[`DN_CTXREQ_TAG];
        s_sctx_rsp_data[`DN_CTXRSP_CSLOT]  <= 11'(q);
        s_sctx_rsp_data[`DN_CTXRSP_CONN]   <= conn;
        if (q >= 0 && sctx_req[`DN_CTXREQ_PIN] == `DN_PIN_SHORT) short_pins++;
      end
    end
  end

  // every payload read lands without an error, so no WQE is named failed
  always @(posedge clk) begin
    if (!rst && rdfail_valid) begin
      fail("a failed payload read was named with none failing");
    end
  end

  // payload reads: rows land after the host latency, then the notice
  typedef struct {
    longint due;
    logic [`DN_PRDREQ_W-1:0] req;
  } read_t;

  read_t                    read_queue   [$];
  int                       host_latency;
  int                       reads_issued;
  logic  [`DN_PRDREQ_W-1:0] landing;
  int                       landing_beat;
  bit                       landing_busy;
  // While hold_done is set, landed reads keep their notices, which then go
  // out one a cycle in queue order.
  bit                       hold_done;
  logic  [`DN_PRDREQ_W-1:0] held_done    [$];

  always @(posedge clk) begin
    if (rst) begin
      m_prd_ready     <= 1'b0;
      prd_room        <= '0;
      s_prddone_valid <= 1'b0;
      s_prow_valid    <= 1'b0;
      landing_busy = 0;
      read_queue.delete();
      held_done.delete();
    end else begin
      m_prd_ready     <= !rng.percent(stall_percent);
      for (int c = 0; c <= `DN_NUM_CLASS; c++) prd_room[c] <= !rng.percent(stall_percent);
      s_prddone_valid <= 1'b0;
      s_prow_valid    <= 1'b0;
      if (m_prd_valid && m_prd_ready) begin
        longint unsigned address;
        int beats;
        logic [23:0] user;
        address = m_prd_data[`DN_PRDREQ_ADDR];
        beats   = m_prd_data[`DN_PRDREQ_BEATS];
        reads_issued++;
        user    = m_prd_data[`DN_PRDREQ_USER];
        if (!user[`DN_RDUSER_QPV]) begin
          fail($sformatf("payload read at %h names no owner QP", address));
        end
        if (address % 128 != 0 || beats < 1 || beats > 4 || (address % 512) / 128 + beats > 4) begin
          fail($sformatf(
               "payload read at %h of %0d beats is not within one 512-byte block", address, beats));
        end
        read_queue.push_back('{due: cycle + host_latency, req: m_prd_data});
      end
      if (landing_busy) begin
        longint unsigned address;
        logic [`DN_DATA_W-1:0] row;
        address = landing[`DN_PRDREQ_ADDR] + 128 * landing_beat;
        for (int b = 0; b < 128; b++) row[8*b+:8] = host_byte(address + b);
        s_prow_valid               <= 1'b1;
        s_prow_data[`DN_PROW_ROW]  <= landing[72+10*landing_beat+:10];
        s_prow_data[`DN_PROW_DATA] <= row;
        landing_beat++;
        if (landing_beat == int'(landing[`DN_PRDREQ_BEATS])) begin
          landing_busy = 0;
          if (hold_done || held_done.size() > 0) begin
            held_done.push_back(landing);
          end else begin
            s_prddone_valid                  <= 1'b1;
            s_prddone_data                   <= '0;
            s_prddone_data[`DN_PRDDONE_USER] <= landing[`DN_PRDREQ_USER];
          end
        end
      end else if (read_queue.size() > 0 && read_queue[0].due <= cycle) begin
        read_t r;
        r            = read_queue.pop_front();
        landing      = r.req;
        landing_beat = 0;
        landing_busy = 1;
      end

      // held notices, once let go
      if (!hold_done && held_done.size() > 0) begin
        logic [`DN_PRDREQ_W-1:0] held;
        held = held_done.pop_front();
        s_prddone_valid                  <= 1'b1;
        s_prddone_data                   <= '0;
        s_prddone_data[`DN_PRDDONE_USER] <= held[`DN_PRDREQ_USER];
      end
    end
  end

  // ==========================================================================
  // Reliability stub
  // ==========================================================================
  typedef struct {
    int wslot;
    int index;
    int first;
    int last;
    bit flushed;
  } range_t;

  range_t                  ranges      [MAX_QP] [$];
  int                      range_errors[MAX_QP] [$];
  int                      wpsns;
  logic   [`DN_RCMD_W-1:0] rcmd_queue  [     $];
  bit                      auto_retire;

  always @(posedge clk) begin
    if (rst) begin
      m_wpsn_ready <= 1'b0;
    end else begin
      m_wpsn_ready <= !rng.percent(stall_percent);
      if (m_wpsn_valid && m_wpsn_ready) begin
        int   q;
        int   slot;
        wqe_t w;
        q    = m_wpsn_data[`DN_WPSN_CSLOT];
        slot = m_wpsn_data[`DN_WPSN_WSLOT];
        wpsns++;
        if (q < MAX_QP && m_wpsn_data[`DN_WPSN_ERROR] != 8'd0) begin
          range_errors[q].push_back(int'(m_wpsn_data[`DN_WPSN_ERROR]));
        end
        if (q >= MAX_QP || posts[q].size() == 0) begin
          fail("PSN range for a QP with nothing posted");
        end else begin
          int expect_first;
          w = slot_wqe[slot];
          expect_first = qps[q].range_psn;
          if (m_wpsn_data[`DN_WPSN_INDEX] != 16'(w.index))
            fail($sformatf(
                 "QP %0d PSN range for index %0d out of post order", q, m_wpsn_data[`DN_WPSN_INDEX]
                 ));
          if (m_wpsn_data[`DN_WPSN_FLUSHED]) begin
            ranges[q].push_back('{wslot: slot, index: w.index, first: expect_first,
                                last: (expect_first + (1 << 24) - 1) % (1 << 24), flushed: 1});
          end else begin
            int n;
            n = (w.op == `DN_WOP_READ) ?
                ((w.total == 0) ? 1 : (w.total + pmtu_bytes(qps[q].pmtu) - 1) /
                 pmtu_bytes(qps[q].pmtu)) : packets_of(w, qps[q].pmtu);
            if (int'(m_wpsn_data[`DN_WPSN_FIRST_PSN]) != expect_first ||
                int'(m_wpsn_data[`DN_WPSN_LAST_PSN]) != (expect_first + n - 1) % (1 << 24)) begin
              fail($sformatf(
                   "QP %0d slot %0d range %0d..%0d, model %0d..%0d",
                   q,
                   slot,
                   m_wpsn_data[`DN_WPSN_FIRST_PSN],
                   m_wpsn_data[`DN_WPSN_LAST_PSN],
                   expect_first,
                   (expect_first + n - 1) % (1 << 24)
                   ));
            end
            qps[q].range_psn = (expect_first + n) % (1 << 24);
            ranges[q].push_back('{wslot: slot, index: w.index,
                                first: int'(m_wpsn_data[`DN_WPSN_FIRST_PSN]),
                                last: int'(m_wpsn_data[`DN_WPSN_LAST_PSN]), flushed: 0});
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s_rcmd_valid <= 1'b0;
    end else begin
      if (s_rcmd_valid && s_rcmd_ready) begin
        s_rcmd_valid <= 1'b0;
      end
      if ((!s_rcmd_valid || s_rcmd_ready) && rcmd_queue.size() > 0) begin
        s_rcmd_valid <= 1'b1;
        s_rcmd_data  <= rcmd_queue.pop_front();
      end
    end
  end

  function automatic logic [`DN_RCMD_W-1:0] make_rcmd(int kind, int q, int psn, int slot);
    logic [`DN_RCMD_W-1:0] value;
    value                 = '0;
    value[`DN_RCMD_KIND]  = 3'(kind);
    value[`DN_RCMD_QPN]   = 14'(qps[q].qpn);
    value[`DN_RCMD_CSLOT] = 11'(q);
    value[`DN_RCMD_PSN]   = 24'(psn);
    value[`DN_RCMD_WSLOT] = 9'(slot);
    return value;
  endfunction

  // ==========================================================================
  // Builder stub and packet checker
  // ==========================================================================
  // Each descriptor is checked against the model's own segmentation of the
  // posted WQEs, then its rows are read back and compared with host memory.
  typedef struct {
    logic [`DN_PKT_W-1:0] desc;
    int q;
    longint host[4];
  } job_t;

  job_t   build_queue  [     $];
  longint class_bytes  [     9];
  int     packets;
  int     pace_milli;
  longint pace_credit;
  longint first_byte   [WSLOTS];
  bit     measure;
  int     checked_rows;
  int     taken_class  [     $];

  function automatic int expected_opcode(int op, bit first, bit last);
    case (op)
      `DN_WOP_SEND:
      return first && last ? `DN_OP_SEND_ONLY : first ? `DN_OP_SEND_FIRST : last ? `DN_OP_SEND_LAST : `DN_OP_SEND_MIDDLE;
      `DN_WOP_SEND_IMM:
      return first && last ? `DN_OP_SEND_ONLY_IMM : first ? `DN_OP_SEND_FIRST : last ? `DN_OP_SEND_LAST_IMM : `DN_OP_SEND_MIDDLE;
      `DN_WOP_WRITE:
      return first && last ? `DN_OP_WRITE_ONLY : first ? `DN_OP_WRITE_FIRST : last ? `DN_OP_WRITE_LAST : `DN_OP_WRITE_MIDDLE;
      `DN_WOP_WRITE_IMM:
      return first && last ? `DN_OP_WRITE_ONLY_IMM : first ? `DN_OP_WRITE_FIRST : last ? `DN_OP_WRITE_LAST_IMM : `DN_OP_WRITE_MIDDLE;
      `DN_WOP_READ: return `DN_OP_READ_REQ;
      `DN_WOP_CMP_SWAP: return `DN_OP_CMP_SWAP;
      default: return `DN_OP_FETCH_ADD;
    endcase
  endfunction

  // host address of a message byte
  function automatic longint host_of(wqe_t w, int offset);
    int left;
    left = offset;
    for (int s = 0; s < w.num_sge; s++) begin
      if (left < w.len[s]) return w.addr[s] + left;
      left -= w.len[s];
    end
    return -1;
  endfunction

  typedef struct {
    int     psn;
    int     opcode;
    int     len;
    longint at;
  } seen_t;

  bit    relaxed[MAX_QP];
  seen_t seen   [MAX_QP] [$];

  task automatic check_packet(input logic [`DN_PKT_W-1:0] desc, output int q_out);
    int   q;
    wqe_t w;
    int   pmtu;
    int   pay;
    bit   first;
    bit   last;
    int   psn;
    q = desc[`DN_PKT_CSLOT];
    q_out = q;
    if (q >= MAX_QP || !qps[q].active) begin
      fail("packet for an unknown QP");
      return;
    end
    if (relaxed[q]) begin
      seen[q].push_back('{psn: int'(desc[`DN_PKT_PSN]), opcode: int'(desc[`DN_PKT_OPCODE]),
                        len: int'(desc[`DN_PKT_PAYLOAD_LEN]), at: cycle});
      return;
    end
    // skip flushed WQEs, which send nothing
    while (qps[q].wqe_pos < posts[q].size() && posts[q][qps[q].wqe_pos].op < 0) qps[q].wqe_pos++;
    if (qps[q].wqe_pos >= posts[q].size()) begin
      fail($sformatf("QP %0d sent a packet with no WQE left", q));
      return;
    end
    w    = posts[q][qps[q].wqe_pos];
    pmtu = pmtu_bytes(qps[q].pmtu);
    psn  = qps[q].psn;
    first = qps[q].offset == 0;
    if (w.op == `DN_WOP_READ || w.op == `DN_WOP_CMP_SWAP || w.op == `DN_WOP_FETCH_ADD) begin
      pay  = 0;
      last = 1;
    end else begin
      pay  = (w.total - qps[q].offset > pmtu) ? pmtu : w.total - qps[q].offset;
      last = (w.total - qps[q].offset <= pmtu);
    end
    if (int'(desc[`DN_PKT_PSN]) != psn)
      fail($sformatf("QP %0d PSN %0d, model %0d", q, desc[`DN_PKT_PSN], psn));
    if (int'(desc[`DN_PKT_OPCODE]) != expected_opcode(w.op, first, last))
      fail($sformatf(
           "QP %0d PSN %0d opcode %h, model %h",
           q,
           psn,
           desc[`DN_PKT_OPCODE],
           expected_opcode(
               w.op, first, last
           )
           ));
    if (int'(desc[`DN_PKT_PAYLOAD_LEN]) != pay)
      fail($sformatf("QP %0d PSN %0d payload %0d, model %0d", q, psn, desc[`DN_PKT_PAYLOAD_LEN], pay
           ));
    if (int'(desc[`DN_PKT_CLASS]) != qps[q].cls) fail("packet in the wrong class");
    if (last && !desc[`DN_PKT_ACKREQ]) fail("last packet without an acknowledge request");
    if (w.op == `DN_WOP_READ) begin
      if (desc[`DN_PKT_DMALEN] != 32'(w.total - qps[q].offset) || desc[`DN_PKT_RADDR] != w.raddr + qps[q].offset)
        fail("READ request length or address wrong");
    end
    if ((w.op == `DN_WOP_WRITE || w.op == `DN_WOP_WRITE_IMM) && first) begin
      if (desc[`DN_PKT_DMALEN] != 32'(w.total) || desc[`DN_PKT_RADDR] != w.raddr)
        fail("WRITE RETH wrong");
    end
    // advance the model
    if (w.op == `DN_WOP_READ) begin
      qps[q].psn = (psn + ((w.total - qps[q].offset == 0) ? 1 : (w.total - qps[q].offset + pmtu - 1) / pmtu)) % (1 << 24);
    end else begin
      qps[q].psn = (psn + 1) % (1 << 24);
    end
    qps[q].sent_psn = psn;
    if (last) begin
      qps[q].wqe_pos++;
      qps[q].offset = 0;
    end else begin
      qps[q].offset += pay;
    end
  endtask

  // expected host address of each piece byte comes from the model offset
  // captured before the packet advanced it
  task automatic start_build(input logic [`DN_PKT_W-1:0] desc);
    job_t j;
    int   q;
    int   offset_before;
    wqe_t w;
    q = desc[`DN_PKT_CSLOT];
    j.desc = desc;
    j.q = q;
    if (desc[`DN_PKT_CLASS] == `DN_CLASS_RESP) begin
      check_response(desc, j);
      build_queue.push_back(j);
      return;
    end
    offset_before = -1;
    for (int p = 0; p < 4; p++) j.host[p] = -1;
    if (q < MAX_QP && qps[q].active && !relaxed[q]) begin
      while (qps[q].wqe_pos < posts[q].size() && posts[q][qps[q].wqe_pos].op < 0) qps[q].wqe_pos++;
      if (qps[q].wqe_pos < posts[q].size()) begin
        w = posts[q][qps[q].wqe_pos];
        offset_before = qps[q].offset;
        if (first_byte[w.wslot] < 0) first_byte[w.wslot] = cycle;
        for (int p = 0; p < 4; p++) j.host[p] = -1;
        if (w.op != `DN_WOP_READ && w.op != `DN_WOP_CMP_SWAP && w.op != `DN_WOP_FETCH_ADD) begin
          int done;
          done = 0;
          for (int p = 0; p < int'(desc[`DN_PKT_NUM_PIECES]); p++) begin
            logic [`DN_PKT_PIECE_W-1:0] piece;
            piece = desc[400+p*`DN_PKT_PIECE_W+:`DN_PKT_PIECE_W];
            j.host[p] = host_of(w, offset_before + done);
            done += int'(piece[`DN_PIECE_LEN]);
          end
        end
      end
    end
    check_packet(desc, q);
    build_queue.push_back(j);
  endtask

  // ==========================================================================
  // Responder stub and response model
  // ==========================================================================
  typedef struct {
    int     q;
    int     kind;
    int     psn;
    int     aeth;
    longint va;
    int     rkey;
    int     len;
    int     rre;
    longint result;
    bit     missing;
  } rjob_t;

  typedef struct {
    int     opcode;
    int     psn;
    int     aeth;
    bit     has_aeth;
    int     len;
    longint va;
    longint result;
    bit     last;
  } rpkt_t;

  rjob_t rjob_queue  [$];
  rjob_t rjob_open   [MAX_QP] [$];
  rpkt_t rpkt_expect [MAX_QP] [$];
  int    rjobs_done;
  int    rpkts_seen;
  int    rdone_pending_q [$];
  logic [`DN_RJDONE_W-1:0] rdone_pending_data [$];

  function automatic int resp_qpn(int q);
    return 100 + 7 * q;
  endfunction

  // packets a job must give, from the job alone
  task automatic expect_response(input rjob_t j);
    int pmtu;
    int done;
    int n;
    rpkt_t p;
    if (j.missing) return;
    pmtu = pmtu_bytes(qps[j.q].pmtu);
    p = '{default: 0};
    if (j.kind != `DN_RSPK_READ) begin
      p.opcode   = (j.kind == `DN_RSPK_ATOMIC) ? `DN_OP_ATOMIC_ACK : `DN_OP_ACK;
      p.psn      = j.psn;
      p.aeth     = j.aeth;
      p.has_aeth = 1;
      p.result   = j.result;
      p.last     = 1;
      rpkt_expect[j.q].push_back(p);
      return;
    end
    done = 0;
    n    = 0;
    do begin
      int  pay;
      bit  first;
      bit  last;
      pay   = (j.len - done > pmtu) ? pmtu : j.len - done;
      first = (done == 0);
      last  = (j.len - done <= pmtu);
      p.opcode   = (first && last) ? `DN_OP_READ_RESP_ONLY : first ? `DN_OP_READ_RESP_FIRST :
                   last ? `DN_OP_READ_RESP_LAST : `DN_OP_READ_RESP_MIDDLE;
      p.psn      = (j.psn + n) % (1 << 24);
      p.aeth     = j.aeth;
      p.has_aeth = first || last;
      p.len      = pay;
      p.va       = j.va + done;
      p.last     = last;
      rpkt_expect[j.q].push_back(p);
      done += pay;
      n++;
    end while (done < j.len);
  endtask

  task automatic check_response(input logic [`DN_PKT_W-1:0] desc, inout job_t j);
    int q;
    rpkt_t p;
    q = desc[`DN_PKT_CSLOT];
    rpkts_seen++;
    if (q >= MAX_QP || rpkt_expect[q].size() == 0) begin
      fail($sformatf("response packet for slot %0d that no job asked for", q));
      return;
    end
    p = rpkt_expect[q].pop_front();
    if (int'(desc[`DN_PKT_QPN]) != resp_qpn(q)) fail("response packet with the wrong QPN");
    if (int'(desc[`DN_PKT_OPCODE]) != p.opcode)
      fail($sformatf("response QP %0d PSN %0d opcode %h, model %h", q, p.psn, desc[`DN_PKT_OPCODE], p.opcode));
    if (int'(desc[`DN_PKT_PSN]) != p.psn)
      fail($sformatf("response QP %0d PSN %0d, model %0d", q, desc[`DN_PKT_PSN], p.psn));
    if (int'(desc[`DN_PKT_PAYLOAD_LEN]) != p.len)
      fail($sformatf("response QP %0d PSN %0d payload %0d, model %0d", q, p.psn, desc[`DN_PKT_PAYLOAD_LEN], p.len));
    if (p.has_aeth && int'(desc[`DN_PKT_AETH]) != p.aeth)
      fail($sformatf("response QP %0d PSN %0d AETH %h, model %h", q, p.psn, desc[`DN_PKT_AETH], p.aeth));
    if (p.opcode == `DN_OP_ATOMIC_ACK && desc[`DN_PKT_ATOMIC_SWAP] != 64'(p.result))
      fail("atomic acknowledge with the wrong original value");
    if (p.len > 0) begin
      logic [`DN_PKT_PIECE_W-1:0] piece;
      piece = desc[400+:`DN_PKT_PIECE_W];
      if (desc[`DN_PKT_NUM_PIECES] != 3'd1 || int'(piece[`DN_PIECE_LEN]) != p.len)
        fail("READ response piece wrong");
    end
    for (int k = 0; k < 4; k++) j.host[k] = -1;
    j.host[0] = p.va;
  endtask

  // The responder offers a QP's next job only after the last one is done.
  always @(posedge clk) begin
    if (rst) begin
      s_rjob_valid <= 1'b0;
      rjob_queue.delete();
      rdone_pending_q.delete();
      rdone_pending_data.delete();
    end else begin
      // a notice is checked a cycle later, once its packet has been seen
      while (rdone_pending_q.size() > 0) begin
        int q;
        rjob_t j;
        logic [`DN_RJDONE_W-1:0] d;
        q = rdone_pending_q.pop_front();
        d = rdone_pending_data.pop_front();
        if (q < 0 || rjob_open[q].size() == 0) begin
          fail($sformatf("response done for QPN %0d with no job open", d[`DN_RJDONE_QPN]));
        end else begin
          j = rjob_open[q].pop_front();
          if (int'(d[`DN_RJDONE_RRE_INDEX]) != j.rre || !d[`DN_RJDONE_LAST])
            fail("response done with the wrong ring index or without last");
          if (!j.missing && rpkt_expect[q].size() != 0)
            fail($sformatf("QP %0d job done with %0d packets still to come", q, rpkt_expect[q].size()));
          rjobs_done++;
        end
      end
      if (m_rjdone_valid) begin
        int q;
        q = -1;
        for (int k = 0; k < MAX_QP; k++) if (resp_qpn(k) == int'(m_rjdone_data[`DN_RJDONE_QPN])) q = k;
        rdone_pending_q.push_back(q);
        rdone_pending_data.push_back(m_rjdone_data);
      end
      if (s_rjob_valid && s_rjob_ready) begin
        s_rjob_valid <= 1'b0;
      end else if (!s_rjob_valid) begin
        for (int k = 0; k < rjob_queue.size(); k++) begin
          rjob_t j;
          j = rjob_queue[k];
          if (rjob_open[j.q].size() == 0) begin
            logic [`DN_RJOB_W-1:0] d;
            d = '0;
            d[`DN_RJOB_QPN]       = 14'(resp_qpn(j.q));
            d[`DN_RJOB_CSLOT]     = 11'(j.q ^ 5);
            d[`DN_RJOB_KIND]      = 3'(j.kind);
            d[`DN_RJOB_PSN]       = 24'(j.psn);
            d[`DN_RJOB_AETH]      = 32'(j.aeth);
            d[`DN_RJOB_VA]        = 64'(j.va);
            d[`DN_RJOB_RKEY]      = 32'(j.rkey);
            d[`DN_RJOB_LEN]       = 32'(j.len);
            d[`DN_RJOB_RRE_INDEX] = 4'(j.rre);
            d[`DN_RJOB_RESULT]    = 64'(j.result);
            s_rjob_valid <= 1'b1;
            s_rjob_data  <= d;
            rjob_open[j.q].push_back(j);
            expect_response(j);
            rjob_queue.delete(k);
            break;
          end
        end
      end
    end
  end

  task automatic post_rjob(input int q, input int kind, input int psn, input int len,
                           input longint va, input bit missing);
    rjob_t j;
    j.q       = q;
    j.kind    = kind;
    j.psn     = psn;
    j.aeth    = (kind == `DN_RSPK_NAK) ? {3'b011, 5'd0, 24'(psn + 7)} :
                (kind == `DN_RSPK_RNR) ? {3'b001, 5'd12, 24'(psn + 3)} :
                {3'b000, 5'h1f, 24'(psn + 1)};
    j.va      = va;
    j.rkey    = 32'h3300 + q;
    j.len     = len;
    j.rre     = psn % 16;
    j.result  = {32'hfeed0000 + q, 32'(psn)};
    j.missing = missing;
    rjob_queue.push_back(j);
  endtask

  // descriptor intake, paced when a line rate is set
  always @(posedge clk) begin
    if (rst) begin
      m_pkt_ready <= 1'b0;
      pace_credit = 0;
    end else begin
      if (pace_milli > 0) begin
        if (pace_credit < 8000 * 1000) pace_credit += pace_milli;
      end
      if (m_pkt_valid && m_pkt_ready) begin
        longint frame;
        frame = longint'(m_pkt_data[`DN_PKT_PAYLOAD_LEN]) + 64;
        packets++;
        if (measure) class_bytes[m_pkt_data[`DN_PKT_CLASS]] += frame;
        if (taken_class.size() < 16) taken_class.push_back(int'(m_pkt_data[`DN_PKT_CLASS]));
        if (pace_milli > 0) pace_credit -= frame * 1000;
        start_build(m_pkt_data);
      end
      m_pkt_ready <= (pace_milli > 0) ? (pace_credit > 0) : !rng.percent(stall_percent);
    end
  end

  // row reads of each packet, then the cells go back
  // Rows of the next packet are read while the answers for the last one are
  // still out, so a one-row packet takes one cycle and the stub keeps up with
  // the builder's rate of one packet every two cycles.
  typedef struct {
    int   row;
    int   total;
    job_t job;
  } row_t;

  int   row_job_busy;
  job_t row_job;
  int   row_index;
  int   row_total;
  row_t expect_row   [$];
  int   free_index;
  int   free_total;

  always @(posedge clk) begin
    if (rst) begin
      s_pbrd_valid <= 1'b0;
      row_job_busy = 0;
      build_queue.delete();
      expect_row.delete();
    end else begin
      s_pbrd_valid <= 1'b0;
      if (row_job_busy == 0 && build_queue.size() > 0) begin
        row_job   = build_queue.pop_front();
        row_index = 0;
        row_total = 0;
        for (int p = 0; p < int'(row_job.desc[`DN_PKT_NUM_PIECES]); p++) begin
          logic [`DN_PKT_PIECE_W-1:0] piece;
          int end_row;
          piece = row_job.desc[400+p*`DN_PKT_PIECE_W+:`DN_PKT_PIECE_W];
          end_row = int'(piece[`DN_PIECE_ROW]) + (int'(piece[`DN_PIECE_OFFSET]) + int'(piece[`DN_PIECE_LEN]) + 127) / 128;
          if (end_row > row_total) row_total = end_row;
        end
        free_index = 0;
        free_total = row_job.desc[`DN_PKT_NUM_CELLS];
        if (row_total > 2 * free_total) fail("pieces reach past the packet's cells");
        row_job_busy = 1;
      end
      if (row_job_busy == 1) begin
        if (row_index < row_total) begin
          int cell_number;
          cell_number = row_job.desc[504+9*(row_index/2)+:9];
          s_pbrd_valid <= 1'b1;
          s_pbrd_data  <= 10'({cell_number, 1'b0} + (row_index % 2));
          expect_row.push_back('{row: row_index, total: row_total, job: row_job});
          row_index++;
        end
        if (row_index >= row_total) row_job_busy = 0;
      end
    end
  end

  // a cell goes back as soon as its last row has been read
  always @(posedge clk) begin
    s_pbfree_valid <= 1'b0;
    if (!rst && m_pbrd_rsp_valid) begin
      int   r;
      row_t e;
      job_t done_job;
      e        = expect_row.pop_front();
      r        = e.row;
      done_job = e.job;
      checked_rows++;
      if (r % 2 == 1 || r == e.total - 1) begin
        s_pbfree_valid <= 1'b1;
        s_pbfree_data  <= done_job.desc[504+9*(r/2)+:9];
      end
      for (int p = 0; p < int'(done_job.desc[`DN_PKT_NUM_PIECES]); p++) begin
        logic [`DN_PKT_PIECE_W-1:0] piece;
        int start;
        int length;
        piece  = done_job.desc[400+p*`DN_PKT_PIECE_W+:`DN_PKT_PIECE_W];
        start  = int'(piece[`DN_PIECE_ROW]) * 128 + int'(piece[`DN_PIECE_OFFSET]);
        length = piece[`DN_PIECE_LEN];
        for (int b = 0; b < 128; b++) begin
          int position;
          position = r * 128 + b;
          if (position >= start && position < start + length && done_job.host[p] >= 0) begin
            if (m_pbrd_rsp_data[8*b+:8] !== host_byte(done_job.host[p] + position - start)) begin
              fail($sformatf(
                   "QP %0d PSN %0d piece %0d byte %0d wrong",
                   done_job.q,
                   done_job.desc[`DN_PKT_PSN],
                   p,
                   position - start
                   ));
              break;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Retirement
  // ==========================================================================
  // Once a WQE's last packet has left, it is acknowledged and retired in post
  // order, and a READ or atomic returns its credit.
  always @(posedge clk) begin
    if (!rst && auto_retire) begin
      for (int q = 0; q < MAX_QP; q++) begin
        if (qps[q].active && !relaxed[q] && ranges[q].size() > 0) begin
          range_t r;
          wqe_t   w;
          r = ranges[q][0];
          w = slot_wqe[r.wslot];
          if (r.flushed || (r.index < qps[q].wqe_pos)) begin
            void'(ranges[q].pop_front());
            slot_retired[r.wslot] = 1;
            if (!r.flushed) begin
              rcmd_queue.push_back(make_rcmd(
                                   `DN_RCMDK_ACK_ADVANCE, q, (r.last + 1) % (1 << 24), r.wslot));
            end
            rcmd_queue.push_back(make_rcmd(`DN_RCMDK_RETIRE, q, 0, r.wslot));
            if (w.op == `DN_WOP_READ || w.op == `DN_WOP_CMP_SWAP || w.op == `DN_WOP_FETCH_ADD) begin
              rcmd_queue.push_back(make_rcmd(`DN_RCMDK_CREDIT, q, 0, r.wslot));
            end
            break;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  function automatic logic [`DN_CFG_W-1:0] make_cfg(int w0, int w1, int w2, int w3);
    logic [`DN_CFG_W-1:0] value;
    value = '0;
    value[`DN_CFG_QP_CELL_CAP] = `DN_DEF_QP_CELL_CAP;
    value[`DN_CFG_PASS_LIMIT] = 8'd4;
    value[`DN_CFG_ACK_REQ_INTV] = 8'd16;
    value[`DN_CFG_RESP_SHARE] = 8'd128;
    value[`DN_CFG_STAGE_LIMIT] = 16'd1024;
    for (int c = 0; c < 8; c++) value[816+10*c+:10] = 10'd192;
    value[624+:16] = 16'(w0);
    value[640+:16] = 16'(w1);
    value[656+:16] = 16'(w2);
    value[672+:16] = 16'(w3);
    for (int c = 4; c < 8; c++) value[624+16*c+:16] = 16'd4096;
    return value;
  endfunction

  task automatic setup_qp(input int q, input int cls, input int pmtu, input int first_psn);
    qps[q].active    = 1;
    qps[q].qpn       = 100 + 7 * q;
    qps[q].cls       = cls;
    qps[q].pmtu      = pmtu;
    qps[q].max_rd    = 4;
    qps[q].first_psn = first_psn;
    qps[q].psn       = first_psn;
    qps[q].range_psn = first_psn;
    qps[q].index     = 0;
    qps[q].wqe_pos   = 0;
    qps[q].offset    = 0;
    posts[q].delete();
    ranges[q].delete();
    range_errors[q].delete();
    // context fill with the first send PSN
    @(posedge clk);
    s_dynfill_valid                   <= 1'b1;
    s_dynfill_data                    <= '0;
    s_dynfill_data[`DN_DYNFILL_CSLOT] <= 11'(q);
    s_dynfill_data[11+:24]            <= 24'(first_psn);
    @(posedge clk);
    s_dynfill_valid <= 1'b0;
  endtask

  function automatic wqe_t make_wqe(int op, int total, int sges, bit aligned);
    wqe_t w;
    int   left;
    w.op      = op;
    w.flags   = 1;
    w.num_sge = sges;
    w.total   = total;
    w.raddr   = 64'h7000_0000_0000 + 64'(rng.below(1 << 20)) * 64;
    w.posted  = cycle;
    left      = total;
    for (int s = 0; s < 4; s++) begin
      w.addr[s] = 0;
      w.len[s]  = 0;
      w.key[s]  = 32'h0000_2200 + s;
    end
    for (int s = 0; s < sges; s++) begin
      w.addr[s] = 64'h1_0000_0000 + 64'(rng.below(1 << 24)) * (aligned ? 4096 : 1);
      w.len[s]  = (s == sges - 1) ? left : rng.below(left + 1);
      left -= w.len[s];
    end
    return w;
  endfunction

  // Largest number of cell rows any packet of the message takes. A packet's
  // pieces each start on a new row, so misaligned SGEs can need more rows
  // than the payload alone.
  function automatic int max_rows(wqe_t w, int pmtu_code);
    int pmtu;
    int most;
    pmtu = pmtu_bytes(pmtu_code);
    most = 0;
    if (w.op == `DN_WOP_READ || w.op == `DN_WOP_CMP_SWAP || w.op == `DN_WOP_FETCH_ADD) return 0;
    for (int start = 0; start < w.total; start += pmtu) begin
      int rows;
      int done;
      int pay;
      pay  = (w.total - start > pmtu) ? pmtu : w.total - start;
      rows = 0;
      done = 0;
      while (done < pay) begin
        int position;
        int sge;
        int left;
        longint address;
        int take;
        position = start + done;
        sge = 0;
        left = position;
        while (left >= w.len[sge]) begin
          left -= w.len[sge];
          sge++;
        end
        address = w.addr[sge] + left;
        take = w.len[sge] - left;
        if (take > pay - done) take = pay - done;
        rows += (int'(address % 128) + take + 127) / 128;
        done += take;
      end
      if (rows > most) most = rows;
    end
    return most;
  endfunction

  task automatic wait_idle(input int limit);
    int waited;
    waited = 0;
    while (waited < limit) begin
      bit busy;
      busy = post_queue.size() > 0 || build_queue.size() > 0 || row_job_busy != 0 || expect_row.size() > 0 ||
             rcmd_queue.size() > 0;
      for (int q = 0; q < MAX_QP; q++) begin
        if (qps[q].active && !relaxed[q] && qps[q].wqe_pos < posts[q].size()) busy = 1;
        if (qps[q].active && !relaxed[q] && ranges[q].size() > 0) busy = 1;
      end
      if (!busy) break;
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      for (int q = 0; q < MAX_QP; q++) begin
        if (qps[q].active && !relaxed[q] && (qps[q].wqe_pos < posts[q].size() || ranges[q].size() > 0))
          fail($sformatf(
               "QP %0d stuck with %0d of %0d WQEs sent and %0d unretired",
               q,
               qps[q].wqe_pos,
               posts[q].size(),
               ranges[q].size()
               ));
      end
    end
  endtask

  task automatic do_reset();
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rcmd_queue.delete();
    post_queue.delete();
    free_slots.delete();
    for (int s = 0; s < WSLOTS; s++) begin
      free_slots.push_back(s);
      slot_busy[s]  = 0;
      first_byte[s] = -1;
    end
    for (int q = 0; q < MAX_QP; q++) begin
      qps[q].active = 0;
      relaxed[q]    = 0;
      posts[q].delete();
      ranges[q].delete();
      seen[q].delete();
    end
    key_miss_percent = 0;
    hold_done = 0;
    taken_class.delete();
    rst = 1'b0;
    while (!(sched_init_done && pbuf_init_done)) @(posedge clk);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_basic(input int qp_count, input int messages);
    int q;
    do_reset();
    key_miss_percent = key_miss_cold;
    stall_percent = 20;
    host_latency  = 40;
    pace_milli    = 0;
    auto_retire   = 1;
    for (q = 0; q < qp_count; q++) setup_qp(q, q % 4, `DN_PMTU_1024 + (q % 3), rng.below(1 << 24));
    for (int m = 0; m < messages; m++) begin
      int   op;
      int   total;
      wqe_t w;
      q = rng.below(qp_count);
      case (rng.below(
          6
      ))
        0: op = `DN_WOP_SEND;
        1: op = `DN_WOP_SEND_IMM;
        2: op = `DN_WOP_WRITE;
        3: op = `DN_WOP_WRITE_IMM;
        4: op = `DN_WOP_READ;
        default: op = rng.percent(50) ? `DN_WOP_CMP_SWAP : `DN_WOP_FETCH_ADD;
      endcase
      total = rng.percent(20) ? rng.below(64) : rng.below(10000);
      if (op == `DN_WOP_CMP_SWAP || op == `DN_WOP_FETCH_ADD) total = 8;
      w = make_wqe(op, total,
                   (op == `DN_WOP_CMP_SWAP || op == `DN_WOP_FETCH_ADD) ? 1 : rng.range(1, 4), 0);
      while (max_rows(
          w, qps[q].pmtu
      ) > 2 * `DN_PKT_MAX_CELLS) begin
        w = make_wqe(op, total, rng.range(1, 4), 0);
      end
      while (free_slots.size() < 8) @(posedge clk);
      post_wqe(q, w);
      repeat (rng.below(30)) @(posedge clk);
    end
    wait_idle(400000);
    repeat (500) @(posedge clk);
    if (wfrees != messages) fail($sformatf("%0d of %0d WQE slots freed", wfrees, messages));
    // the send PSN comes back on a gather, three cycles later
    for (q = 0; q < qp_count; q++) begin
      @(posedge clk);
      s_dyngather_valid <= 1'b1;
      s_dyngather_data  <= 11'(q);
      @(posedge clk);
      s_dyngather_valid <= 1'b0;
      repeat (2) @(posedge clk);
      #1;
      if (int'(m_gather_data[`DN_DYN_SQ_PSN]) != qps[q].psn) begin
        fail($sformatf(
             "gather of QP %0d gave send PSN %0d, model %0d",
             q,
             m_gather_data[`DN_DYN_SQ_PSN],
             qps[q].psn
             ));
      end
    end
    $display(
        "basic: %0d QPs, %0d messages, %0d packets, %0d rows checked, %0d reads, %0d slots freed",
        qp_count, messages, packets, checked_rows, reads_issued, wfrees);
  endtask

  // Fills in every cycle while gathers hold the state RAM's read port, with
  // back-to-back fills of one slot. The context cache cannot hold a fill, so
  // every one must reach the state and each gather must return the fields of
  // the last fill of its slot up to its own cycle.
  task automatic test_fill_blocked(input int cycles);
    localparam int FILL_SLOTS = 8;
    int          psn_of     [FILL_SLOTS];
    int          send_of    [FILL_SLOTS];
    bit          gather_on  [$];
    int          gather_slot[$];
    int          gather_psn [$];
    int          gather_send[$];
    int          fills;
    int          gathers;
    logic [511:0] dyn;
    do_reset();
    for (int s = 0; s < FILL_SLOTS; s++) begin
      psn_of[s]  = 0;
      send_of[s] = 0;
    end
    fills   = 0;
    gathers = 0;
    for (int c = 0; c < cycles + 3; c++) begin
      @(posedge clk);
      #1;

      // result of the gather driven three cycles ago
      if (gather_on.size() == 3) begin
        if (gather_on[0] && (int'(m_gather_data[`DN_DYN_SQ_PSN]) != gather_psn[0] ||
                             int'(m_gather_data[`DN_DYN_SQ_SEND]) != gather_send[0])) begin
          fail($sformatf("blocked fills: gather of slot %0d gave PSN %0d send %0d, model %0d %0d",
                         gather_slot[0], m_gather_data[`DN_DYN_SQ_PSN],
                         m_gather_data[`DN_DYN_SQ_SEND], gather_psn[0], gather_send[0]));
        end
        void'(gather_on.pop_front());
        void'(gather_slot.pop_front());
        void'(gather_psn.pop_front());
        void'(gather_send.pop_front());
      end

      // fill and gather for this cycle
      s_dynfill_valid   <= 1'b0;
      s_dyngather_valid <= 1'b0;
      if (c < cycles) begin
        int  fill_slot;
        int  slot;
        bit  gather;
        fill_slot = rng.percent(30) ? 0 : rng.below(FILL_SLOTS);
        if (rng.percent(85)) begin
          psn_of[fill_slot]  = rng.below(1 << 24);
          send_of[fill_slot] = rng.below(1 << 16);
          dyn                = '0;
          dyn[`DN_DYN_SQ_PSN]  = 24'(psn_of[fill_slot]);
          dyn[`DN_DYN_SQ_SEND] = 16'(send_of[fill_slot]);
          s_dynfill_valid                   <= 1'b1;
          s_dynfill_data                    <= '0;
          s_dynfill_data[`DN_DYNFILL_CSLOT] <= 11'(fill_slot);
          s_dynfill_data[`DN_DYNFILL_DATA]  <= dyn;
          fills++;
        end
        gather = (c % 64) < 48;
        slot   = rng.percent(50) ? fill_slot : rng.below(FILL_SLOTS);
        if (gather) begin
          s_dyngather_valid <= 1'b1;
          s_dyngather_data  <= 11'(slot);
          gathers++;
        end
        gather_on.push_back(gather);
        gather_slot.push_back(slot);
        gather_psn.push_back(psn_of[slot]);
        gather_send.push_back(send_of[slot]);
      end else begin
        gather_on.push_back(1'b0);
        gather_slot.push_back(0);
        gather_psn.push_back(0);
        gather_send.push_back(0);
      end
    end

    // every slot holds its last fill once the queue is empty
    repeat (4) @(posedge clk);
    for (int s = 0; s < FILL_SLOTS; s++) begin
      s_dyngather_valid <= 1'b1;
      s_dyngather_data  <= 11'(s);
      @(posedge clk);
      s_dyngather_valid <= 1'b0;
      repeat (2) @(posedge clk);
      #1;
      if (int'(m_gather_data[`DN_DYN_SQ_PSN]) != psn_of[s] ||
          int'(m_gather_data[`DN_DYN_SQ_SEND]) != send_of[s]) begin
        fail($sformatf("blocked fills: slot %0d holds PSN %0d send %0d, model %0d %0d", s,
                       m_gather_data[`DN_DYN_SQ_PSN], m_gather_data[`DN_DYN_SQ_SEND], psn_of[s],
                       send_of[s]));
      end
      @(posedge clk);
    end
    $display("blocked fills: %0d fills and %0d gathers over %0d cycles checked", fills,
             gathers, cycles);
  endtask

  // 4:2:1:1 byte weights, one QP per class, all backlogged
  task automatic test_shares(input int cycles, input int limit0, input int limit1,
                             input int limit2);
    longint total;
    real share[4];
    real target[4];
    do_reset();
    cfg = make_cfg(4 * 4096, 2 * 4096, 4096, 4096);
    cfg[816+:10] = 10'(limit0);
    cfg[826+:10] = 10'(limit1);
    cfg[836+:10] = 10'(limit2);
    cfg[846+:10] = 10'(limit2);
    stall_percent = 0;
    host_latency  = 400;
    pace_milli    = LINE_RATE_MILLI;
    auto_retire   = 1;
    for (int q = 0; q < 4; q++) setup_qp(q, q, `DN_PMTU_4096, 0);
    measure = 0;
    for (int c = 0; c < 9; c++) class_bytes[c] = 0;
    fork
      begin
        for (int n = 0; n < cycles + 20000; n++) begin
          @(posedge clk);
          for (int q = 0; q < 4; q++) begin
            if (posts[q].size() - qps[q].wqe_pos < 3 && free_slots.size() > 16) begin
              post_wqe(q, make_wqe(`DN_WOP_WRITE, 65536, 1, 1));
            end
          end
          if (n == 20000) measure = 1;
        end
      end
    join
    measure = 0;
    total   = class_bytes[0] + class_bytes[1] + class_bytes[2] + class_bytes[3];
    target  = '{4.0 / 8, 2.0 / 8, 1.0 / 8, 1.0 / 8};
    for (int c = 0; c < 4; c++) begin
      share[c] = (total == 0) ? 0.0 : real'(class_bytes[c]) / real'(total);
    end
    $display(
        "shares over %0d cycles, class limits %0d %0d %0d %0d: %0.4f %0.4f %0.4f %0.4f (targets 0.5 0.25 0.125 0.125), %0.2f frame bytes a cycle",
        cycles, limit0, limit1, limit2, limit2, share[0], share[1], share[2], share[3],
        real'(total) / real'(cycles));
    for (int c = 0; c < 4; c++) begin
      if (share[c] < target[c] * 0.97 || share[c] > target[c] * 1.03) begin
        fail($sformatf("class %0d share %0.4f outside 3%% of %0.4f", c, share[c], target[c]));
      end
    end
    auto_retire = 1;
    wait_idle(400000);
  endtask

  // p99 of a list of latencies
  function automatic longint p99(longint values[$]);
    longint sorted[$];
    sorted = values;
    sorted.sort();
    if (sorted.size() == 0) return 0;
    return sorted[(sorted.size()*99)/100-((sorted.size()*99)%100==0?1 : 0)];
  endfunction

  // Small SENDs from one QP, alone or behind 15 QPs streaming 1 MiB WRITEs
  task automatic isolation_run(input bit loaded, input int small_class, output longint latency_p99,
                               output real rate);
    longint latencies   [$];
    int     small_qp;
    int     sends;
    longint start;
    longint bytes_start;
    longint bytes_end;
    do_reset();
    cfg           = make_cfg(4096, 4096, 4096, 4096);
    stall_percent = 0;
    host_latency  = 400;
    pace_milli    = LINE_RATE_MILLI;
    auto_retire   = 1;
    measure       = 1;
    for (int c = 0; c < 9; c++) class_bytes[c] = 0;
    small_qp = 15;
    setup_qp(small_qp, small_class, `DN_PMTU_1024, 0);
    if (loaded) begin
      for (int q = 0; q < 15; q++) setup_qp(q, 0, `DN_PMTU_4096, 0);
    end
    sends = 0;
    start = cycle;
    bytes_start = 0;
    for (int n = 0; n < 70000; n++) begin
      @(posedge clk);
      if (loaded) begin
        for (int q = 0; q < 15; q++) begin
          if (posts[q].size() - qps[q].wqe_pos < 2 && free_slots.size() > 40) begin
            post_wqe(q, make_wqe(`DN_WOP_WRITE, 1 << 20, 1, 1));
          end
        end
      end
      if (n == 20000)
        bytes_start = class_bytes[0] + ((small_class != 0) ? class_bytes[small_class] : 0);
      if (n >= 20000 && n % 500 == 0 && free_slots.size() > 0) begin
        post_wqe(small_qp, make_wqe(`DN_WOP_SEND, 64, 1, 0));
        sends++;
      end
    end
    bytes_end = class_bytes[0] + ((small_class != 0) ? class_bytes[small_class] : 0);
    rate = real'(bytes_end - bytes_start) / 50000.0;
    for (int n = 0; n < posts[small_qp].size(); n++) begin
      int slot;
      slot = posts[small_qp][n].wslot;
      if (n >= 0 && first_byte[slot] >= 0 && post_cycle[slot] > 0)
        latencies.push_back(first_byte[slot] - post_cycle[slot]);
    end
    latency_p99 = p99(latencies);
    measure = 0;
    // drain without waiting for the long WRITEs
    for (int q = 0; q < 15; q++) relaxed[q] = 1;
    wait_idle(20000);
  endtask

  task automatic test_isolation();
    longint idle;
    longint across;
    longint within_p99;
    real    rate_idle;
    real    rate_across;
    real    rate_within;
    isolation_run(0, 1, idle, rate_idle);
    isolation_run(1, 1, across, rate_across);
    isolation_run(1, 0, within_p99, rate_within);
    $display(
        "isolation: small-QP p99 descriptor latency idle %0d, across classes %0d (%0.2fx), within a class %0d (%0.2fx)",
        idle, across, real'(across) / real'(idle), within_p99, real'(within_p99) / real'(idle));
    $display(
        "isolation: frame bytes a cycle across classes %0.2f, within a class %0.2f (line rate 78.125)",
        rate_across, rate_within);
    if (real'(across) > 1.5 * real'(idle)) fail("across-class isolation above 1.5 times idle");
    if (real'(within_p99) > 2.0 * real'(idle)) fail("within-class isolation above 2 times idle");
    if (rate_across < 0.95 * 78.125)
      fail("throughput under 95% of line rate with the small_qp QP across classes");
  endtask

  // 4,096-byte WRITEs across 64 QPs at a 400-cycle host latency
  task automatic test_line_rate();
    longint bytes_start;
    int     checks_start;
    int     misses_start;
    real    rate;
    do_reset();
    key_miss_percent = key_miss_cold;
    cfg           = make_cfg(4096, 4096, 4096, 4096);
    stall_percent = 0;
    host_latency  = 400;
    pace_milli    = LINE_RATE_MILLI;
    auto_retire   = 1;
    measure       = 1;
    for (int c = 0; c < 9; c++) class_bytes[c] = 0;
    for (int q = 0; q < 64; q++) setup_qp(q, 0, `DN_PMTU_4096, 0);
    bytes_start = 0;
    checks_start = key_checks;
    misses_start = key_misses;
    for (int n = 0; n < 120000; n++) begin
      @(posedge clk);
      for (int q = 0; q < 64; q++) begin
        if (posts[q].size() - qps[q].wqe_pos < 2 && free_slots.size() > 8) begin
          post_wqe(q, make_wqe(`DN_WOP_WRITE, 65536, 1, 1));
        end
      end
      if (n == 20000) bytes_start = class_bytes[0];
    end
    rate = real'(class_bytes[0] - bytes_start) / 100000.0;
    measure = 0;
    $display(
        "line rate: 64 QPs of 4,096-byte WRITEs, %0.2f frame bytes a cycle over 100,000 cycles",
        rate);
    $display("line rate: %0d of %0d key checks answered after %0d or more cycles",
             key_misses - misses_start, key_checks - checks_start, key_miss_latency);
    if (rate < 78.0) fail("line rate under 78 frame bytes a cycle");
    wait_idle(100000);
  endtask

  // 64-byte SENDs spread over 64 QPs, packets a cycle with the builder always
  // ready, and 4,096-byte WRITEs from one QP at line rate
  task automatic test_rates();
    int     start_packets;
    longint bytes_start;
    real    small_rate;
    real    one_rate;

    do_reset();
    cfg           = make_cfg(4096, 4096, 4096, 4096);
    stall_percent = 0;
    host_latency  = 400;
    pace_milli    = 0;
    auto_retire   = 1;
    measure       = 1;
    for (int q = 0; q < 64; q++) setup_qp(q, 0, `DN_PMTU_1024, 0);
    start_packets = 0;
    for (int n = 0; n < 25000; n++) begin
      @(posedge clk);
      for (int q = 0; q < 64; q++) begin
        if (posts[q].size() - qps[q].wqe_pos < 4 && free_slots.size() > 8) begin
          post_wqe(q, make_wqe(`DN_WOP_SEND, 64, 1, 0));
        end
      end
      if (n == 5000) start_packets = packets;
    end
    small_rate = real'(packets - start_packets) / 20000.0;
    measure = 0;
    $display("rates: 64 QPs of 64-byte SENDs, %0.3f packets a cycle over 20,000 cycles", small_rate);
    wait_idle(100000);

    do_reset();
    cfg           = make_cfg(4096, 4096, 4096, 4096);
    stall_percent = 0;
    host_latency  = 400;
    pace_milli    = LINE_RATE_MILLI;
    auto_retire   = 1;
    measure       = 1;
    for (int c = 0; c < 9; c++) class_bytes[c] = 0;
    setup_qp(0, 0, `DN_PMTU_4096, 0);
    bytes_start = 0;
    for (int n = 0; n < 45000; n++) begin
      @(posedge clk);
      if (posts[0].size() - qps[0].wqe_pos < 2 && free_slots.size() > 8) begin
        post_wqe(0, make_wqe(`DN_WOP_WRITE, 65536, 1, 1));
      end
      if (n == 5000) bytes_start = class_bytes[0];
    end
    one_rate = real'(class_bytes[0] - bytes_start) / 40000.0;
    measure = 0;
    $display("rates: one QP of 4,096-byte WRITEs, %0.2f frame bytes a cycle over 40,000 cycles",
             one_rate);
    wait_idle(100000);

    if (small_rate < 0.5) fail("64-byte SENDs under one packet every two cycles");
    if (one_rate < 78.0) fail("one QP under 78 frame bytes a cycle");
  endtask

  // ACK, NAK, RNR and atomic packets, READ responses and a missing context
  task automatic test_responses();
    int jobs;
    int pins_before;
    do_reset();
    key_miss_percent = key_miss_cold;
    cfg           = make_cfg(4096, 4096, 4096, 4096);
    stall_percent = 20;
    host_latency  = 60;
    auto_retire   = 1;
    rjobs_done    = 0;
    rpkts_seen    = 0;
    setup_qp(1, 0, `DN_PMTU_1024, 0);
    setup_qp(2, 1, `DN_PMTU_4096, 100);
    setup_qp(3, 2, `DN_PMTU_2048, 24'hfffffe);
    pins_before = short_pins;
    jobs = 0;
    post_rjob(1, `DN_RSPK_ACK, 10, 0, 0, 0);
    post_rjob(1, `DN_RSPK_NAK, 11, 0, 0, 0);
    post_rjob(2, `DN_RSPK_RNR, 5, 0, 0, 0);
    post_rjob(2, `DN_RSPK_ATOMIC, 6, 8, 64'h4000_0000, 0);
    post_rjob(1, `DN_RSPK_READ, 12, 5000, 64'h0001_0000_0123, 0);
    post_rjob(2, `DN_RSPK_READ, 7, 4096, 64'h0002_0000_0000, 0);
    post_rjob(3, `DN_RSPK_READ, 24'hfffffe, 9000, 64'h0003_0000_0f80, 0);
    post_rjob(3, `DN_RSPK_READ, 3, 0, 64'h0003_1000_0000, 0);
    post_rjob(40, `DN_RSPK_ACK, 4, 0, 0, 1);
    post_rjob(41, `DN_RSPK_READ, 4, 3000, 64'h5000, 1);
    post_rjob(2, `DN_RSPK_READ, 9, 20000, 64'h0002_1000_0040, 0);
    post_rjob(1, `DN_RSPK_ACK, 40, 0, 0, 0);
    jobs = 12;
    // request traffic alongside
    setup_qp(4, 0, `DN_PMTU_4096, 0);
    for (int n = 0; n < 6; n++) post_wqe(4, make_wqe(`DN_WOP_WRITE, 9000, 2, n % 2));
    for (int n = 0; n < 20000 && rjobs_done < jobs; n++) @(posedge clk);
    wait_idle(20000);
    repeat (200) @(posedge clk);
    if (rjobs_done != jobs) fail($sformatf("%0d of %0d response jobs done", rjobs_done, jobs));
    for (int q = 0; q < MAX_QP; q++) begin
      if (rpkt_expect[q].size() != 0) fail($sformatf("QP %0d: %0d response packets never sent", q, rpkt_expect[q].size()));
    end
    if (short_pins - pins_before != rpkts_seen)
      fail($sformatf("%0d short pins for %0d response packets", short_pins - pins_before, rpkts_seen));
    $display("responses: %0d jobs done, %0d response packets checked", rjobs_done, rpkts_seen);
  endtask

  // Response share with requests backlogged, and requests with responses
  // backlogged. With contend_first, the first pick after the reset is
  // between one request and one response.
  task automatic test_resp_share(input int share, input bit contend_first);
    longint total;
    real    fraction;
    real    target;
    int     psn;
    do_reset();
    cfg                     = make_cfg(4096, 4096, 4096, 4096);
    cfg[`DN_CFG_RESP_SHARE] = 8'(share);
    stall_percent = 0;
    host_latency  = 400;
    pace_milli    = LINE_RATE_MILLI;
    auto_retire   = 1;
    measure       = 0;
    for (int c = 0; c < 9; c++) class_bytes[c] = 0;
    for (int q = 0; q < 16; q++) setup_qp(q, 0, `DN_PMTU_4096, 0);
    for (int q = 16; q < 24; q++) setup_qp(q, 1, `DN_PMTU_4096, 0);
    psn = 0;
    if (contend_first) begin
      resp_first_pick();
      psn = 16;
    end
    for (int n = 0; n < 80000; n++) begin
      @(posedge clk);
      for (int q = 0; q < 16; q++) begin
        if (posts[q].size() - qps[q].wqe_pos < 2 && free_slots.size() > 8)
          post_wqe(q, make_wqe(`DN_WOP_WRITE, 65536, 1, 1));
      end
      if (rjob_queue.size() < 4) begin
        int q;
        q = 16 + (psn % 8);
        post_rjob(q, `DN_RSPK_READ, psn, 65536, 64'h0010_0000_0000 + 64'(psn) * 65536, 0);
        psn += 16;
      end
      if (n == 20000) measure = 1;
    end
    measure = 0;
    total = 0;
    for (int c = 0; c < 9; c++) total += class_bytes[c];
    fraction = real'(class_bytes[8]) / real'(total);
    target   = real'(share) / 256.0;
    $display("response share %0d/256: responses took %0.3f of %0.2f frame bytes a cycle", share,
             fraction, real'(total) / 60000.0);
    if (fraction < target - 0.03 || fraction > target + 0.03)
      fail($sformatf("response share %0.3f, configured %0.3f", fraction, target));
    if (real'(total) / 60000.0 < 0.95 * 78.125) fail("link not full under the response share test");
    rjob_queue.delete();
    pace_milli  = 0;
    auto_retire = 1;
    wait_idle(200000);
    for (int n = 0; n < 100000 && (rjob_open[16].size() + rjob_open[17].size() + rjob_open[18].size()) > 0; n++)
      @(posedge clk);
  endtask

  // One WRITE on QP 0 and one READ response on QP 16 right after a reset.
  // Their payload notices are held, then sent on consecutive cycles with the
  // request's first, so both packets are ready before the response class has
  // sent a byte. The response must leave first.
  task automatic resp_first_pick();
    longint response_va;
    wqe_t   w;
    int     waited;
    bit     request_held;
    bit     response_held;
    logic [`DN_PRDREQ_W-1:0] request_notices[$];
    logic [`DN_PRDREQ_W-1:0] response_notices[$];

    // one request and one response, payloads held
    hold_done   = 1;
    response_va = 64'h000f_0000_0000;
    w = make_wqe(`DN_WOP_WRITE, 256, 1, 1);
    post_wqe(0, w);
    post_rjob(16, `DN_RSPK_READ, 0, 256, response_va, 0);

    // both payloads landed
    request_held  = 0;
    response_held = 0;
    for (waited = 0; waited < 20000 && !(request_held && response_held); waited++) begin
      @(posedge clk);
      request_held  = 0;
      response_held = 0;
      foreach (held_done[n]) begin
        if (held_done[n][`DN_PRDREQ_ADDR] == response_va) response_held = 1;
        if (held_done[n][`DN_PRDREQ_ADDR] == w.addr[0]) request_held = 1;
      end
    end
    if (!(request_held && response_held)) begin
      fail("first pick: the payloads of the request and the response were never read");
      hold_done = 0;
      return;
    end
    repeat (100) @(posedge clk);
    if (taken_class.size() != 0) fail("first pick: a packet left before its payload landed");
    if (held_done.size() != 2)
      fail($sformatf("first pick: %0d payload reads, one each expected", held_done.size()));

    // request notice first, then the response's
    foreach (held_done[n]) begin
      if (held_done[n][`DN_PRDREQ_ADDR] == response_va) response_notices.push_back(held_done[n]);
      else request_notices.push_back(held_done[n]);
    end
    held_done = {request_notices, response_notices};
    hold_done = 0;

    // first descriptor to the builder
    for (waited = 0; waited < 2000 && taken_class.size() == 0; waited++) @(posedge clk);
    if (taken_class.size() == 0) begin
      fail("first pick: no packet left after both payloads landed");
    end else begin
      $display("first pick: class %0d of a request and a response both ready after a reset",
               taken_class[0]);
      if (taken_class[0] != `DN_CLASS_RESP)
        fail($sformatf("first pick: class %0d went ahead of a ready response", taken_class[0]));
    end
  endtask

  // A late acknowledgement while a rewind resends a WRITE
  task automatic test_late_ack();
    wqe_t   w;
    int     slot;
    longint ack_at;
    longint freed_at;
    bit     low_after;
    bit     resent;
    int     next_first;
    do_reset();
    cfg = make_cfg(4096, 4096, 4096, 4096);
    stall_percent = 10;
    host_latency  = 60;
    pace_milli    = 0;
    auto_retire   = 0;
    setup_qp(0, 0, `DN_PMTU_1024, 100);
    relaxed[0] = 1;
    // slot 7 for the WRITE
    free_slots.delete();
    free_slots.push_back(7);
    for (int s = 0; s < WSLOTS; s++) if (s != 7) free_slots.push_back(s);
    w = make_wqe(`DN_WOP_WRITE, 64 * 1024, 1, 1);
    post_wqe(0, w);
    slot = 7;
    while (seen[0].size() < 64) @(posedge clk);
    if (seen[0][0].psn != 100 || seen[0][63].psn != 163) fail("first pass PSNs wrong");
    // the timer rewinds to 100
    rcmd_queue.push_back(make_rcmd(`DN_RCMDK_REWIND, 0, 100, slot));
    while (seen[0].size() < 64 + 6) @(posedge clk);
    if (seen[0][64].psn != 100 || seen[0][69].psn != 105) fail("resend did not restart at PSN 100");
    // the original acknowledgement for 163 arrives
    post_wqe(0, make_wqe(`DN_WOP_SEND, 100, 1, 0));
    slot_retired[slot] = 1;
    rcmd_queue.push_back(make_rcmd(`DN_RCMDK_ACK_ADVANCE, 0, 164, slot));
    rcmd_queue.push_back(make_rcmd(`DN_RCMDK_RETIRE, 0, 0, slot));
    while (rcmd_queue.size() > 0 || s_rcmd_valid) @(posedge clk);
    ack_at   = cycle;
    freed_at = -1;
    repeat (3000) begin
      @(posedge clk);
      if (freed_at < 0 && !slot_busy[slot]) freed_at = cycle;
    end
    low_after = 0;
    resent = 0;
    next_first = -1;
    foreach (seen[0][n]) begin
      if (n >= 64 && seen[0][n].at > ack_at + 40 && seen[0][n].psn < 164) low_after = 1;
      if (seen[0][n].psn == 164) next_first = n;
      if (n >= 64 && seen[0][n].psn < 164 && freed_at >= 0 && seen[0][n].at > freed_at) resent = 1;
    end
    $display(
        "late ack: %0d packets, %0d resent before the acknowledgement took effect, slot 7 freed %0d cycles after it, next WQE at PSN %0d",
        seen[0].size(), (next_first < 0 ? seen[0].size() : next_first) - 64, freed_at - ack_at,
        (next_first < 0) ? -1 : seen[0][next_first].psn);
    if (low_after) fail("packets below the acknowledged PSN left after the acknowledgement");
    if (freed_at < 0) fail("slot 7 never freed");
    if (resent) fail("a packet of slot 7 left after its slot was freed");
    if (next_first < 0) fail("the next WQE did not start at PSN 164");
    if (u_pbuf.u_admit.used_reg[0] != 0)
      fail($sformatf(
           "%0d cells still held after the late acknowledgement", u_pbuf.u_admit.used_reg[0]));
  endtask

  // READ credit, a fence, and a neighbour that keeps sending
  task automatic test_fence();
    int reads_seen;
    int sends_seen;
    int other_before;
    do_reset();
    cfg = make_cfg(4096, 4096, 4096, 4096);
    stall_percent = 10;
    host_latency  = 60;
    pace_milli    = 0;
    auto_retire   = 0;
    setup_qp(0, 0, `DN_PMTU_1024, 0);
    qps[0].max_rd = 2;
    relaxed[0] = 1;
    setup_qp(1, 0, `DN_PMTU_1024, 0);
    relaxed[1] = 1;
    for (int n = 0; n < 3; n++) post_wqe(0, make_wqe(`DN_WOP_READ, 3000, 1, 0));
    begin
      wqe_t f;
      f = make_wqe(`DN_WOP_SEND, 500, 1, 0);
      f.flags = 3;
      post_wqe(0, f);
    end
    for (int n = 0; n < 40; n++) post_wqe(1, make_wqe(`DN_WOP_WRITE, 2048, 1, 0));
    repeat (3000) @(posedge clk);
    reads_seen = 0;
    sends_seen = 0;
    foreach (seen[0][n]) begin
      if (seen[0][n].opcode == `DN_OP_READ_REQ) reads_seen++;
      else sends_seen++;
    end
    other_before = seen[1].size();
    $display(
        "fence: with two READs credited at most, %0d READ requests and %0d fenced packets sent, neighbour sent %0d packets",
        reads_seen, sends_seen, other_before);
    if (reads_seen != 2 || sends_seen != 0) fail("READ credit not held at two");
    if (other_before < 40) fail("a neighbour of a waiting QP did not keep sending");
    rcmd_queue.push_back(make_rcmd(`DN_RCMDK_CREDIT, 0, 0, 0));
    repeat (2000) @(posedge clk);
    reads_seen = 0;
    sends_seen = 0;
    foreach (seen[0][n]) begin
      if (seen[0][n].opcode == `DN_OP_READ_REQ) reads_seen++;
      else sends_seen++;
    end
    if (reads_seen != 3 || sends_seen != 0)
      fail("third READ or the fenced SEND wrong after one credit");
    rcmd_queue.push_back(make_rcmd(`DN_RCMDK_CREDIT, 0, 0, 0));
    repeat (2000) @(posedge clk);
    sends_seen = 0;
    foreach (seen[0][n]) if (seen[0][n].opcode != `DN_OP_READ_REQ) sends_seen++;
    if (sends_seen != 0) fail("fenced SEND left with a READ outstanding");
    rcmd_queue.push_back(make_rcmd(`DN_RCMDK_CREDIT, 0, 0, 0));
    repeat (2000) @(posedge clk);
    sends_seen = 0;
    foreach (seen[0][n]) if (seen[0][n].opcode != `DN_OP_READ_REQ) sends_seen++;
    $display("fence: after the third credit the fenced SEND sent %0d packets", sends_seen);
    if (sends_seen != 1) fail("fenced SEND did not leave after every READ completed");
  endtask

  // An lkey whose MPT or MTT fill failed ends its WQE with the fatal status
  // (specification, section 9.2).
  task automatic test_key_host_error();
    wqe_t w;
    do_reset();
    cfg           = make_cfg(4096, 4096, 4096, 4096);
    stall_percent = 0;
    host_latency  = 60;
    pace_milli    = 0;
    auto_retire   = 0;
    setup_qp(0, 0, `DN_PMTU_1024, 0);
    relaxed[0]     = 1;
    host_error_key = 32'h0000_2277;
    w              = make_wqe(`DN_WOP_SEND, 500, 1, 0);
    w.key[0]       = host_error_key;
    post_wqe(0, w);
    repeat (3000) @(posedge clk);
    host_error_key = -1;
    if (range_errors[0].size() != 1 || range_errors[0][0] != `DN_CQS_FATAL_ERR) begin
      fail($sformatf("WQE whose key fill failed ended with %0d errors, first status %0d, expected %0d",
                     range_errors[0].size(), (range_errors[0].size() > 0) ? range_errors[0][0] : 0,
                     `DN_CQS_FATAL_ERR));
    end
  endtask

  // A reset in mid-traffic, and a WQE waiting in the first cycle after it
  task automatic test_reset();
    bit early;
    test_basic_start(6);
    repeat (3000) @(posedge clk);
    rst = 1'b1;
    repeat (3) @(posedge clk);
    rcmd_queue.delete();
    post_queue.delete();
    free_slots.delete();
    for (int s = 0; s < WSLOTS; s++) begin
      free_slots.push_back(s);
      slot_busy[s]  = 0;
      first_byte[s] = -1;
    end
    for (int q = 0; q < MAX_QP; q++) begin
      qps[q].active = 0;
      posts[q].delete();
      ranges[q].delete();
    end
    setup_qp_quiet(0, 2, `DN_PMTU_2048, 77);
    post_wqe(0, make_wqe(`DN_WOP_SEND, 5000, 2, 0));
    rst   = 1'b0;
    early = 0;
    while (!(sched_init_done && pbuf_init_done)) begin
      @(posedge clk);
      if (s_wqev_ready && !sched_init_done) early = 1;
    end
    if (early) fail("a WQE was taken before init_done");
    setup_qp(0, 2, `DN_PMTU_2048, 77);
    wait_idle(50000);
    $display("reset: traffic resumed after a reset in mid-traffic, %0d packets in all", packets);
  endtask

  task automatic setup_qp_quiet(input int q, input int cls, input int pmtu, input int first_psn);
    qps[q].active    = 1;
    qps[q].qpn       = 100 + 7 * q;
    qps[q].cls       = cls;
    qps[q].pmtu      = pmtu;
    qps[q].max_rd    = 4;
    qps[q].first_psn = first_psn;
    qps[q].psn       = first_psn;
    qps[q].range_psn = first_psn;
    qps[q].index     = 0;
    qps[q].wqe_pos   = 0;
    qps[q].offset    = 0;
  endtask

  task automatic test_basic_start(input int qp_count);
    do_reset();
    stall_percent = 20;
    host_latency  = 40;
    pace_milli    = 0;
    auto_retire   = 1;
    for (int q = 0; q < qp_count; q++)
      setup_qp(q, q % 4, `DN_PMTU_1024 + (q % 3), rng.below(1 << 24));
    for (int m = 0; m < 40; m++) post_wqe(m % qp_count, make_wqe(`DN_WOP_WRITE, 6000, 1, 1));
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    rng               = new(longint'(seed));
    errors            = 0;
    cycle             = 0;
    miss_key          = -1;
    misses_left       = 0;
    host_error_key    = -1;
    key_miss_latency  = 400;
    key_checks        = 0;
    key_misses        = 0;
    // About two translation lines miss in a cold 64 KB message of 16 packets.
    if (!$value$plusargs("key_miss_percent=%d", key_miss_cold)) key_miss_cold = 10;
    key_miss_percent = 0;
    cfg               = make_cfg(4096, 4096, 4096, 4096);
    s_dynfill_valid   = 1'b0;
    s_dyngather_valid = 1'b0;
    s_dyngather_data  = '0;
    s_qperr_valid     = 1'b0;
    s_qperr_data      = '0;
    s_rjob_data       = '0;
    short_pins        = 0;
    s_dynfill_data    = '0;
    s_prow_data       = '0;
    s_pbrd_data       = '0;
    s_pbfree_data     = '0;
    s_prddone_data    = '0;
    s_rcmd_data       = '0;
    s_wqev_data       = '0;
    measure           = 0;
    pace_milli        = 0;
    stall_percent     = 0;
    for (int c = 0; c < 9; c++) class_bytes[c] = 0;

    if ($test$plusargs("line_rate_only")) begin
      test_line_rate();
      end_phase("line rate");
    end else if ($test$plusargs("key_error_only")) begin
      test_key_host_error();
      end_phase("key host error");
    end else if ($test$plusargs("rates_only")) begin
      test_rates();
      end_phase("rates");
    end else if (!$test$plusargs("shares_only") && !$test$plusargs("resp_only")) begin
      test_fill_blocked(2000);
      end_phase("blocked fills");
      miss_key    = 32'h2203;
      misses_left = 40;
      test_basic(8, 300);
      end_phase("basic");
      miss_key = -1;
      test_late_ack();
      end_phase("late acknowledge");
      test_fence();
      end_phase("fence");
      test_reset();
      end_phase("reset");
      test_key_host_error();
      end_phase("key host error");
      test_isolation();
      end_phase("isolation");
      test_line_rate();
      end_phase("line rate");
    end
    if (!$test$plusargs("line_rate_only") && !$test$plusargs("basic_only") &&
        !$test$plusargs("shares_only") && !$test$plusargs("rates_only") &&
        !$test$plusargs("key_error_only")) begin
      test_responses();
      end_phase("responses");
      test_resp_share(128, 0);
      test_resp_share(64, 0);
      test_resp_share(64, 1);
      end_phase("response shares");
    end
    if (!$test$plusargs("line_rate_only") && !$test$plusargs("basic_only") &&
        !$test$plusargs("resp_only") && !$test$plusargs("rates_only") &&
        !$test$plusargs("key_error_only")) begin
      test_shares(200000, 192, 192, 192);
      test_shares(200000, 192, 128, 64);
      end_phase("shares");
    end

    if (errors == 0) begin
      $display("sched unit test: %0d cycles", cycle);
      $display("PASS: sched unit test");
    end else begin
      $display("FAIL: sched unit test, %0d errors", errors);
    end
    $finish;
  end

endmodule
