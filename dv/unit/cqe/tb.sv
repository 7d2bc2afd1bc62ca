// ----------------------------------------------------------------------------
// tb.sv
// Unit test of the completion engine
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module tb;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic [   `DN_CFG_W-1:0] cfg;
  wire                     init_done;
  wire  [ `DN_NUM_CNT-1:0] cnt_event;
  logic [ `DN_WRNUM_W-1:0] wr_issued;
  logic [ `DN_WRNUM_W-1:0] wr_done;
  logic                    scpl_valid;
  wire                     scpl_ready;
  logic [   `DN_CPL_W-1:0] scpl_data;
  logic                    rcpl_valid;
  wire                     rcpl_ready;
  logic [   `DN_CPL_W-1:0] rcpl_data;
  logic                    relerr_valid;
  wire                     relerr_ready;
  logic [   `DN_CPL_W-1:0] relerr_data;
  logic                    rsperr_valid;
  wire                     rsperr_ready;
  logic [   `DN_CPL_W-1:0] rsperr_data;
  logic                    dmaerr_valid;
  wire                     dmaerr_ready;
  logic [`DN_DMAERR_W-1:0] dmaerr_data;
  wire                     fatal;
  logic                    rqflush_valid;
  wire                     rqflush_ready;
  logic [  `DN_RQFL_W-1:0] rqflush_data;
  logic                    cqdb_valid;
  wire                     cqdb_ready;
  logic [  `DN_CQDB_W-1:0] cqdb_data;
  logic                    cmd_valid;
  logic [   `DN_CMD_W-1:0] cmd_data;
  wire                     cmd_done;
  wire  [             7:0] cmd_status;
  wire                     cctx_valid;
  logic                    cctx_ready;
  wire  [`DN_CTXREQ_W-1:0] cctx_data;
  logic                    cctx_rsp_valid;
  logic [`DN_CTXRSP_W-1:0] cctx_rsp_data;
  wire                     cunpin_valid;
  wire  [ `DN_UNPIN_W-1:0] cunpin_data;
  wire                     qpst_valid;
  logic                    qpst_ready;
  wire  [  `DN_QPST_W-1:0] qpst_data;
  wire                     qperr_valid;
  wire  [ `DN_QPERR_W-1:0] qperr_data;
  wire                     rspknown_valid;
  wire  [   `DN_QPN_W-1:0] rspknown_data;
  wire                     cqewr_valid;
  logic                    cqewr_ready;
  wire  [`DN_WRBEAT_W-1:0] cqewr_data;
  logic                    cqewr_rsp_valid;
  logic [`DN_WRDONE_W-1:0] cqewr_rsp_data;
  wire                     vec_valid;
  logic                    vec_ready;
  wire  [   `DN_VEC_W-1:0] vec_data;
  logic                    vec_rsp_valid;
  logic [`DN_VECRSP_W-1:0] vec_rsp_data;

  dn_cqe dut (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (init_done),
      .cnt_event        (cnt_event),
      .wr_issued        (wr_issued),
      .wr_done          (wr_done),
      .s_scpl_valid     (scpl_valid),
      .s_scpl_ready     (scpl_ready),
      .s_scpl_data      (scpl_data),
      .s_rcpl_valid     (rcpl_valid),
      .s_rcpl_ready     (rcpl_ready),
      .s_rcpl_data      (rcpl_data),
      .s_relerr_valid   (relerr_valid),
      .s_relerr_ready   (relerr_ready),
      .s_relerr_data    (relerr_data),
      .s_rsperr_valid   (rsperr_valid),
      .s_rsperr_ready   (rsperr_ready),
      .s_rsperr_data    (rsperr_data),
      .s_dmaerr_valid   (dmaerr_valid),
      .s_dmaerr_ready   (dmaerr_ready),
      .s_dmaerr_data    (dmaerr_data),
      .fatal            (fatal),
      .s_rqflush_valid  (rqflush_valid),
      .s_rqflush_ready  (rqflush_ready),
      .s_rqflush_data   (rqflush_data),
      .s_cqdb_valid     (cqdb_valid),
      .s_cqdb_ready     (cqdb_ready),
      .s_cqdb_data      (cqdb_data),
      .s_cmd_valid      (cmd_valid),
      .s_cmd_data       (cmd_data),
      .cmd_done         (cmd_done),
      .cmd_status       (cmd_status),
      .m_cctx_valid     (cctx_valid),
      .m_cctx_ready     (cctx_ready),
      .m_cctx_data      (cctx_data),
      .s_cctx_rsp_valid (cctx_rsp_valid),
      .s_cctx_rsp_data  (cctx_rsp_data),
      .m_cunpin_valid   (cunpin_valid),
      .m_cunpin_data    (cunpin_data),
      .m_qpst_valid     (qpst_valid),
      .m_qpst_ready     (qpst_ready),
      .m_qpst_data      (qpst_data),
      .m_qperr_valid    (qperr_valid),
      .m_qperr_data     (qperr_data),
      .qperr_room       (1'b1),
      .m_rspknown_valid (rspknown_valid),
      .m_rspknown_data  (rspknown_data),
      .m_cqewr_valid    (cqewr_valid),
      .m_cqewr_ready    (cqewr_ready),
      .m_cqewr_data     (cqewr_data),
      .s_cqewr_rsp_valid(cqewr_rsp_valid),
      .s_cqewr_rsp_data (cqewr_rsp_data),
      .m_vec_valid      (vec_valid),
      .m_vec_ready      (vec_ready),
      .m_vec_data       (vec_data),
      .s_vec_rsp_valid  (vec_rsp_valid),
      .s_vec_rsp_data   (vec_rsp_data)
  );

  // ==========================================================================
  // Settings of the test
  // ==========================================================================
  localparam int CFG_EQ_ENABLE = 388;
  localparam longint EQ_BASE = 64'h3000_0000;
  localparam int EQ_LOG = 4;
  localparam int EQ_VEC = 9;
  localparam int CQ_A = 3;
  localparam longint BASE_A = 64'h1_0000_0000;
  localparam int LOG_A = 2;
  localparam int VEC_A = 5;
  localparam int CQ_B = 700;
  localparam longint BASE_B = 64'h2000_0040;
  localparam int LOG_B = 3;
  localparam int VEC_B = 6;

  function automatic longint vec_address(input int v);
    return 64'h9000_0000 + 64'(16 * v) + 64'(4 * (v % 8));
  endfunction
  function automatic bit [31:0] vec_value(input int v);
    return 32'ha000_0000 + v;
  endfunction

  int     errors = 0;
  longint cycle = 0;
  bit     vec_masked [64];
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Host memory and write responses
  // ==========================================================================
  byte unsigned mem                [longint];
  longint       rsp_due            [$];
  int           beats = 0;
  int           responses = 0;
  int           interrupts         [int];
  int           cq_beats_a = 0;
  int           cq_beats_b = 0;
  int           cq_resp_b = 0;
  int           resp_b_at_interrupt[$];
  int           beat_cq            [$];
  int           last_cqe_beat      [int];
  int           event_beat         [int];

  always @(posedge clk) begin
    cqewr_ready     <= $urandom_range(3) != 0;
    cqewr_rsp_valid <= 1'b0;
    if (rst) begin
      rsp_due.delete();
      beat_cq.delete();
    end else begin
      if (cqewr_valid && cqewr_ready) begin
        automatic longint a = cqewr_data[`DN_WRBEAT_ADDR];
        automatic int cq = -1;
        automatic logic [127:0] strobes = cqewr_data[`DN_WRBEAT_STRB];
        automatic logic [1023:0] bytes = cqewr_data[`DN_WRBEAT_DATA];
        beats++;
        for (int b = 0; b < 128; b++) begin
          if (strobes[b]) mem[a+b] = bytes[8*b+:8];
        end
        if (a >= BASE_B - 64 && a < BASE_B + 64 * 8) begin
          cq = CQ_B;
          cq_beats_b++;
          for (int half = 0; half < 2; half++) begin
            if (strobes[64*half]) begin
              last_cqe_beat[int'(bytes[512*half+:14])] = beats;
            end
          end
        end
        if (a >= (EQ_BASE & ~64'h7f) && a < EQ_BASE + 16 * (1 << EQ_LOG)) begin
          for (int part = 0; part < 8; part++) begin
            if (strobes[16*part]) begin
              event_beat[int'(bytes[128*part+32+:24])] = beats;
            end
          end
        end
        for (int v = 0; v < 64; v++) begin
          if (a == (vec_address(
                  v
              ) & ~64'h7f) && cqewr_data[`DN_WRBEAT_STRB] == (128'hf << (vec_address(
                  v
              ) & 64'h7f))) begin
            interrupts[v] = interrupts.exists(v) ? interrupts[v] + 1 : 1;
            if (v == VEC_B) resp_b_at_interrupt.push_back(cq_resp_b);
          end
        end
        beat_cq.push_back(cq);
        rsp_due.push_back(cycle + $urandom_range(30));
      end
      if (rsp_due.size() != 0 && rsp_due[0] <= cycle) begin
        void'(rsp_due.pop_front());
        if (beat_cq.pop_front() == CQ_B) cq_resp_b++;
        cqewr_rsp_valid <= 1'b1;
        cqewr_rsp_data  <= '0;
        responses++;
      end
    end
  end

  // vector table, fixed latency 2
  logic [5:0] vec_stage      [2];
  logic       vec_stage_valid[2];
  always @(posedge clk) begin
    vec_ready <= 1'b1;
    vec_stage_valid[0] <= !rst && vec_valid && vec_ready;
    vec_stage[0] <= vec_data;
    vec_stage_valid[1] <= vec_stage_valid[0];
    vec_stage[1] <= vec_stage[0];
    vec_rsp_valid <= vec_stage_valid[1];
    vec_rsp_data <= {vec_masked[vec_stage[1]], vec_value(vec_stage[1]), vec_address(vec_stage[1])};
  end

  // context cache: answers after a random delay, one retry now and then
  typedef struct {
    longint due;
    logic [`DN_CTXREQ_W-1:0] req;
  } ctx_t;
  ctx_t                   ctx_queue   [$];
  int                     rcqn_of     [int];
  bit                     no_qp       [int];
  int                     lookups = 0;
  wire  [            7:0] lookup_tag = cctx_data[`DN_CTXREQ_TAG];
  logic [ `DN_QPST_W-1:0] qpst_seen   [$];
  logic [`DN_QPERR_W-1:0] qperr_seen  [$];
  longint                 qperr_cycle [int];
  int                     known_seen  [$];
  longint                 known_cycle [int];

  always @(posedge clk) begin
    cctx_ready     <= $urandom_range(2) != 0;
    qpst_ready     <= $urandom_range(2) != 0;
    cctx_rsp_valid <= 1'b0;
    if (!rst) begin
      if (cctx_valid && cctx_ready) begin
        automatic ctx_t c;
        c.due = cycle + 2 + $urandom_range(20);
        c.req = cctx_data;
        ctx_queue.push_back(c);
        lookups++;
        // an error's lookup pins its slot for the commit stage, a flush's does not
        if (cctx_data[`DN_CTXREQ_PIN] != (lookup_tag[2] ? `DN_PIN_NONE : `DN_PIN_SHORT)) begin
          errors++;
          $error("context lookup with pin kind %0d for tag %0d", cctx_data[`DN_CTXREQ_PIN],
                 lookup_tag);
        end
      end
      if (ctx_queue.size() != 0 && ctx_queue[0].due <= cycle) begin
        automatic ctx_t c = ctx_queue.pop_front();
        automatic int q = c.req[`DN_CTXREQ_QPN];
        automatic logic [`DN_QPC_CONN_W-1:0] conn = '0;
        conn[`DN_QPC_RCQN] = rcqn_of.exists(q) ? rcqn_of[q] : 0;
        cctx_rsp_valid <= 1'b1;
        cctx_rsp_data <= '0;
        cctx_rsp_data[`DN_CTXRSP_STATUS] <= ($urandom_range(4) == 0) ? `DN_CTXS_RETRY :
            no_qp.exists(q) ? `DN_CTXS_NO_QP : `DN_CTXS_OK;
        cctx_rsp_data[`DN_CTXRSP_CSLOT] <= 11'(q + 5);
        cctx_rsp_data[`DN_CTXRSP_TAG] <= c.req[`DN_CTXREQ_TAG];
        cctx_rsp_data[`DN_CTXRSP_QPN] <= 14'(q);
        cctx_rsp_data[`DN_CTXRSP_CONN] <= conn;
      end
      if (qpst_valid && qpst_ready) qpst_seen.push_back(qpst_data);
      if (qperr_valid) begin
        qperr_seen.push_back(qperr_data);
        qperr_cycle[int'(qperr_data[`DN_QPERR_QPN])] = cycle;
      end
      if (rspknown_valid) begin
        known_seen.push_back(int'(rspknown_data));
        known_cycle[int'(rspknown_data)] = cycle;
      end
    end
  end

  // doorbell manager: each QP error notice is answered with one receive
  // flush range, empty unless the test gives one for the QP, and held back
  // while flush_hold is set
  int unsigned           flush_ci_of  [int];
  int unsigned           flush_pi_of  [int];
  bit                    flush_failed_of[int];
  logic [`DN_RQFL_W-1:0] flush_queue  [$];
  bit                    flush_hold = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      rqflush_valid <= 1'b0;
      flush_queue.delete();
    end else begin
      if (qperr_valid) begin
        automatic int q = int'(qperr_data[`DN_QPERR_QPN]);
        automatic logic [`DN_RQFL_W-1:0] range = '0;
        range[`DN_RQFL_QPN] = 14'(q);
        range[`DN_RQFL_CI]  = 16'(flush_ci_of.exists(q) ? flush_ci_of[q] : 0);
        range[`DN_RQFL_PI]  = 16'(flush_pi_of.exists(q) ? flush_pi_of[q] : 0);
        range[`DN_RQFL_FAILED] = flush_failed_of.exists(q) && flush_failed_of[q];
        flush_queue.push_back(range);
      end
      if (!rqflush_valid || rqflush_ready) begin
        rqflush_valid <= 1'b0;
        if (flush_queue.size() != 0 && !flush_hold) begin
          rqflush_valid <= 1'b1;
          rqflush_data  <= flush_queue.pop_front();
        end
      end
    end
  end

  // a retried lookup is asked again, as the context cache expects
  int counted[16];
  always @(posedge clk) begin
    for (int i = 0; i < 16; i++) if (!rst && cnt_event[i]) counted[i]++;
  end

  // ==========================================================================
  // Stimulus tasks
  // ==========================================================================
  // A task that lowers a valid waits one more cycle before it returns, so the
  // next task never raises that valid in the same time step. Verilator
  // applies two nonblocking assignments of one process to one variable in
  // one time step in the order of the statements in the source, not in the
  // order they ran, and the valid would stay low.
  task automatic command(input int op, input int a0, input int a1, input int a2, input int a3,
                         input int a4, input int expect_status);
    int waited = 0;
    @(posedge clk);
    cmd_valid <= 1'b1;
    cmd_data <= '0;
    cmd_data[`DN_CMD_OP] <= op[3:0];
    cmd_data[`DN_CMD_ARG0] <= a0;
    cmd_data[`DN_CMD_ARG1] <= a1;
    cmd_data[`DN_CMD_ARG2] <= a2;
    cmd_data[`DN_CMD_ARG3] <= a3;
    cmd_data[`DN_CMD_ARG4] <= a4;
    @(posedge clk);
    cmd_valid <= 1'b0;
    while (!cmd_done && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (!cmd_done || cmd_status != expect_status[7:0]) begin
      errors++;
      $error("command %0d on %0d: done %0d status %0d, expected %0d", op, a0, cmd_done, cmd_status,
             expect_status);
    end
  endtask

  // A QP command is offered for one cycle, as the command register
  // broadcasts it, and is answered with status 0 once the error unit has
  // taken it. The next command waits for the answer, as the register does.
  int          cmd_answers = 0;
  logic  [7:0] cmd_last_status;

  always @(posedge clk) begin
    if (!rst && cmd_done) begin
      cmd_answers++;
      cmd_last_status = cmd_status;
    end
  end

  task automatic offer_qp_command(input int op, input int qpn, input int state);
    @(posedge clk);
    cmd_valid <= 1'b1;
    cmd_data <= '0;
    cmd_data[`DN_CMD_OP] <= op[3:0];
    cmd_data[`DN_CMD_ARG0] <= qpn;
    cmd_data[`DN_CMD_ARG1] <= state;
    @(posedge clk);
    cmd_valid <= 1'b0;
  endtask

  task automatic await_answer(input int answers_before, input int limit, input string what);
    int waited = 0;
    while (cmd_answers == answers_before && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    @(posedge clk);
    if (cmd_answers != answers_before + 1 || cmd_last_status != `DN_CMDS_OK) begin
      errors++;
      $error("%s: %0d answers, status %0d", what, cmd_answers - answers_before, cmd_last_status);
    end
  endtask

  task automatic qp_command(input int op, input int qpn, input int state, input int limit);
    int answers_before = cmd_answers;
    offer_qp_command(op, qpn, state);
    await_answer(answers_before, limit, $sformatf("command %0d on %0d", op, qpn));
  endtask

  task automatic wait_relerr_taken();
    int waited = 0;
    @(negedge clk);
    while (!relerr_ready && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    expect_true(relerr_ready, "QP error not taken");
  endtask

  task automatic send_cpl(input bit recv, input int cq, input int qpn, input int idx,
                          input int status, input bit solicited);
    logic [`DN_CPL_W-1:0] c = '0;
    c[`DN_CPL_QPN]      = qpn[13:0];
    c[`DN_CPL_CQN]      = cq[9:0];
    c[`DN_CPL_OPCODE]   = recv ? `DN_CQE_OP_RECV : 8'd2;
    c[`DN_CPL_STATUS]   = status[7:0];
    c[`DN_CPL_INDEX]    = idx[15:0];
    c[`DN_CPL_FLAGS]    = {solicited, 7'(recv ? 0 : 1)};
    c[`DN_CPL_BYTE_LEN] = 32'(64 * idx);
    c[`DN_CPL_IMM]      = 32'h1234_0000 + idx;
    if (recv) begin
      rcpl_valid <= 1'b1;
      rcpl_data  <= c;
      @(negedge clk);
      while (!rcpl_ready) @(negedge clk);
      @(posedge clk);
      rcpl_valid <= 1'b0;
      @(posedge clk);
    end else begin
      scpl_valid <= 1'b1;
      scpl_data  <= c;
      @(negedge clk);
      while (!scpl_ready) @(negedge clk);
      @(posedge clk);
      scpl_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic ring_cq(input int cq, input int ci, input bit arm);
    cqdb_valid <= 1'b1;
    cqdb_data  <= {16'(ci), 10'(cq), arm ? `DN_CQDBK_ARM : `DN_CQDBK_CI};
    @(negedge clk);
    while (!cqdb_ready) @(negedge clk);
    @(posedge clk);
    cqdb_valid <= 1'b0;
    @(posedge clk);
  endtask

  // CQE in host memory against the model
  task automatic check_cqe(input longint base, input int log2, input int pi, input int qpn,
                           input int idx, input int status, input bit recv, input string what);
    longint a = base + 64 * (pi % (1 << log2));
    bit [511:0] cqe;
    bit phase = ((pi >> log2) % 2) == 0;
    for (int b = 0; b < 64; b++) cqe[8*b+:8] = mem.exists(a + b) ? mem[a+b] : 8'h00;
    if (cqe[`DN_CQE_QPN] != qpn || cqe[`DN_CQE_STATUS] != status ||
        cqe[`DN_CQE_WQE_IDX] != idx || cqe[`DN_CQE_PHASE] != phase ||
        cqe[`DN_CQE_OPCODE] != (recv ? `DN_CQE_OP_RECV : 8'd2)) begin
      errors++;
      $error("%s: CQE %0d at %h reads QPN %0d status %0d index %0d phase %0d", what, pi, a,
             cqe[`DN_CQE_QPN], cqe[`DN_CQE_STATUS], cqe[`DN_CQE_WQE_IDX], cqe[`DN_CQE_PHASE]);
    end
  endtask

  task automatic check_eqe(input int n, input int kind, input int syndrome, input int number);
    longint a = EQ_BASE + 16 * (n % (1 << EQ_LOG));
    bit phase = ((n >> EQ_LOG) % 2) == 0;
    bit [127:0] e;
    for (int b = 0; b < 16; b++) e[8*b+:8] = mem.exists(a + b) ? mem[a+b] : 8'h00;
    if (e[`DN_EQE_TYPE] != kind || e[`DN_EQE_SYNDROME] != syndrome ||
        e[`DN_EQE_NUMBER] != number || e[`DN_EQE_PHASE] != phase) begin
      errors++;
      $error("event %0d reads type %0d syndrome %0d number %0d phase %0d", n, e[`DN_EQE_TYPE],
             e[`DN_EQE_SYNDROME], e[`DN_EQE_NUMBER], e[`DN_EQE_PHASE]);
    end
  endtask

  function automatic int event_number(input int n);
    longint a = EQ_BASE + 16 * (n % (1 << EQ_LOG));
    bit [127:0] e;
    for (int b = 0; b < 16; b++) e[8*b+:8] = mem.exists(a + b) ? mem[a+b] : 8'h00;
    return int'(e[`DN_EQE_NUMBER]);
  endfunction

  task automatic check_no_eqe(input int n);
    longint a = EQ_BASE + 16 * (n % (1 << EQ_LOG));
    bit phase = ((n >> EQ_LOG) % 2) == 0;
    if (mem.exists(a + 15) && mem[a+15][7] == phase) begin
      errors++;
      $error("event %0d written, none expected", n);
    end
  endtask

  // one notice, held until the engine takes it
  task automatic send_dmaerr(input logic [2:0] client, input bit write, input logic [1:0] owner,
                             input logic [13:0] qpn);
    int waited = 0;
    dmaerr_valid                     <= 1'b1;
    dmaerr_data                      <= '0;
    dmaerr_data[`DN_DMAERR_CLIENT]   <= client;
    dmaerr_data[`DN_DMAERR_WRITE]    <= write;
    dmaerr_data[`DN_DMAERR_OWNER]    <= owner;
    dmaerr_data[`DN_DMAERR_QPN]      <= qpn;
    @(negedge clk);
    while (!dmaerr_ready && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    expect_true(dmaerr_ready, "error notice not taken");
    @(posedge clk);
    dmaerr_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic expect_true(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // The responder holds each QP error notice until every error queued before
  // it there has been taken, of its own QP or of another. Four QPs' errors
  // wait for their flush ranges and three more fill the work queue, and
  // every responder error must still be taken: a CQE of a noticed QP, a CQE
  // and an error without one of two new QPs, and an error without a CQE of a
  // QP still waiting in the work queue. The last is answered on rspknown,
  // and only after that QP's notice.
  //
  // Reliability holds its notices behind an error that waits, so two
  // reliability errors of new QPs must be taken as well and parked. A move
  // to ERROR of the first adds no second transition, and a responder error
  // without a CQE of the second takes over its transition with the parked
  // status, with no answer on rspknown.
  bit error_room_only = 1'b0;
  initial error_room_only = $test$plusargs("error_room_only");

  task automatic offer_rsperr(input int qpn, input bit receive, input int status, input int idx,
                              input string what);
    int waited = 0;
    rsperr_valid <= 1'b1;
    rsperr_data  <= '0;
    rsperr_data[`DN_CPL_QPN]    <= 14'(qpn);
    rsperr_data[`DN_CPL_CQN]    <= 10'(CQ_B);
    rsperr_data[`DN_CPL_OPCODE] <= receive ? `DN_CQE_OP_RECV : 8'd0;
    rsperr_data[`DN_CPL_STATUS] <= 8'(status);
    rsperr_data[`DN_CPL_INDEX]  <= 16'(idx);
    @(negedge clk);
    while (!rsperr_ready && waited < 300) begin
      @(negedge clk);
      waited++;
    end
    expect_true(rsperr_ready, $sformatf("%s not taken while the error queue is full", what));
    @(posedge clk);
    rsperr_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic offer_relerr(input int qpn, input int status, input int idx);
    relerr_valid <= 1'b1;
    relerr_data  <= '0;
    relerr_data[`DN_CPL_QPN]    <= 14'(qpn);
    relerr_data[`DN_CPL_CQN]    <= 10'(CQ_B);
    relerr_data[`DN_CPL_OPCODE] <= 8'd2;
    relerr_data[`DN_CPL_STATUS] <= 8'(status);
    relerr_data[`DN_CPL_INDEX]  <= 16'(idx);
    wait_relerr_taken();
    @(posedge clk);
    relerr_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic error_room();
    automatic bit seen[int];
    automatic bit noticed_early[int];
    int noticed;
    int waiting = -1;
    int answers_before;
    for (int q = 200; q < 211; q++) rcqn_of[q] = CQ_B;
    flush_hold = 1'b1;
    for (int q = 200; q < 207; q++) send_dmaerr(`DN_DMAC_CQEWR, 1'b1, `DN_DMAO_QP, 14'(q));
    repeat (300) @(posedge clk);
    expect_true(qperr_seen.size() == 4,
                $sformatf("%0d notices with every flush held, expected 4", qperr_seen.size()));
    noticed = int'(qperr_seen[0][`DN_QPERR_QPN]);
    foreach (qperr_seen[n]) noticed_early[int'(qperr_seen[n][`DN_QPERR_QPN])] = 1'b1;
    for (int q = 200; q < 207; q++) if (waiting < 0 && !noticed_early.exists(q)) waiting = q;

    offer_rsperr(noticed, 1'b1, `DN_CQS_LOC_ACCESS_ERR, 3, "error CQE of a noticed QP");
    offer_rsperr(207, 1'b1, `DN_CQS_REM_INV_REQ_ERR, 0, "error CQE of a new QP");
    offer_rsperr(208, 1'b0, `DN_CQS_REM_ACCESS_ERR, 0, "error of a new QP without a CQE");
    offer_rsperr(waiting, 1'b0, `DN_CQS_REM_ACCESS_ERR, 0,
                 "error without a CQE of a QP in the work queue");
    offer_relerr(209, `DN_CQS_REM_ACCESS_ERR, 6);
    offer_relerr(210, `DN_CQS_RETRY_EXC_ERR, 9);
    answers_before = cmd_answers;
    offer_qp_command(`DN_CMD_QP_MODIFY, 209, `DN_QPS_ERROR);
    offer_rsperr(210, 1'b0, `DN_CQS_REM_OP_ERR, 0, "error without a CQE of a parked QP");
    repeat (50) @(posedge clk);
    expect_true(known_seen.size() == 0, "answer on rspknown ahead of its QP's notice");
    flush_hold = 1'b0;
    await_answer(answers_before, 3000, "move to ERROR of a parked QP");

    repeat (3000) @(posedge clk);
    check_cqe(BASE_B, LOG_B, 0, noticed, 3, `DN_CQS_LOC_ACCESS_ERR, 1, "error CQE of a noticed QP");
    check_cqe(BASE_B, LOG_B, 1, 207, 0, `DN_CQS_REM_INV_REQ_ERR, 1, "error CQE of a new QP");
    check_cqe(BASE_B, LOG_B, 2, 209, 6, `DN_CQS_REM_ACCESS_ERR, 0, "parked reliability error");
    check_cqe(BASE_B, LOG_B, 3, 210, 9, `DN_CQS_RETRY_EXC_ERR, 0, "parked reliability error");
    expect_true(qpst_seen.size() == 11,
                $sformatf("%0d state changes for 11 QP errors", qpst_seen.size()));
    for (int n = 0; n < 11; n++) begin
      automatic int q = event_number(n);
      expect_true(q >= 200 && q < 211 && !seen.exists(q), $sformatf("event %0d names %0d", n, q));
      seen[q] = 1'b1;
      if (q == 209) check_eqe(n, `DN_EV_QP_ERROR, `DN_CQS_REM_ACCESS_ERR, 209);
      if (q == 210) check_eqe(n, `DN_EV_QP_ERROR, `DN_CQS_RETRY_EXC_ERR, 210);
    end
    expect_true(known_seen.size() == 1 && known_seen[0] == waiting,
                $sformatf("%0d answers on rspknown, expected one for QP %0d", known_seen.size(),
                          waiting));
    expect_true(known_cycle.exists(waiting) && qperr_cycle.exists(waiting) &&
                known_cycle[waiting] > qperr_cycle[waiting],
                "answer on rspknown not after its QP's notice");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    automatic int eq_n = 0;
    int base_interrupts;
    int beats_before;
    scpl_valid <= 0;
    rcpl_valid <= 0;
    relerr_valid <= 0;
    rsperr_valid <= 0;
    dmaerr_valid <= 0;
    cqdb_valid <= 0;
    cmd_valid <= 0;
    wr_issued <= 0;
    wr_done <= 0;
    cfg <= '0;
    cfg[`DN_CFG_ENABLE] <= 1'b1;
    cfg[`DN_CFG_EQ_BASE] <= EQ_BASE;
    cfg[`DN_CFG_EQ_LOG] <= EQ_LOG;
    cfg[`DN_CFG_EQ_VECTOR] <= EQ_VEC;
    cfg[CFG_EQ_ENABLE] <= 1'b1;
    cfg[`DN_CFG_TIMER_TICK] <= 16'd4;
    foreach (vec_masked[v]) vec_masked[v] = 0;

    // reset in mid-traffic, then a completion waiting in the first cycle
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (1500) @(posedge clk);
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    scpl_valid <= 1'b1;
    scpl_data <= '0;
    @(posedge clk);
    while (!init_done) begin
      expect_true(!scpl_ready, "completion taken during initialization");
      @(posedge clk);
    end
    expect_true(scpl_ready, "completion not taken in the first cycle after initialization");
    // taken at this edge, so withdrawn at once
    scpl_valid <= 1'b0;

    // CQ commands
    command(`DN_CMD_CQ_CREATE, CQ_A, BASE_A[31:0], BASE_A[63:32], LOG_A | (VEC_A << 4) | (2 << 16),
            0, 0);
    command(`DN_CMD_CQ_CREATE, CQ_B, BASE_B[31:0], BASE_B[63:32], LOG_B | (VEC_B << 4) | (2 << 16),
            3, 0);
    command(`DN_CMD_CQ_CREATE, 1024, 0, 0, 0, 0, 2);
    command(`DN_CMD_CQ_DESTROY, 5, 0, 0, 0, 0, 2);

    if (error_room_only) begin
      error_room();
      if (errors == 0) $display("PASS %0d beats, %0d lookups", beats, lookups);
      else $display("FAIL %0d errors", errors);
      $finish;
    end

    // a CQE waits until every earlier host write has its response
    wr_issued <= 16'd50;
    wr_done   <= 16'd40;
    for (int i = 0; i < 3; i++) send_cpl(0, CQ_A, 11, i, 0, 0);
    repeat (60) @(posedge clk);
    expect_true(beats == 0, "CQE written before the writes it covers completed");
    wr_done <= 16'd50;
    repeat (60) @(posedge clk);
    for (int i = 0; i < 3; i++) check_cqe(BASE_A, LOG_A, i, 11, i, 0, 0, "hold");

    // phase across the wrap, then overflow, CQ error event and its interrupt
    ring_cq(CQ_A, 3, 0);
    for (int i = 3; i < 7; i++) send_cpl(0, CQ_A, 11, i, 0, 0);
    repeat (80) @(posedge clk);
    for (int i = 3; i < 7; i++) check_cqe(BASE_A, LOG_A, i, 11, i, 0, 0, "wrap");
    base_interrupts = interrupts.exists(EQ_VEC) ? interrupts[EQ_VEC] : 0;
    send_cpl(0, CQ_A, 11, 7, 0, 0);
    send_cpl(0, CQ_A, 11, 8, 0, 0);
    repeat (100) @(posedge clk);
    expect_true(counted[`DN_CNT_CQ_OVERFLOW] == 2, "overflow not counted twice");
    check_cqe(BASE_A, LOG_A, 6, 11, 6, 0, 0, "after overflow");
    check_eqe(eq_n++, `DN_EV_CQ_ERROR, 0, CQ_A);
    expect_true(interrupts.exists(EQ_VEC) && interrupts[EQ_VEC] == base_interrupts + 1,
                "no interrupt after the CQ error event");

    // moderation by count: two CQEs, one interrupt after both responses
    ring_cq(CQ_B, 0, 1);
    send_cpl(1, CQ_B, 20, 0, 0, 0);
    repeat (40) @(posedge clk);
    expect_true(!interrupts.exists(VEC_B), "interrupt before the moderation count");
    send_cpl(1, CQ_B, 20, 1, 0, 0);
    repeat (100) @(posedge clk);
    expect_true(interrupts.exists(VEC_B) && interrupts[VEC_B] == 1, "no interrupt at the count");
    expect_true(resp_b_at_interrupt.size() == 1 && resp_b_at_interrupt[0] >= 2,
                "interrupt before its CQE's write response");

    // moderation by time: one CQE, the interrupt follows after 3 ticks
    ring_cq(CQ_B, 2, 1);
    send_cpl(1, CQ_B, 20, 2, 0, 0);
    repeat (3000) @(posedge clk);
    expect_true(interrupts[VEC_B] == 2, "no interrupt after the moderation time");

    // a masked vector sends nothing
    vec_masked[VEC_B] = 1;
    ring_cq(CQ_B, 3, 1);
    send_cpl(1, CQ_B, 20, 3, 0, 0);
    send_cpl(1, CQ_B, 20, 4, 0, 0);
    repeat (200) @(posedge clk);
    expect_true(interrupts[VEC_B] == 2, "interrupt sent on a masked vector");
    expect_true(counted[`DN_CNT_INTERRUPT] == 3, "interrupt counter");
    vec_masked[VEC_B] = 0;

    // QP commands seen on the command stream leave later errors to pass
    qp_command(`DN_CMD_QP_CREATE, 77, 0, 5);
    qp_command(`DN_CMD_QP_MODIFY, 78, `DN_QPS_RESET, 5);
    repeat (20) @(posedge clk);

    // QP error: state change once, broadcast with the slot, then receive
    // flush of indices 5 to 7 in order on the receive CQ, the first marked
    // failed with status 6, then the event
    rcqn_of[77] = CQ_B;
    flush_ci_of[77] = 5;
    flush_pi_of[77] = 8;
    flush_failed_of[77] = 1'b1;
    flush_hold = 1'b1;
    ring_cq(CQ_B, 5, 0);
    relerr_valid <= 1'b1;
    relerr_data  <= '0;
    relerr_data[`DN_CPL_QPN]    <= 14'd77;
    relerr_data[`DN_CPL_STATUS] <= `DN_CQS_RETRY_EXC_ERR;
    wait_relerr_taken();
    @(posedge clk);
    relerr_data[`DN_CPL_QPN] <= 14'd77;
    wait_relerr_taken();
    @(posedge clk);
    relerr_valid <= 1'b0;
    repeat (200) @(posedge clk);
    expect_true(qpst_seen.size() == 1 && qpst_seen[0] == {`DN_QPS_ERROR, 14'd77},
                "QP error state not sent exactly once");
    expect_true(qperr_seen.size() == 1 && qperr_seen[0][`DN_QPERR_QPN] == 14'd77 &&
                qperr_seen[0][`DN_QPERR_CSLOT] == 11'd82 &&
                qperr_seen[0][`DN_QPERR_RCQN] == `DN_CQN_W'(CQ_B),
                "QP error broadcast missing or wrong slot or receive CQ");
    check_no_eqe(eq_n);
    flush_hold = 1'b0;
    repeat (200) @(posedge clk);
    for (int i = 0; i < 3; i++) check_cqe(BASE_B, LOG_B, 5 + i, 77, 5 + i, i == 0 ? 6 : 4, 1, "flush");
    check_eqe(eq_n++, `DN_EV_QP_ERROR, `DN_CQS_RETRY_EXC_ERR, 77);
    expect_true(event_beat.exists(77) && last_cqe_beat.exists(77) &&
                event_beat[77] > last_cqe_beat[77], "QP error event ahead of its flush CQEs");

    // error completions: behind the QP's earlier completion, ahead of its flushes
    rcqn_of[79] = CQ_B;
    flush_ci_of[79] = 2;
    flush_pi_of[79] = 4;
    flush_hold = 1'b1;
    ring_cq(CQ_B, 8, 0);
    wr_issued <= 16'd60;
    beats_before = cq_beats_b;
    send_cpl(1, CQ_B, 79, 0, 0, 0);
    rsperr_valid <= 1'b1;
    rsperr_data  <= '0;
    rsperr_data[`DN_CPL_QPN]    <= 14'd79;
    rsperr_data[`DN_CPL_CQN]    <= 10'(CQ_B);
    rsperr_data[`DN_CPL_OPCODE] <= `DN_CQE_OP_RECV;
    rsperr_data[`DN_CPL_STATUS] <= `DN_CQS_REM_INV_REQ_ERR;
    rsperr_data[`DN_CPL_INDEX]  <= 16'd1;
    @(negedge clk);
    while (!rsperr_ready) @(negedge clk);
    @(posedge clk);
    rsperr_data[`DN_CPL_QPN]    <= 14'd80;
    rsperr_data[`DN_CPL_OPCODE] <= 8'd0;
    @(negedge clk);
    while (!rsperr_ready) @(negedge clk);
    @(posedge clk);
    rsperr_valid <= 1'b0;
    relerr_valid <= 1'b1;
    relerr_data  <= '0;
    relerr_data[`DN_CPL_QPN]    <= 14'd81;
    relerr_data[`DN_CPL_CQN]    <= 10'(CQ_B);
    relerr_data[`DN_CPL_OPCODE] <= 8'd2;
    relerr_data[`DN_CPL_STATUS] <= `DN_CQS_RETRY_EXC_ERR;
    relerr_data[`DN_CPL_INDEX]  <= 16'd4;
    wait_relerr_taken();
    @(posedge clk);
    relerr_valid <= 1'b0;
    repeat (100) @(posedge clk);
    expect_true(cq_beats_b == beats_before,
                "error CQE written ahead of an earlier completion of its QP");
    check_no_eqe(eq_n);
    flush_hold = 1'b0;
    repeat (100) @(posedge clk);
    wr_done <= 16'd60;
    repeat (200) @(posedge clk);
    check_cqe(BASE_B, LOG_B, 8, 79, 0, 0, 1, "before the error");
    check_cqe(BASE_B, LOG_B, 9, 79, 1, `DN_CQS_REM_INV_REQ_ERR, 1, "receive error");
    check_cqe(BASE_B, LOG_B, 10, 81, 4, `DN_CQS_RETRY_EXC_ERR, 0, "send error");
    for (int i = 0; i < 2; i++) check_cqe(BASE_B, LOG_B, 11 + i, 79, 2 + i, 4, 1, "error flush");
    expect_true(event_beat.exists(79) && event_beat[79] > last_cqe_beat[79],
                "QP error event ahead of its flush CQEs");
    expect_true(qpst_seen.size() == 4 && qpst_seen[1] == {`DN_QPS_ERROR, 14'd79} &&
                qpst_seen[2] == {`DN_QPS_ERROR, 14'd80} && qpst_seen[3] == {`DN_QPS_ERROR, 14'd81},
                "errors not sent to ERROR in order");
    eq_n += 3;

    // error on a CQE write names its QP
    send_dmaerr(`DN_DMAC_CQEWR, 1'b1, `DN_DMAO_QP, 14'd88);
    repeat (200) @(posedge clk);
    expect_true(qpst_seen.size() == 5 && qpst_seen[4] == {`DN_QPS_ERROR, 14'd88},
                "CQE write error did not move its QP to ERROR");
    check_eqe(eq_n++, `DN_EV_QP_ERROR, `DN_CQS_LOC_ACCESS_ERR, 88);
    expect_true(counted[`DN_CNT_CQE] == 7 + 5 + 3 + 5, "CQE counter");
    expect_true(!fatal, "FATAL set by a QP error");

    // every requester error of the error table: its CQE, the state change and
    // an event with the status as syndrome
    begin
      automatic int statuses[6] = '{
          `DN_CQS_LOC_LEN_ERR,
          `DN_CQS_LOC_PROT_ERR,
          `DN_CQS_REM_INV_REQ_ERR,
          `DN_CQS_REM_ACCESS_ERR,
          `DN_CQS_RETRY_EXC_ERR,
          `DN_CQS_RNR_RETRY_EXC_ERR
      };
      for (int e = 0; e < 6; e++) begin
        ring_cq(CQ_B, 13 + e, 0);
        relerr_valid <= 1'b1;
        relerr_data  <= '0;
        relerr_data[`DN_CPL_QPN]    <= 14'(100 + e);
        relerr_data[`DN_CPL_CQN]    <= 10'(CQ_B);
        relerr_data[`DN_CPL_OPCODE] <= 8'd2;
        relerr_data[`DN_CPL_STATUS] <= 8'(statuses[e]);
        relerr_data[`DN_CPL_INDEX]  <= 16'(e);
        wait_relerr_taken();
        @(posedge clk);
        relerr_valid <= 1'b0;
        repeat (200) @(posedge clk);
        check_cqe(BASE_B, LOG_B, 13 + e, 100 + e, e, statuses[e], 0, "requester error");
        expect_true(qpst_seen.size() == 6 + e && qpst_seen[5+e] == {`DN_QPS_ERROR, 14'(100 + e)},
                    $sformatf("status %0d did not move its QP to ERROR", statuses[e]));
        check_eqe(eq_n++, `DN_EV_QP_ERROR, statuses[e], 100 + e);
      end
    end

    // responder errors: a remote access error took no receive WQE and
    // writes no CQE, an invalid request on a taken WQE writes one
    ring_cq(CQ_B, 19, 0);
    rsperr_valid <= 1'b1;
    rsperr_data  <= '0;
    rsperr_data[`DN_CPL_QPN]    <= 14'd110;
    rsperr_data[`DN_CPL_STATUS] <= `DN_CQS_REM_ACCESS_ERR;
    @(negedge clk);
    while (!rsperr_ready) @(negedge clk);
    @(posedge clk);
    rsperr_data[`DN_CPL_QPN]    <= 14'd111;
    rsperr_data[`DN_CPL_CQN]    <= 10'(CQ_B);
    rsperr_data[`DN_CPL_OPCODE] <= `DN_CQE_OP_RECV;
    rsperr_data[`DN_CPL_STATUS] <= `DN_CQS_REM_INV_REQ_ERR;
    rsperr_data[`DN_CPL_INDEX]  <= 16'd3;
    @(negedge clk);
    while (!rsperr_ready) @(negedge clk);
    @(posedge clk);
    rsperr_valid <= 1'b0;
    repeat (200) @(posedge clk);
    check_cqe(BASE_B, LOG_B, 19, 111, 3, `DN_CQS_REM_INV_REQ_ERR, 1, "responder error");
    // the two QPs' events come in either order
    if (event_number(eq_n) == 110) begin
      check_eqe(eq_n++, `DN_EV_QP_ERROR, `DN_CQS_REM_ACCESS_ERR, 110);
      check_eqe(eq_n++, `DN_EV_QP_ERROR, `DN_CQS_REM_INV_REQ_ERR, 111);
    end else begin
      check_eqe(eq_n++, `DN_EV_QP_ERROR, `DN_CQS_REM_INV_REQ_ERR, 111);
      check_eqe(eq_n++, `DN_EV_QP_ERROR, `DN_CQS_REM_ACCESS_ERR, 110);
    end
    expect_true(qpst_seen.size() == 13, "responder errors did not move their QPs to ERROR");

    // a burst of errors: every QP gets one state change, one notice and one event
    ring_cq(CQ_B, 20, 0);
    cfg[`DN_CFG_EQ_CI] <= 16'(eq_n);
    begin
      automatic int notices_before = qperr_seen.size();
      automatic bit seen[int];
      relerr_valid <= 1'b1;
      for (int e = 0; e < 6; e++) begin
        relerr_data                 <= '0;
        relerr_data[`DN_CPL_QPN]    <= 14'(120 + e);
        relerr_data[`DN_CPL_CQN]    <= 10'(CQ_B);
        relerr_data[`DN_CPL_OPCODE] <= 8'd0;
        relerr_data[`DN_CPL_STATUS] <= `DN_CQS_RETRY_EXC_ERR;
        relerr_data[`DN_CPL_INDEX]  <= 16'(e);
        wait_relerr_taken();
        @(posedge clk);
      end
      relerr_valid <= 1'b0;
      repeat (400) @(posedge clk);
      expect_true(qpst_seen.size() == 19, "burst of errors: state changes missing");
      expect_true(qperr_seen.size() == notices_before + 6, "burst of errors: notices missing");
      for (int n = 0; n < 6; n++) begin
        automatic int q = event_number(eq_n + n);
        expect_true(q >= 120 && q < 126 && !seen.exists(q), $sformatf("burst event %0d names %0d", n, q));
        seen[q] = 1'b1;
      end
      eq_n += 6;
    end

    // a burst of host memory errors of 12 QPs, each notice taken at once
    cfg[`DN_CFG_EQ_CI] <= 16'(eq_n);
    begin
      automatic bit seen[int];
      for (int e = 0; e < 12; e++) send_dmaerr(`DN_DMAC_CQEWR, 1'b1, `DN_DMAO_QP, 14'(130 + e));
      repeat (800) @(posedge clk);
      expect_true(qpst_seen.size() == 31, "burst of host memory errors: state changes missing");
      for (int n = 0; n < 12; n++) begin
        automatic int q = event_number(eq_n + n);
        expect_true(q >= 130 && q < 142 && !seen.exists(q),
                    $sformatf("host memory error event %0d names %0d", n, q));
        seen[q] = 1'b1;
      end
      eq_n += 12;
    end

    // a QP whose context lookup fails gets no notice and no flush range,
    // and its event is not held
    cfg[`DN_CFG_EQ_CI] <= 16'(eq_n);
    begin
      automatic int notices_before = qperr_seen.size();
      no_qp[150] = 1'b1;
      flush_hold = 1'b1;
      send_dmaerr(`DN_DMAC_CQEWR, 1'b1, `DN_DMAO_QP, 14'd150);
      repeat (200) @(posedge clk);
      expect_true(qperr_seen.size() == notices_before, "notice sent for a QP without a context");
      check_eqe(eq_n++, `DN_EV_QP_ERROR, `DN_CQS_LOC_ACCESS_ERR, 150);
      flush_hold = 1'b0;
    end

    // an error that its client reports itself changes nothing here
    send_dmaerr(`DN_DMAC_RELWR, 1'b1, `DN_DMAO_CLIENT, 14'd90);
    repeat (200) @(posedge clk);
    expect_true(qpst_seen.size() == 32 && !fatal, "client error notice acted on");

    // A QP_MODIFY to ERROR that finds every error entry waiting for its
    // flush and the work queue full is answered only once its error is
    // taken, and the next QP command follows the answer. Commands that start
    // no error are answered at once.
    cfg[`DN_CFG_EQ_CI] <= 16'(eq_n);
    begin
      automatic bit seen[int];
      automatic bit changed[int];
      automatic int answers_before;
      flush_hold = 1'b1;
      for (int q = 300; q < 307; q++) send_dmaerr(`DN_DMAC_CQEWR, 1'b1, `DN_DMAO_QP, 14'(q));
      repeat (300) @(posedge clk);
      answers_before = cmd_answers;
      offer_qp_command(`DN_CMD_QP_MODIFY, 310, `DN_QPS_ERROR);
      repeat (300) @(posedge clk);
      expect_true(cmd_answers == answers_before,
                  "move to ERROR answered while the work queue is full");
      flush_hold = 1'b0;
      await_answer(answers_before, 3000, "move to ERROR after the work queue drained");
      qp_command(`DN_CMD_QP_MODIFY, 311, `DN_QPS_ERROR, 3000);
      qp_command(`DN_CMD_QP_MODIFY, 312, `DN_QPS_RTS, 3);
      qp_command(`DN_CMD_QP_MODIFY, `DN_NUM_QP, `DN_QPS_ERROR, 3);
      qp_command(`DN_CMD_QP_CREATE, 313, 0, 5);
      repeat (1500) @(posedge clk);
      expect_true(qpst_seen.size() == 41,
                  $sformatf("%0d state changes for 9 QP errors", qpst_seen.size() - 32));
      for (int n = 32; n < qpst_seen.size(); n++) changed[int'(qpst_seen[n][`DN_QPST_QPN])] = 1'b1;
      expect_true(changed.exists(310) && changed.exists(311),
                  "move to ERROR by command sent no state change");
      for (int n = 0; n < 9; n++) begin
        automatic int q = event_number(eq_n + n);
        expect_true(((q >= 300 && q < 307) || q == 310 || q == 311) && !seen.exists(q),
                    $sformatf("event %0d after the full work queue names %0d", n, q));
        seen[q] = 1'b1;
      end
      eq_n += 9;
    end

    // a global table error sets FATAL and writes one fatal event
    send_dmaerr(`DN_DMAC_KEYRD, 1'b0, `DN_DMAO_FATAL, 14'd0);
    repeat (200) @(posedge clk);
    expect_true(fatal, "FATAL not set by a global table error");
    check_eqe(eq_n++, `DN_EV_FATAL, 0, 0);
    send_dmaerr(`DN_DMAC_CQEWR, 1'b1, `DN_DMAO_FATAL, 14'd0);
    repeat (200) @(posedge clk);
    expect_true(fatal, "FATAL cleared");
    check_no_eqe(eq_n);

    if (errors == 0) $display("PASS %0d beats, %0d lookups", beats, lookups);
    else $display("FAIL %0d errors", errors);
    $finish;
  end

  initial begin
    #2_000_000;
    $error("FAIL timeout");
    $finish;
  end

endmodule
