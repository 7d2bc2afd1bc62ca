// ----------------------------------------------------------------------------
// tb.sv
// Unit test of the doorbell and send-queue manager
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module tb;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int NQ = 8;
  localparam int NS = 3;
  localparam int ROUNDS = 3;
  localparam int TRAFFIC_CYCLES = 6000;
  localparam int DRAIN_CYCLES = 3000;
  localparam int QUIET_CYCLES = 400;

  // QPs chosen to share RAM rows and to sit at both ends
  int qp_list[NQ] = '{0, 1, 2, 15, 16, 17, 100, 16383};
  int srq_list[NS] = '{0, 7, 255};

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                    dbell_valid;
  wire                     dbell_ready;
  logic [ `DN_DBELL_W-1:0] dbell_data;
  wire                     act_valid;
  logic                    act_ready;
  wire  [   `DN_ACT_W-1:0] act_data;
  logic                    actreq_valid;
  wire                     actreq_ready;
  logic [`DN_ACTREQ_W-1:0] actreq_data;
  logic                    rqpi_valid;
  wire                     rqpi_ready;
  logic [ `DN_PIREQ_W-1:0] rqpi_data;
  wire                     rqpi_rsp_valid;
  wire  [ `DN_PIRSP_W-1:0] rqpi_rsp_data;
  wire                     rqflush_valid;
  logic                    rqflush_ready;
  wire  [  `DN_RQFL_W-1:0] rqflush_data;
  logic                    qperr_valid;
  logic [ `DN_QPERR_W-1:0] qperr_data;
  logic                    rqnote_valid;
  wire                     rqnote_ready;
  logic [`DN_RQNOTE_W-1:0] rqnote_data;
  logic                    cmd_valid;
  logic [   `DN_CMD_W-1:0] cmd_data;
  wire                     cmd_done;
  wire  [             7:0] cmd_status;
  wire                     init_done;
  logic                    qpc_done = 1'b0;
  logic [             7:0] qpc_status = 8'd0;
  logic                    resp_done = 1'b0;
  logic [             7:0] resp_status = 8'd0;

  dn_db dut (
      .clk             (clk),
      .rst             (rst),
      .cfg             ({`DN_CFG_W{1'b0}}),
      .init_done       (init_done),
      .s_dbell_valid   (dbell_valid),
      .s_dbell_ready   (dbell_ready),
      .s_dbell_data    (dbell_data),
      .m_act_valid     (act_valid),
      .m_act_ready     (act_ready),
      .m_act_data      (act_data),
      .s_actreq_valid  (actreq_valid),
      .s_actreq_ready  (actreq_ready),
      .s_actreq_data   (actreq_data),
      .s_rqpi_valid    (rqpi_valid),
      .s_rqpi_ready    (rqpi_ready),
      .s_rqpi_data     (rqpi_data),
      .m_rqpi_rsp_valid(rqpi_rsp_valid),
      .m_rqpi_rsp_data (rqpi_rsp_data),
      .m_rqflush_valid (rqflush_valid),
      .m_rqflush_ready (rqflush_ready),
      .m_rqflush_data  (rqflush_data),
      .s_rqnote_valid  (rqnote_valid),
      .s_rqnote_ready  (rqnote_ready),
      .s_rqnote_data   (rqnote_data),
      .s_qperr_valid   (qperr_valid),
      .s_qperr_data    (qperr_data),
      .s_cmd_valid     (cmd_valid),
      .s_cmd_data      (cmd_data),
      .cmd_done        (cmd_done),
      .cmd_status      (cmd_status),
      .qpc_cmd_done    (qpc_done),
      .qpc_cmd_status  (qpc_status),
      .resp_cmd_done   (resp_done),
      .resp_cmd_status (resp_status)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Indices follow the specification's rules at the time each transfer is
  // accepted; the active bits are judged by liveness against a prefetcher
  // model that consumes whatever index each active QP hands out.
  int unsigned sq_pi[int];
  typedef struct {
    int unsigned pi;
    longint      since;
  } held_t;
  held_t       sq_history[int] [$];
  int unsigned rq_pi     [int];
  int unsigned rq_ci     [int];
  // receive WQEs whose CQEs the responder has named, and its error notices
  int unsigned rq_done   [int];
  int          note_errors[$];
  bit          rq_err    [int];
  int unsigned srq_pi    [int];
  int unsigned srq_ci    [int];
  int unsigned consumed  [int];
  bit          blocked   [int];
  bit          visiting  [int];

  typedef struct {
    longint due;
    logic [`DN_ACTREQ_W-1:0] data;
  } actreq_t;
  actreq_t actreq_queue[$];

  typedef struct {
    longint due;
    logic [`DN_PIRSP_W-1:0] data;
  } rsp_t;
  rsp_t                    rsp_expect         [$];
  logic   [`DN_RQFL_W-1:0] flush_expect       [$];

  int                      errors = 0;
  longint                  cycle = 0;
  int                      acts = 0;
  int                      takes = 0;
  int                      flushes = 0;
  int                      doorbells = 0;
  int                      races = 0;
  longint                  act_since = 0;

  // phases set by the sequence below
  bit                      traffic_on = 0;
  bit                      quiet_rq = 0;
  bit                      early_doorbell = 0;
  int                      quiet_rq_left = 0;
  // visits of this QP find it outside RTS and ERROR
  int                      idle_qp = -1;
  int                      idle_acts = 0;
  bit                      directed_doorbell = 0;
  int                      directed_qperr = -1;
  logic [ `DN_DBELL_W-1:0] directed_data;

  task automatic model_reset();
    foreach (qp_list[i]) begin
      sq_pi[qp_list[i]] = 0;
      sq_history[qp_list[i]].delete();
      rq_pi[qp_list[i]]    = 0;
      rq_ci[qp_list[i]]    = 0;
      rq_done[qp_list[i]]  = 0;
      rq_err[qp_list[i]]   = 0;
      consumed[qp_list[i]] = 0;
      blocked[qp_list[i]]  = 0;
      visiting[qp_list[i]] = 0;
    end
    foreach (srq_list[i]) begin
      srq_pi[srq_list[i]] = 0;
      srq_ci[srq_list[i]] = 0;
    end
    actreq_queue.delete();
    rsp_expect.delete();
    flush_expect.delete();
    note_errors.delete();
  endtask

  function automatic int pick_qp();
    return qp_list[$urandom_range(NQ-1)];
  endfunction

  // ==========================================================================
  // Drivers and checks, one block per clock edge
  // ==========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      dbell_valid  <= 1'b0;
      actreq_valid <= 1'b0;
      rqpi_valid   <= 1'b0;
      qperr_valid  <= 1'b0;
      rqnote_valid <= 1'b0;
      act_ready    <= 1'b0;
      rqflush_ready <= 1'b0;
    end else begin
      // handshakes seen at this edge
      if (dbell_valid && dbell_ready) begin
        automatic int q = dbell_data[`DN_DBELL_QN];
        automatic int unsigned pi = dbell_data[`DN_DBELL_PI];
        doorbells++;
        case (dbell_data[`DN_DBELL_KIND])
          `DN_DBK_SQ: begin
            automatic held_t h;
            h.pi    = sq_pi[q];
            h.since = cycle;
            sq_history[q].push_back(h);
            if (sq_history[q].size() > 8) void'(sq_history[q].pop_front());
            sq_pi[q] = pi;
          end
          `DN_DBK_RQ: begin
            rq_pi[q] = pi;
            if (rq_err[q] && rq_ci[q] != pi) begin
              flush_expect.push_back({pi[15:0], rq_ci[q][15:0], q[13:0]});
              rq_ci[q]   = pi;
              rq_done[q] = pi;
            end
          end
          default: begin
            srq_pi[q] = pi;
          end
        endcase
      end
      if (actreq_valid && actreq_ready) begin
        void'(actreq_queue.pop_front());
      end
      if (!act_valid || act_ready) begin
        act_since <= cycle + 1;
      end
      if (act_valid && act_ready) begin
        automatic int q = act_data[`DN_ACT_QPN];
        automatic int unsigned pi = act_data[`DN_ACT_PI];
        acts++;
        if (!sq_pi.exists(q)) begin
          errors++;
          $error("act for QP %0d that never had a doorbell", q);
        end else if (pi != sq_pi[q]) begin
          // a doorbell reaches the output two cycles after it is taken
          automatic bit recent = 0;
          for (int k = 0; k < sq_history[q].size(); k++) begin
            if (sq_history[q][k].pi == pi && sq_history[q][k].since + 3 >= act_since) recent = 1;
          end
          if (!recent) begin
            errors++;
            $error("act QP %0d index %0d, model %0d", q, pi, sq_pi[q]);
          end
        end
        if (q == idle_qp) idle_acts++;
        if (!visiting[q]) begin
          automatic actreq_t r;
          visiting[q] = 1;
          r.due = cycle + $urandom_range(20);
          if (q == idle_qp) begin
            r.data = {pi[15:0], q[13:0], `DN_ACTOP_CLEAR_IDLE};
            actreq_queue.push_back(r);
          end else if (traffic_on && $urandom_range(9) == 0) begin
            r.data = {16'd0, q[13:0], `DN_ACTOP_CLEAR_BUDGET};
            actreq_queue.push_back(r);
            blocked[q] = 1;
            r.due = r.due + $urandom_range(30);
            r.data = {16'd0, q[13:0], `DN_ACTOP_SET};
            actreq_queue.push_back(r);
          end else begin
            consumed[q] = pi;
            r.data = {pi[15:0], q[13:0], `DN_ACTOP_CLEAR_IF_PI};
            actreq_queue.push_back(r);
            if (pi != sq_pi[q]) begin
              races++;
            end
          end
        end
      end
      if (rqpi_valid && rqpi_ready) begin
        automatic rsp_t r;
        automatic int q = rqpi_data[`DN_PIREQ_QN];
        automatic bit srq = rqpi_data[`DN_PIREQ_KIND] == `DN_PIK_SRQ;
        automatic bit take = rqpi_data[`DN_PIREQ_TAKE];
        automatic int unsigned pi = srq ? srq_pi[q] : rq_pi[q];
        automatic int unsigned ci = srq ? srq_ci[q] : rq_ci[q];
        r.due  = cycle + 2;
        r.data = {pi[15:0], ci[15:0] == pi[15:0], ci[15:0]};
        rsp_expect.push_back(r);
        takes++;
        if (take && ci[15:0] != pi[15:0]) begin
          if (srq) srq_ci[q] = (ci + 1) & 16'hffff;
          else rq_ci[q] = (ci + 1) & 16'hffff;
        end
      end
      // The responder sends each error after the WQEs it named before it.
      // Every error sends its range from the first WQE not named, an empty
      // one included.
      if (qperr_valid) begin
        note_errors.push_back(int'(qperr_data[`DN_QPERR_QPN]));
      end
      if (rqnote_valid && rqnote_ready) begin
        automatic int q = rqnote_data[`DN_RQNOTE_QPN];
        if (rqnote_data[`DN_RQNOTE_ERROR]) begin
          rq_err[q] = 1;
          flush_expect.push_back({rqnote_data[`DN_RQNOTE_FAILED] &&
                                  rqnote_data[`DN_RQNOTE_INDEX] == rq_done[q][15:0],
                                  rq_pi[q][15:0], rq_done[q][15:0], q[13:0]});
          rq_ci[q]   = rq_pi[q];
          rq_done[q] = rq_pi[q];
        end else begin
          rq_done[q] = (rq_done[q] + 1) & 16'hffff;
        end
      end

      // responses
      if (rqpi_rsp_valid) begin
        if (rsp_expect.size() == 0) begin
          errors++;
          $error("rqpi answer with none expected");
        end else begin
          automatic rsp_t r = rsp_expect.pop_front();
          if (r.due != cycle || r.data != rqpi_rsp_data) begin
            errors++;
            $error("rqpi answer %h at %0d, expected %h at %0d", rqpi_rsp_data, cycle, r.data,
                   r.due);
          end
        end
      end else if (rsp_expect.size() != 0 && rsp_expect[0].due <= cycle) begin
        errors++;
        $error("rqpi answer missing at %0d", cycle);
        void'(rsp_expect.pop_front());
      end
      if (rqflush_valid && rqflush_ready) begin
        flushes++;
        if (flush_expect.size() == 0) begin
          errors++;
          $error("flush %h with none expected", rqflush_data);
        end else begin
          automatic logic [`DN_RQFL_W-1:0] f = flush_expect.pop_front();
          if (f != rqflush_data) begin
            errors++;
            $error("flush %h, expected %h", rqflush_data, f);
          end
        end
      end

      // visits end when their last request is accepted
      if (actreq_valid && actreq_ready && actreq_data[`DN_ACTREQ_OP] != `DN_ACTOP_CLEAR_BUDGET) begin
        automatic int q = actreq_data[`DN_ACTREQ_QPN];
        visiting[q] = 0;
        if (actreq_data[`DN_ACTREQ_OP] == `DN_ACTOP_SET) blocked[q] = 0;
      end

      // next stimulus
      if (early_doorbell) begin
        early_doorbell = 0;
        dbell_valid <= 1'b1;
        dbell_data  <= {16'd3, 14'd1, `DN_DBK_SQ};
      end else if (directed_doorbell && !(dbell_valid && !dbell_ready)) begin
        directed_doorbell = 0;
        dbell_valid <= 1'b1;
        dbell_data  <= directed_data;
      end else if (!(dbell_valid && !dbell_ready)) begin
        dbell_valid <= 1'b0;
        if (traffic_on && $urandom_range(2) == 0) begin
          automatic int q = pick_qp();
          automatic int kind = $urandom_range(5);
          dbell_valid <= 1'b1;
          if (kind < 3) begin
            dbell_data <= {16'(sq_pi[q] + ($urandom_range(3) == 0 ? 0 : 1)), q[13:0], `DN_DBK_SQ};
          end else if (kind < 5) begin
            if (quiet_rq) dbell_valid <= 1'b0;
            dbell_data <= {16'(rq_pi[q] + $urandom_range(3)), q[13:0], `DN_DBK_RQ};
          end else begin
            automatic int s = srq_list[$urandom_range(NS-1)];
            if (quiet_rq) dbell_valid <= 1'b0;
            dbell_data <= {16'(srq_pi[s] + $urandom_range(2)), s[13:0], `DN_DBK_SRQ};
          end
        end
      end
      if (!(actreq_valid && !actreq_ready)) begin
        actreq_valid <= 1'b0;
        if (actreq_queue.size() != 0 && actreq_queue[0].due <= cycle) begin
          actreq_valid <= 1'b1;
          actreq_data  <= actreq_queue[0].data;
        end
      end
      act_ready  <= $urandom_range(3) != 0;
      // the completion engine takes flush ranges at half rate, so the queue fills
      rqflush_ready <= $urandom_range(1) != 0;
      rqpi_valid <= 1'b0;
      if (traffic_on && !quiet_rq && $urandom_range(3) == 0) begin
        automatic bit srq = $urandom_range(3) == 0;
        automatic int q = srq ? srq_list[$urandom_range(NS-1)] : pick_qp();
        rqpi_valid <= 1'b1;
        rqpi_data  <= {1'($urandom_range(4) != 0), srq ? `DN_PIK_SRQ : `DN_PIK_RQ, q[13:0]};
      end
      if (!(rqnote_valid && !rqnote_ready)) begin
        rqnote_valid <= 1'b0;
        if (note_errors.size() != 0) begin
          automatic int q = note_errors.pop_front();
          rqnote_valid <= 1'b1;
          // some errors name the first WQE without a CQE as failed, some
          // the WQE after it
          rqnote_data  <= {1'($urandom_range(1)), 1'b1,
                           16'(rq_done[q] + ($urandom_range(3) == 0 ? 1 : 0)), q[13:0]};
        end else if ($urandom_range(3) == 0) begin
          automatic int q = pick_qp();
          if (!rq_err[q] && rq_done[q] != rq_ci[q]) begin
            rqnote_valid <= 1'b1;
            rqnote_data  <= {1'b0, rq_done[q][15:0], q[13:0]};
          end
        end
      end
      qperr_valid <= 1'b0;
      if (directed_qperr >= 0) begin
        qperr_valid    <= 1'b1;
        qperr_data     <= {11'd0, 14'(directed_qperr)};
        directed_qperr = -1;
      end else if (quiet_rq_left > 0) begin
        quiet_rq_left <= quiet_rq_left - 1;
        if (quiet_rq_left == 1) quiet_rq <= 0;
      end else if (traffic_on && $urandom_range(400) == 0) begin
        automatic int q = pick_qp();
        qperr_valid   <= 1'b1;
        qperr_data    <= {11'd0, q[13:0]};
        quiet_rq      <= 1;
        quiet_rq_left <= 6;
      end
    end
  end

  // ==========================================================================
  // Commands
  // ==========================================================================
  // A create in range is answered by the unit that owns the object (the
  // context cache or the responder) with owner_status a few cycles later.
  task automatic command(input int op, input int arg0, input int expect_status,
                         input int owner_status = 0);
    int waited = 0;
    bit owned;
    owned = (op == `DN_CMD_QP_CREATE && arg0 < `DN_NUM_QP) ||
            (op == `DN_CMD_SRQ_CREATE && arg0 < `DN_NUM_SRQ);
    @(posedge clk);
    cmd_valid <= 1'b1;
    cmd_data <= '0;
    cmd_data[`DN_CMD_OP] <= op[3:0];
    cmd_data[`DN_CMD_ARG0] <= arg0;
    @(posedge clk);
    cmd_valid <= 1'b0;
    if (owned) begin
      repeat (4) @(posedge clk);
      if (op == `DN_CMD_QP_CREATE) begin
        qpc_done   <= 1'b1;
        qpc_status <= owner_status[7:0];
      end else begin
        resp_done   <= 1'b1;
        resp_status <= owner_status[7:0];
      end
      @(posedge clk);
      qpc_done  <= 1'b0;
      resp_done <= 1'b0;
    end
    while (!cmd_done) begin
      @(posedge clk);
      waited++;
      if (waited > 200) begin
        errors++;
        $error("command %0d on %0d never done", op, arg0);
        return;
      end
    end
    if (cmd_status != expect_status[7:0]) begin
      errors++;
      $error("command %0d on %0d status %0d, expected %0d", op, arg0, cmd_status, expect_status);
    end
  endtask

  task automatic create_all();
    foreach (qp_list[i]) begin
      automatic held_t h;
      h.pi    = sq_pi[qp_list[i]];
      h.since = cycle + 8;
      sq_history[qp_list[i]].push_back(h);
      sq_pi[qp_list[i]] = 0;
      command(`DN_CMD_QP_CREATE, qp_list[i], 0);
      sq_pi[qp_list[i]]    = 0;
      rq_pi[qp_list[i]]    = 0;
      rq_ci[qp_list[i]]    = 0;
      rq_done[qp_list[i]]  = 0;
      rq_err[qp_list[i]]   = 0;
      consumed[qp_list[i]] = 0;
    end
    foreach (srq_list[i]) begin
      command(`DN_CMD_SRQ_CREATE, srq_list[i], 0);
      srq_pi[srq_list[i]] = 0;
      srq_ci[srq_list[i]] = 0;
    end
    command(`DN_CMD_QP_CREATE, 16384, 2);
    command(`DN_CMD_SRQ_CREATE, 256, 2);
  endtask

  // Creates that the owning unit refuses (status 2 for an object that
  // exists) leave every index as it was, with traffic running. The refusal
  // itself is the owner's answer, so this unit answers 0.
  task automatic refused_creates();
    command(`DN_CMD_QP_CREATE, qp_list[1], 0, 2);
    command(`DN_CMD_QP_CREATE, qp_list[6], 0, 3);
    command(`DN_CMD_SRQ_CREATE, srq_list[1], 0, 2);
  endtask

  // Every QP whose index moved past what was consumed must have been handed
  // out again, and nothing may stay active once all is consumed.
  task automatic drain_and_check(input string label);
    int idle = 0;
    traffic_on = 0;
    repeat (DRAIN_CYCLES) begin
      @(posedge clk);
      idle = act_valid ? 0 : idle + 1;
    end
    foreach (qp_list[i]) begin
      int q = qp_list[i];
      if (consumed[q] != sq_pi[q] || blocked[q] || visiting[q]) begin
        errors++;
        $error("%s: QP %0d consumed %0d of %0d (blocked %0d, visiting %0d): wakeup lost", label, q,
               consumed[q], sq_pi[q], blocked[q], visiting[q]);
      end
    end
    if (idle < 200) begin
      errors++;
      $error("%s: QPs stay active after everything was consumed", label);
    end
    if (flush_expect.size() != 0 || rsp_expect.size() != 0) begin
      errors++;
      $error("%s: %0d flushes and %0d answers missing", label, flush_expect.size(),
             rsp_expect.size());
    end
  endtask

  // ==========================================================================
  // Directed race: a doorbell between a compare-and-clear's decision and
  // its arrival, and a set behind a budget clear
  // ==========================================================================
  task automatic race_case();
    int q = qp_list[3];
    traffic_on = 0;
    repeat (50) @(posedge clk);
    // doorbell then, in the same cycle, a stale compare-and-clear
    @(posedge clk);
    dbell_valid <= 1'b1;
    dbell_data  <= {16'(sq_pi[q] + 1), q[13:0], `DN_DBK_SQ};
    @(posedge clk);
    dbell_valid <= 1'b0;
    begin
      actreq_t r;
      r.due  = cycle;
      r.data = {16'(sq_pi[q]), q[13:0], `DN_ACTOP_CLEAR_IF_PI};
      actreq_queue.push_back(r);
      r.data = {16'd0, q[13:0], `DN_ACTOP_CLEAR_BUDGET};
      actreq_queue.push_back(r);
      r.data = {16'd0, q[13:0], `DN_ACTOP_SET};
      actreq_queue.push_back(r);
    end
    repeat (400) @(posedge clk);
  endtask

  // ==========================================================================
  // Directed modifies: the fetch bit follows the state the context cache
  // wrote, which it does for status 0 and 3 and not for a refusal
  // ==========================================================================
  task automatic modify(input int qpn, input int state, input int status);
    @(posedge clk);
    cmd_valid <= 1'b1;
    cmd_data <= '0;
    cmd_data[`DN_CMD_OP] <= `DN_CMD_QP_MODIFY;
    cmd_data[`DN_CMD_ARG0] <= qpn;
    cmd_data[`DN_CMD_ARG1] <= state;
    @(posedge clk);
    cmd_valid <= 1'b0;
    repeat (10) @(posedge clk);
    qpc_done   <= 1'b1;
    qpc_status <= status[7:0];
    @(posedge clk);
    qpc_done <= 1'b0;
  endtask

  task automatic expect_visits(input string label, input bit visited);
    int seen = idle_acts;
    repeat (200) @(posedge clk);
    if ((idle_acts != seen) != visited) begin
      errors++;
      $error("%s: %0d visits of QP %0d, expected %s", label, idle_acts - seen, idle_qp,
             visited ? "some" : "none");
    end
  endtask

  task automatic modify_case();
    int q = qp_list[5];
    traffic_on = 0;
    repeat (500) @(posedge clk);
    idle_qp = q;

    // a doorbell in INIT is kept, its visit clears the active bit
    modify(q, `DN_QPS_INIT, `DN_CMDS_OK);
    directed_data     = {16'(sq_pi[q] + 1), q[13:0], `DN_DBK_SQ};
    directed_doorbell = 1;
    expect_visits("doorbell in INIT", 1'b1);
    expect_visits("idle QP in INIT", 1'b0);

    // refused and busy answers leave the bits alone
    modify(q, `DN_QPS_RTS, `DN_CMDS_BAD_ARG);
    expect_visits("refused modify to RTS", 1'b0);
    modify(q, `DN_QPS_RTS, `DN_CMDS_BUSY);
    expect_visits("busy modify to RTS", 1'b0);

    // a reload that failed still wrote RTS, so the kept doorbell is fetched
    modify(q, `DN_QPS_RTS, `DN_CMDS_HOST_ERR);
    idle_qp = -1;
    repeat (200) @(posedge clk);
    if (consumed[q] != sq_pi[q]) begin
      errors++;
      $error("QP %0d not fetched after a modify to RTS with status 3", q);
    end

    // an error notice of a QP in RTR wakes it, so its kept doorbell is flushed
    q = qp_list[6];
    idle_qp = q;
    modify(q, `DN_QPS_RTR, `DN_CMDS_OK);
    directed_data     = {16'(sq_pi[q] + 1), q[13:0], `DN_DBK_SQ};
    directed_doorbell = 1;
    expect_visits("doorbell in RTR", 1'b1);
    expect_visits("idle QP in RTR", 1'b0);
    // a clear from a visit that read RTR lands after the notice
    directed_qperr = q;
    begin
      actreq_t r;
      r.due  = cycle + 3;
      r.data = {16'(sq_pi[q]), q[13:0], `DN_ACTOP_CLEAR_IDLE};
      actreq_queue.push_back(r);
    end
    expect_visits("error notice of a QP in RTR", 1'b1);
    expect_visits("QP in ERROR after a stale clear", 1'b1);
    idle_qp = -1;
    repeat (200) @(posedge clk);
    if (consumed[q] != sq_pi[q]) begin
      errors++;
      $error("QP %0d not flushed after its error notice", q);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int init_cycles;
    cmd_valid <= 1'b0;
    model_reset();
    for (int round = 0; round < ROUNDS; round++) begin
      rst = 1'b1;
      repeat (3) @(posedge clk);
      // a doorbell waits from reset on, and must be taken in the first cycle
      rst <= 1'b0;
      traffic_on = 0;
      @(posedge clk);
      model_reset();
      early_doorbell = 1;
      init_cycles = 0;
      while (!init_done) begin
        @(posedge clk);
        init_cycles++;
        if (!init_done && (dbell_ready || actreq_ready || rqpi_ready || act_valid)) begin
          errors++;
          $error("port open during initialization: %b%b%b%b", dbell_ready, actreq_ready,
                 rqpi_ready, act_valid);
        end
      end
      if (init_cycles > `DN_INIT_CYCLES) begin
        errors++;
        $error("initialization took %0d cycles", init_cycles);
      end
      create_all();
      traffic_on = 1;
      repeat (TRAFFIC_CYCLES / 2) @(posedge clk);
      refused_creates();
      repeat (TRAFFIC_CYCLES / 2) @(posedge clk);
      race_case();
      traffic_on = 1;
      repeat (QUIET_CYCLES) @(posedge clk);
      if (round == ROUNDS - 1) begin
        modify_case();
        drain_and_check("final");
      end else if (round == 0) begin
        drain_and_check("round 0");
      end else begin
        // reset in mid-traffic
        @(posedge clk);
      end
    end
    if (errors == 0) begin
      $display("PASS %0d doorbells, %0d acts, %0d takes, %0d flushes, %0d stale clears", doorbells,
               acts, takes, flushes, races);
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

  // first cycle after initialization: a doorbell held from reset is taken
  logic init_done_last = 1'b0;
  always @(posedge clk) begin
    init_done_last <= init_done;
    if (!rst && init_done && !init_done_last && !dbell_ready && dbell_valid) begin
      errors++;
      $error("doorbell refused in the first cycle after initialization");
    end
  end

  initial begin
    #20_000_000;
    $error("FAIL timeout");
    $finish;
  end

endmodule
