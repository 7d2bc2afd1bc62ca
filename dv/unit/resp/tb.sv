// ----------------------------------------------------------------------------
// tb.sv
// Responder unit test: placement, receive WQEs, jobs, errors
// ----------------------------------------------------------------------------
`timescale 1ns / 1ps
`include "dn_defs.vh"

module tb;
  import dn_tb_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int CLOCK_NS = 3;
  localparam int MESSAGES = 120;
  localparam bit [31:0] GOOD_RKEY = 32'h0000_5101;
  localparam bit [31:0] GOOD_LKEY = 32'h0000_6202;
  localparam bit [31:0] SLOW_LKEY = 32'h0000_6303;
  localparam bit [63:0] RQ_BASE = 64'h0000_0060_0000_0000;
  localparam int RQ_LOG = 4;
  localparam bit [63:0] RRE_BASE = 64'h0000_0070_0000_0000;
  localparam int PD = 7;
  localparam int CQN = 5;
  localparam bit [31:0] ATOMIC_RKEY = 32'h0000_5a04;
  localparam bit [63:0] ATOMIC_BASE = 64'h0000_0090_0000_0000;
  localparam bit [63:0] SRQ_BASE = 64'h0000_00a0_0000_0000;
  localparam int SRQ_LOG = 5;
  localparam int SRQN = 3;
  localparam int PMTU_CODE = 3;
  localparam int RING_SOURCE = 16;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst = 1'b1;

  always #(CLOCK_NS / 2.0) clk = ~clk;

  logic [     `DN_CFG_W-1:0] cfg;
  logic                      init_done;
  logic                      cmd_done;
  logic [               7:0] cmd_status;
  logic                      rxreq_valid;
  logic                      rxreq_ready;
  logic [   `DN_RXPKT_W-1:0] rxreq_data;
  logic                      rspev_valid;
  logic                      rahead_valid;
  logic [   `DN_RAHEAD_W-1:0] rahead_data;
  logic                      rspev_ready;
  logic [   `DN_RSPEV_W-1:0] rspev_data;
  logic                      rd_valid;
  logic                      rd_ready;
  logic [    `DN_RXRD_W-1:0] rd_data;
  logic                      rd_rsp_valid;
  logic [    `DN_DATA_W-1:0] rd_rsp_data;
  logic                      done_valid;
  logic [  `DN_RXDONE_W-1:0] done_data;
  logic                      conn_valid;
  logic [ `DN_SLOTREQ_W-1:0] conn_data;
  logic                      conn_rsp_valid;
  logic [`DN_QPC_CONN_W-1:0] conn_rsp_data;
  logic                      key_valid;
  logic                      key_ready;
  logic [    `DN_KREQ_W-1:0] key_data;
  logic                      key_rsp_valid;
  logic [    `DN_KRSP_W-1:0] key_rsp_data;
  logic                      hrd_valid;
  logic                      hrd_ready;
  logic [   `DN_RDREQ_W-1:0] hrd_data;
  logic                      hrd_rsp_valid;
  logic [   `DN_RDDAT_W-1:0] hrd_rsp_data;
  logic                      qperr_valid;
  logic [   `DN_QPERR_W-1:0] qperr_data;
  logic                      wr_valid;
  logic                      wr_ready;
  logic [  `DN_WRBEAT_W-1:0] wr_data;
  logic [   `DN_WRNUM_W-1:0] wr_issued;
  logic [   `DN_WRNUM_W-1:0] wr_done;
  logic                      wr_rsp_valid;
  logic                      unpin_valid;
  logic [   `DN_UNPIN_W-1:0] unpin_data;
  logic                      job_valid;
  logic                      job_ready;
  logic                      dup_drop;
  logic [    `DN_RJOB_W-1:0] job_data;
  logic                      cpl_valid;
  logic                      cpl_ready;
  logic [     `DN_CPL_W-1:0] cpl_data;
  logic                      err_valid;
  logic [     `DN_CPL_W-1:0] err_data;
  logic                      cmd_valid;
  logic [     `DN_CMD_W-1:0] cmd_data;
  logic                      rjdone_valid;
  logic                      rqnote_valid;
  logic [  `DN_RQNOTE_W-1:0] rqnote_data;
  logic [  `DN_RJDONE_W-1:0] rjdone_data;
  logic                      cut_valid = 0;
  logic                      cut_ready;
  logic [   `DN_RXCUT_W-1:0] cut_data = '0;

  dn_resp u_dut (
      .clk                  (clk),
      .rst                  (rst),
      .cfg                  (cfg),
      .init_done            (init_done),
      .s_cmd_valid          (cmd_valid),
      .s_cmd_data           (cmd_data),
      .cmd_done             (cmd_done),
      .cmd_status           (cmd_status),
      .s_rxreq_valid        (rxreq_valid),
      .s_rxreq_ready        (rxreq_ready),
      .s_rxreq_data         (rxreq_data),
      .s_rahead_valid       (rahead_valid),
      .s_rahead_data        (rahead_data),
      .s_cut_valid          (cut_valid),
      .s_cut_ready          (cut_ready),
      .s_cut_data           (cut_data),
      .s_rspev_valid        (rspev_valid),
      .s_rspev_ready        (rspev_ready),
      .s_rspev_data         (rspev_data),
      .m_rxrd_resp_valid    (rd_valid),
      .m_rxrd_resp_ready    (rd_ready),
      .m_rxrd_resp_data     (rd_data),
      .s_rxrd_resp_rsp_valid(rd_rsp_valid),
      .s_rxrd_resp_rsp_data (rd_rsp_data),
      .m_rxdone_resp_valid  (done_valid),
      .m_rxdone_resp_data   (done_data),
      .m_rconn_valid        (conn_valid),
      .m_rconn_ready        (1'b1),
      .m_rconn_data         (conn_data),
      .s_rconn_rsp_valid    (conn_rsp_valid),
      .s_rconn_rsp_data     (conn_rsp_data),
      .m_pkey_valid         (key_valid),
      .m_pkey_ready         (key_ready),
      .m_pkey_data          (key_data),
      .s_pkey_rsp_valid     (key_rsp_valid),
      .s_pkey_rsp_data      (key_rsp_data),
      .m_rsprd_valid        (hrd_valid),
      .m_rsprd_ready        (hrd_ready),
      .m_rsprd_data         (hrd_data),
      .s_rsprd_rsp_valid    (hrd_rsp_valid),
      .s_rsprd_rsp_data     (hrd_rsp_data),
      .m_rspwr_valid        (wr_valid),
      .m_rspwr_ready        (wr_ready),
      .m_rspwr_data         (wr_data),
      .s_rspwr_rsp_valid    (wr_rsp_valid),
      .s_rspwr_rsp_data     ('0),
      .wr_issued            (wr_issued),
      .wr_done              (wr_done),
      .m_punpin_valid       (unpin_valid),
      .m_punpin_data        (unpin_data),
      .s_qperr_valid        (qperr_valid),
      .s_qperr_data         (qperr_data),
      .s_rspknown_valid     (1'b0),
      .s_rspknown_data      ('0),
      .s_rrefuse_valid      (1'b0),
      .s_rrefuse_ready      (),
      .s_rrefuse_data       ('0),
      .m_rjob_valid         (job_valid),
      .m_rjob_ready         (job_ready),
      .m_rjob_data          (job_data),
      .s_rjdone_valid       (rjdone_valid),
      .s_rjdone_data        (rjdone_data),
      .m_rcpl_valid         (cpl_valid),
      .m_rcpl_ready         (cpl_ready),
      .m_rcpl_data          (cpl_data),
      .m_rsperr_valid       (err_valid),
      .m_rsperr_ready       (1'b1),
      .m_rsperr_data        (err_data),
      .m_rqnote_valid       (rqnote_valid),
      .m_rqnote_ready       (1'b1),
      .m_rqnote_data        (rqnote_data),
      .m_dupdrop_valid      (dup_drop)
  );

  bind dn_resp dn_resp_chk u_chk (.*);

  dn_rand rng;
  int     errors = 0;
  int     bp = 20;
  bit     job_hold = 0;
  int     dup_drops = 0;

  always @(posedge clk) begin
    if (!rst && dup_drop) dup_drops++;
  end

  // line-rate runs use a fixed host latency and send a share of key checks
  // to the host
  int     host_latency = 0;
  int     key_miss_percent = 0;

  task automatic fail(string text);
    errors++;
    $error("[%0t] %s", $time, text);
  endtask

  // ==========================================================================
  // Address translation of the key model: 4 KB pages scattered
  // ==========================================================================
  function automatic bit [63:0] translate(bit [63:0] va);
    bit [63:0] page;
    page = va >> 12;
    return 64'h0000_0080_0000_0000 + ((page * 64'd37 + 64'd11) % 64'd4093) * 4096 + va[11:0];
  endfunction

  // ==========================================================================
  // Host memory with delayed write responses
  // ==========================================================================
  // Written bytes become visible to host reads only when the write's response
  // returns, so a read that does not wait for an earlier write sees old data.
  byte unsigned        memory           [bit [63:0]];
  int                  burst_left = 0;
  bit           [63:0] burst_address;
  int                  issued_count = 0;
  int                  done_count = 0;
  longint              done_due         [$];
  longint              cycle = 0;
  bit           [63:0] pending_address  [$];
  byte unsigned        pending_value    [$];
  int                  pending_write    [$];

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    wr_ready <= !rng.percent(bp);
    wr_rsp_valid <= 0;
    if (rst) begin
      wr_issued <= 0;
      wr_done   <= 0;
      burst_left = 0;
      done_due.delete();
      // writes in flight at a reset still land
      while (pending_address.size() != 0) begin
        memory[pending_address.pop_front()] = pending_value.pop_front();
        void'(pending_write.pop_front());
      end
      done_count = issued_count;
    end else begin
      if (wr_valid && wr_ready) begin
        logic [`DN_KEEP_W-1:0] strobe;
        strobe = wr_data[`DN_WRBEAT_STRB];
        if (burst_left == 0) begin
          burst_left    = wr_data[`DN_WRBEAT_BEATS];
          burst_address = wr_data[`DN_WRBEAT_ADDR];
          if (burst_left < 1 || burst_left > 4) fail("burst of a bad length");
          if (burst_address[6:0] != 0) fail("burst address not aligned");
          // every write names its QP for the host error path
          if (((wr_data[`DN_WRBEAT_USER] >> `DN_WRUSER_QPV) & 1) == 0)
            fail("host write without its QP in the user bits");
          if ((burst_address[8:7] + burst_left) > 4) fail("burst crosses 512 bytes");
          wr_issued <= wr_issued + 1;
          issued_count++;
          done_due.push_back(cycle + (host_latency != 0 ? host_latency : rng.range(20, 300)));
        end
        for (int i = 0; i < 128; i++) begin
          if (strobe[i] && expected_qpn.exists(burst_address + i) && !either.exists(burst_address + i) &&
              expected_qpn[burst_address+i] != int'((wr_data[`DN_WRBEAT_USER] >> 5) & 14'h3fff))
            fail($sformatf("write to %h names QP %0d, placed for QP %0d", burst_address + i,
                           (wr_data[`DN_WRBEAT_USER] >> 5) & 14'h3fff, expected_qpn[burst_address+i]));
          if (strobe[i]) begin
            pending_address.push_back(burst_address + i);
            pending_value.push_back(wr_data[8*i+:8]);
            pending_write.push_back(issued_count);
          end
        end
        burst_left--;
        if (wr_data[`DN_WRBEAT_LAST] != (burst_left == 0)) fail("burst last flag wrong");
        burst_address += 128;
      end
      if (done_due.size() != 0 && done_due[0] <= cycle) begin
        void'(done_due.pop_front());
        wr_done      <= wr_done + 1;
        wr_rsp_valid <= 1;
        done_count++;
        while (pending_write.size() != 0 && pending_write[0] <= done_count) begin
          memory[pending_address.pop_front()] = pending_value.pop_front();
          void'(pending_write.pop_front());
        end
      end
    end
  end

  // ==========================================================================
  // Host reads: one beat, answered in order after a random latency
  // ==========================================================================
  typedef struct {
    longint                 due;
    logic [`DN_RDREQ_W-1:0] request;
  } read_t;
  read_t host_reads[$];
  int    host_read_count = 0;
  int    ring_read_count = 0;

  always @(posedge clk) begin
    hrd_ready     <= !rng.percent(bp);
    hrd_rsp_valid <= 0;
    if (rst) begin
      host_reads.delete();
    end else begin
      if (hrd_valid && hrd_ready) begin
        read_t r;
        r.request = hrd_data;
        r.due = cycle + (host_latency != 0 ? host_latency : rng.range(4, 60));
        if (hrd_data[`DN_RDREQ_BEATS] != 1) fail("receive WQE or ring read not one beat");
        if (hrd_data[6:0] != 0) fail("host read address not aligned");
        host_reads.push_back(r);
        host_read_count++;
        if (hrd_data[`DN_RDREQ_USER] >> 2 == RING_SOURCE) ring_read_count++;
      end
      if (host_reads.size() != 0 && host_reads[0].due <= cycle) begin
        read_t r;
        logic [`DN_RDDAT_W-1:0] answer;
        bit [63:0] address;
        r = host_reads.pop_front();
        address = r.request[`DN_RDREQ_ADDR];
        answer = '0;
        for (int i = 0; i < 128; i++) begin
          answer[8*i+:8] = memory.exists(address + i) ? memory[address+i] : 8'h00;
        end
        answer[`DN_RDDAT_LAST] = 1;
        answer[`DN_RDDAT_USER] = r.request[`DN_RDREQ_USER];
        hrd_rsp_valid <= 1;
        hrd_rsp_data  <= answer;
      end
    end
  end

  // ==========================================================================
  // Connection segment and key models
  // ==========================================================================
  logic                     conn_1;
  logic [`DN_SLOTREQ_W-1:0] conn_slot_1;

  function automatic bit [63:0] rq_base_of(int qpn);
    return RQ_BASE + 64'(qpn) * 64'h1_0000;
  endfunction

  // QPs 60 to 62 use the SRQ; every QP grants remote writes, reads and
  // atomics except QPs 46 to 48, which each lack one of them
  function automatic bit uses_srq(int qpn);
    return qpn >= 60 && qpn <= 62;
  endfunction

  function automatic bit [7:0] remote_rights(int qpn);
    bit [7:0] rights;
    rights = (8'd1 << `DN_QPCF_REM_WRITE) | (8'd1 << `DN_QPCF_REM_READ) |
             (8'd1 << `DN_QPCF_REM_ATOMIC);
    if (qpn == 46) rights &= ~(8'd1 << `DN_QPCF_REM_WRITE);
    if (qpn == 47) rights &= ~(8'd1 << `DN_QPCF_REM_READ);
    if (qpn == 48) rights &= ~(8'd1 << `DN_QPCF_REM_ATOMIC);
    return rights;
  endfunction

  always @(posedge clk) begin
    int qpn;
    qpn = int'(conn_slot_1) - 3;
    conn_1 <= !rst && conn_valid;
    conn_slot_1 <= conn_data;
    conn_rsp_valid <= conn_1;
    conn_rsp_data <= '0;
    conn_rsp_data[`DN_QPC_PD] <= PD;
    conn_rsp_data[`DN_QPC_RCQN] <= CQN;
    conn_rsp_data[`DN_QPC_RQ_BASE] <= rq_base_of(qpn) | RQ_LOG;
    conn_rsp_data[`DN_QPC_PMTU] <= PMTU_CODE;
    conn_rsp_data[`DN_QPC_FLAGS] <= remote_rights(qpn) | (uses_srq(
        qpn
    ) ? (8'd1 << `DN_QPCF_SRQ) : 8'd0);
    conn_rsp_data[`DN_QPC_SRQN] <= uses_srq(qpn) ? SRQN : 0;
  end

  typedef struct {
    longint                due;
    logic [`DN_KRSP_W-1:0] data;
  } key_answer_t;
  key_answer_t key_answers          [$];
  int          key_checks = 0;
  int          slow_key_retries = 0;
  int          slow_key_limit = 0;
  int          key_misses = 0;
  // atomic key checks answered slower the earlier they are asked
  int          atomic_key_step = 0;
  int          atomic_key_asked = 0;

  always @(posedge clk) begin
    key_ready     <= !rng.percent(bp);
    key_rsp_valid <= 0;
    if (!rst && key_valid && key_ready) begin
      key_answer_t a;
      bit [63:0] va;
      va = key_data[`DN_KREQ_VA];
      a.data = '0;
      a.data[`DN_KRSP_TAG] = key_data[`DN_KREQ_TAG];
      if (key_data[`DN_KREQ_PD] != PD) fail("key check with the wrong PD");
      if (key_data[`DN_KREQ_REMOTE] && key_data[`DN_KREQ_KEY] == ATOMIC_RKEY) begin
        if (key_data[`DN_KREQ_ACCESS] != (4'd1 << `DN_ACC_REM_ATOMIC) || key_data[`DN_KREQ_LEN] != 8)
          fail("atomic rkey check without remote atomic access on 8 bytes");
      end else if (key_data[`DN_KREQ_REMOTE] && key_data[`DN_KREQ_KEY] >= read_rkey(0, 0)) begin
        if (key_data[`DN_KREQ_ACCESS] != (4'd1 << `DN_ACC_REM_READ))
          fail("READ rkey check without remote read");
      end else if (key_data[`DN_KREQ_REMOTE] &&
                   key_data[`DN_KREQ_ACCESS] != (4'd1 << `DN_ACC_REM_WRITE))
        fail("rkey check without remote write");
      if (!key_data[`DN_KREQ_REMOTE] && key_data[`DN_KREQ_ACCESS] != (4'd1 << `DN_ACC_LOCAL_WRITE))
        fail("lkey check without local write");
      key_checks++;
      if (key_data[`DN_KREQ_REMOTE] ? (key_data[`DN_KREQ_KEY] != GOOD_RKEY &&
                                       key_data[`DN_KREQ_KEY] != ATOMIC_RKEY &&
                                       key_data[`DN_KREQ_KEY] < read_rkey(0, 0)) :
          (key_data[`DN_KREQ_KEY] != GOOD_LKEY && key_data[`DN_KREQ_KEY] != SLOW_LKEY)) begin
        a.data[`DN_KRSP_STATUS] = `DN_KS_BAD_KEY;
      end else if (key_data[`DN_KREQ_KEY] == SLOW_LKEY) begin
        a.data[`DN_KRSP_STATUS] = `DN_KS_RETRY;
        slow_key_retries++;
      end else if (rng.percent(5)) begin
        a.data[`DN_KRSP_STATUS] = `DN_KS_RETRY;
      end else begin
        a.data[`DN_KRSP_STATUS] = `DN_KS_OK;
        a.data[`DN_KRSP_PA] = translate(va);
        a.data[`DN_KRSP_PAGE_LEFT] = 4096 - va[11:0];
      end
      a.due = cycle + rng.range(1, 10);
      if (atomic_key_step != 0 && key_data[`DN_KREQ_KEY] == ATOMIC_RKEY) begin
        a.due = cycle + 4 + atomic_key_step * ((atomic_key_asked < 8) ? 8 - atomic_key_asked : 0);
        atomic_key_asked++;
      end
      if (key_miss_percent != 0 && rng.percent(key_miss_percent)) begin
        a.due = cycle + host_latency + rng.range(1, 10);
        key_misses++;
      end
      if (slow_key_retries > slow_key_limit && a.data[`DN_KRSP_STATUS] == `DN_KS_RETRY &&
          key_data[`DN_KREQ_KEY] == SLOW_LKEY) begin
        a.data[`DN_KRSP_STATUS] = `DN_KS_OK;
        a.data[`DN_KRSP_PA] = translate(va);
        a.data[`DN_KRSP_PAGE_LEFT] = 4096 - va[11:0];
      end
      key_answers.push_back(a);
    end
    if (rst) key_answers.delete();
    // answers come back in any order, a host miss after the others
    foreach (key_answers[i]) begin
      if (key_answers[i].due <= cycle) begin
        key_rsp_valid <= 1;
        key_rsp_data  <= key_answers[i].data;
        key_answers.delete(i);
        break;
      end
    end
  end

  // ==========================================================================
  // RX buffer model: frames by packet id, rows answered three cycles later
  // ==========================================================================
  byte unsigned        frames   [int][$];
  logic                rd_1;
  logic                rd_2;
  logic         [13:0] rd_req_1;
  logic         [13:0] rd_req_2;

  always @(posedge clk) begin
    rd_ready     <= !rng.percent(bp);
    rd_1         <= !rst && rd_valid && rd_ready;
    rd_req_1     <= rd_data;
    rd_2         <= rd_1;
    rd_req_2     <= rd_req_1;
    rd_rsp_valid <= rd_2;
    for (int i = 0; i < 128; i++) begin
      int at;
      at = rd_req_2[13:8] * 128 + i;
      rd_rsp_data[8*i+:8] <= (at < frames[rd_req_2[7:0]].size()) ? frames[rd_req_2[7:0]][at] : 8'hxx;
    end
  end

  // ==========================================================================
  // Stimulus and model
  // ==========================================================================
  byte unsigned expected          [bit [63:0]];
  int           expected_qpn      [bit [63:0]];
  byte unsigned either            [bit [63:0]] [$];
  int           released = 0;
  int           sent_requests = 0;
  typedef struct {
    int        mark;
    bit [2:0]  kind;
    bit [23:0] psn;
    bit [7:0]  syndrome;
    bit [23:0] msn;
    bit        fields;
    bit [63:0] va;
    bit [31:0] len;
    bit [31:0] rkey;
    bit [3:0]  rre;
    bit [63:0] result;
    bit        any_result;
    int        write_pid;
  } job_t;
  typedef struct {
    bit [7:0]  opcode;
    bit [7:0]  status;
    bit [15:0] index;
    bit [31:0] length;
    bit [31:0] imm;
    bit        has_imm;
    bit        srq;
  } cpl_t;
  job_t        expected_jobs     [int] [$];
  cpl_t        expected_cpl_list [int] [$];
  cpl_t        expected_err_list [int] [$];
  int          expected_errs = 0;
  int          seen_errs = 0;
  int          seen_jobs = 0;
  int          seen_cpls = 0;
  int          expected_cpls = 0;
  bit          pid_busy          [int];
  int          pid_qpn           [int];
  int          issued_at_pid     [int];
  int          qp_offered        [int];
  int          qp_released       [int];
  int          qp_msn            [int];
  int          pins = 0;
  int          release_order     [$];
  bit   [63:0] atomic_results    [$];
  int          srq_indices       [int] [$];

  // Placement of one QP is in order, and bytes that two QPs write land in a
  // free order, so such a byte may hold any value written to it since.
  function automatic void expect_byte(int qpn, bit [63:0] address, byte unsigned value);
    if (expected.exists(address) && expected_qpn[address] != qpn) begin
      if (!either.exists(address)) either[address].push_back(expected[address]);
      either[address].push_back(value);
    end else if (either.exists(address)) begin
      either[address].push_back(value);
    end
    expected[address] = value;
    expected_qpn[address] = qpn;
  endfunction

  function automatic int offered_of(int qpn);
    return qp_offered.exists(qpn) ? qp_offered[qpn] : 0;
  endfunction

  function automatic int released_of(int qpn);
    return qp_released.exists(qpn) ? qp_released[qpn] : 0;
  endfunction

  // jobs still expected across all QPs
  function automatic int jobs_left();
    int total;
    total = 0;
    foreach (expected_jobs[qpn]) total += expected_jobs[qpn].size();
    return total;
  endfunction

  // releases: count per QP, and the write count each one leaves behind
  always @(posedge clk) begin
    if (!rst && done_valid) begin
      released++;
      pid_busy[done_data] = 0;
      if (pid_qpn.exists(done_data)) qp_released[pid_qpn[done_data]]++;
      issued_at_pid[done_data] = int'(wr_issued);
      release_order.push_back(done_data);
    end
    if (!rst && unpin_valid) pins--;
  end

  // ==========================================================================
  // Response jobs and their done notices
  // ==========================================================================
  // ACK, NAK and RNR jobs of a QP may be merged, so a job matches the first
  // expected item like it and every ACK-like item before it is dropped. READ
  // and atomic jobs are never merged or passed.
  typedef struct {
    longint                  due;
    logic [`DN_RJDONE_W-1:0] data;
  } done_t;
  done_t done_notices[$];
  int    done_delay = 0;

  function automatic bit ack_like(bit [2:0] kind);
    return kind == `DN_RSPK_ACK || kind == `DN_RSPK_NAK || kind == `DN_RSPK_RNR;
  endfunction

  task automatic check_job(logic [`DN_RJOB_W-1:0] job);
    int qpn;
    int match;
    bit [2:0] kind;
    job_t want;
    qpn   = job[`DN_RJOB_QPN];
    kind  = job[`DN_RJOB_KIND];
    match = -1;
    if (expected_jobs.exists(qpn)) begin
      for (int i = 0; i < expected_jobs[qpn].size(); i++) begin
        job_t item;
        item = expected_jobs[qpn][i];
        if (match < 0 && item.kind == kind && item.psn == job[`DN_RJOB_PSN] && (!ack_like(
                kind
            ) || {item.syndrome, item.msn} == job[`DN_RJOB_AETH]))
          match = i;
      end
    end
    if (match < 0) begin
      fail($sformatf("QP %0d job kind %0d PSN %06x not expected", qpn, kind, job[`DN_RJOB_PSN]));
      return;
    end
    for (int i = 0; i < match; i++) begin
      if (!ack_like(expected_jobs[qpn][i].kind))
        fail($sformatf(
             "QP %0d job PSN %06x passed an earlier READ or atomic at PSN %06x",
             qpn,
             job[`DN_RJOB_PSN],
             expected_jobs[qpn][i].psn
             ));
    end
    want = expected_jobs[qpn][match];
    for (int i = 0; i <= match; i++) void'(expected_jobs[qpn].pop_front());
    if (released_of(qpn) < want.mark)
      fail($sformatf(
           "QP %0d job before its %0d packets were placed (%0d)", qpn, want.mark, released_of(qpn)
           ));
    if (job[`DN_RJOB_AETH] != {want.syndrome, want.msn})
      fail($sformatf(
           "QP %0d job AETH %h, expected %h", qpn, job[`DN_RJOB_AETH], {want.syndrome, want.msn}));
    if (want.write_pid >= 0 && $signed(16'(wr_done - issued_at_pid[want.write_pid])) < 0)
      fail($sformatf("QP %0d READ or atomic job before earlier writes completed", qpn));
    if (want.fields && kind == `DN_RSPK_READ &&
        (job[`DN_RJOB_VA] != want.va || job[`DN_RJOB_LEN] != want.len ||
         job[`DN_RJOB_RKEY] != want.rkey || job[`DN_RJOB_RRE_INDEX] != want.rre))
      fail($sformatf(
           "QP %0d READ job VA %h length %0d key %h entry %0d, expected %h %0d %h %0d",
           qpn,
           job[`DN_RJOB_VA],
           job[`DN_RJOB_LEN],
           job[`DN_RJOB_RKEY],
           job[`DN_RJOB_RRE_INDEX],
           want.va,
           want.len,
           want.rkey,
           want.rre
           ));
    if (kind == `DN_RSPK_ATOMIC) begin
      if (job[`DN_RJOB_RRE_INDEX] != want.rre)
        fail($sformatf(
             "QP %0d atomic job entry %0d, expected %0d", qpn, job[`DN_RJOB_RRE_INDEX], want.rre));
      if (want.any_result) atomic_results.push_back(job[`DN_RJOB_RESULT]);
      else if (job[`DN_RJOB_RESULT] != want.result)
        fail($sformatf(
             "QP %0d atomic result %h, expected %h", qpn, job[`DN_RJOB_RESULT], want.result));
    end
  endtask

  always @(posedge clk) begin
    job_ready    <= !job_hold && !rng.percent(bp);
    cpl_ready    <= !rng.percent(bp);
    rjdone_valid <= 0;
    if (rst) begin
      done_notices.delete();
    end else begin
      if (job_valid && job_ready) begin
        done_t notice;
        seen_jobs++;
        check_job(job_data);
        // a job handed over in pieces sends notices without the last flag first
        notice.data                       = '0;
        notice.data[`DN_RJDONE_QPN]       = job_data[`DN_RJOB_QPN];
        notice.data[`DN_RJDONE_RRE_INDEX] = job_data[`DN_RJOB_RRE_INDEX];
        if (rng.percent(30)) begin
          notice.due = cycle + rng.range(1, 10);
          done_notices.push_back(notice);
        end
        notice.data[`DN_RJDONE_LAST] = 1;
        notice.due = cycle + ((done_delay != 0) ? done_delay : rng.range(11, 60));
        done_notices.push_back(notice);
      end
      foreach (done_notices[i]) begin
        if (done_notices[i].due <= cycle) begin
          rjdone_valid <= 1;
          rjdone_data  <= done_notices[i].data;
          done_notices.delete(i);
          break;
        end
      end
    end
    if (!rst && cpl_valid && cpl_ready) begin
      int qpn;
      qpn = cpl_data[`DN_CPL_QPN];
      seen_cpls++;
      if (expected_cpl_list[qpn].size() == 0) begin
        fail($sformatf("receive completion of QP %0d not expected", qpn));
      end else begin
        cpl_t want;
        want = expected_cpl_list[qpn].pop_front();
        if (cpl_data[`DN_CPL_OPCODE] != want.opcode || cpl_data[`DN_CPL_CQN] != CQN ||
            cpl_data[`DN_CPL_STATUS] != want.status || cpl_data[`DN_CPL_INDEX] != want.index ||
            cpl_data[`DN_CPL_BYTE_LEN] != want.length ||
            cpl_data[`DN_CPL_FLAGS] != ((want.has_imm ? 8'h02 : 8'h00) | (want.srq ? 8'h04 : 8'h00)) ||
            cpl_data[`DN_CPL_SRQN] != (want.srq ? SRQN : 0) ||
            (want.has_imm && cpl_data[`DN_CPL_IMM] != want.imm))
          fail($sformatf(
               "QP %0d receive completion %h, expected opcode %h index %0d length %0d",
               qpn,
               cpl_data,
               want.opcode,
               want.index,
               want.length
               ));
        if (want.srq) srq_indices[qpn].push_back(cpl_data[`DN_CPL_INDEX]);
      end
    end
    if (!rst && err_valid) begin
      int qpn;
      qpn = err_data[`DN_CPL_QPN];
      seen_errs++;
      if (expected_cpl_list[qpn].size() != 0) begin
        fail($sformatf("error of QP %0d offered ahead of its receive completion %0d", qpn,
                       expected_cpl_list[qpn][0].index));
      end
      if (expected_err_list[qpn].size() == 0) begin
        fail($sformatf("error of QP %0d, status %0d, not expected", qpn, err_data[`DN_CPL_STATUS]));
      end else begin
        cpl_t want;
        want = expected_err_list[qpn].pop_front();
        if (err_data[`DN_CPL_STATUS] != want.status || err_data[`DN_CPL_INDEX] != want.index ||
            err_data[`DN_CPL_OPCODE] != want.opcode)
          fail($sformatf(
               "QP %0d error %h, expected status %0d index %0d",
               qpn,
               err_data,
               want.status,
               want.index
               ));
      end
    end
  end

  // nothing leaves or is taken while in reset
  always @(posedge clk) begin
    if (rst && (wr_valid || job_valid || cpl_valid || err_valid || hrd_valid || key_valid ||
                conn_valid || rd_valid || done_valid || unpin_valid || rxreq_ready || rspev_ready))
      fail("a valid or ready output is high in reset");
  end

  function automatic bit [31:0] read_rkey(int qpn, int rre);
    return 32'h7700_0000 + qpn * 256 + rre;
  endfunction

  function automatic bit [63:0] read_va(int qpn, int rre);
    return 64'h2000_0000 + qpn * 64'h10_0000 + rre * 4096;
  endfunction

  // a request, and an event for it when the model calls for one
  // Requests and events are set up on the falling edge, so a set never meets
  // the clear of the previous transfer in one time step: Verilator commits
  // such a pair in the order of the statements in the source.
  task automatic offer(logic [`DN_RXPKT_W-1:0] packet, bit has_event, bit [2:0] kind, bit [3:0] rre,
                       bit [63:0] result = 0, bit any_result = 0);
    int qpn;
    qpn = packet[`DN_RXPKT_QPN];
    pid_qpn[packet[`DN_RXPKT_PID]] = qpn;
    @(negedge clk);
    rxreq_valid <= 1;
    rxreq_data  <= packet;
    do @(posedge clk); while (!rxreq_ready);
    rxreq_valid <= 0;
    sent_requests++;
    qp_offered[qpn] = offered_of(qpn) + 1;
    pins++;
    if (has_event) begin
      job_t j;
      j = '{default: 0};
      j.mark = offered_of(qpn);
      j.kind = kind;
      j.psn = packet[`DN_RXPKT_PSN];
      j.syndrome = (kind == `DN_RSPK_ACK) ? 8'h00 : 8'h1f;
      j.msn = qp_msn.exists(qpn) ? qp_msn[qpn] : 0;
      qp_msn[qpn] = j.msn + 1;
      j.write_pid = -1;
      if (kind == `DN_RSPK_READ || kind == `DN_RSPK_ATOMIC) begin
        j.fields = 1;
        j.va = packet[`DN_RXPKT_RADDR];
        j.len = packet[`DN_RXPKT_DMALEN];
        j.rkey = packet[`DN_RXPKT_RKEY];
        j.rre = rre;
        j.result = result;
        j.any_result = any_result;
        j.write_pid = packet[`DN_RXPKT_PID];
      end
      expected_jobs[qpn].push_back(j);
      @(negedge clk);
      rspev_valid <= 1;
      rspev_data <= '0;
      rspev_data[`DN_RSPEV_QPN] <= qpn;
      rspev_data[`DN_RSPEV_CSLOT] <= packet[`DN_RXPKT_CSLOT];
      rspev_data[`DN_RSPEV_KIND] <= kind;
      rspev_data[`DN_RSPEV_PSN] <= packet[`DN_RXPKT_PSN];
      rspev_data[`DN_RSPEV_MSN] <= j.msn;
      rspev_data[`DN_RSPEV_SYNDROME] <= j.syndrome;
      rspev_data[`DN_RSPEV_RRE_INDEX] <= rre;
      do @(posedge clk); while (!rspev_ready);
      rspev_valid <= 0;
    end
  endtask

  int pid_next = 0;

  function automatic int take_pid();
    int pid;
    pid = pid_next;
    pid_next = (pid_next + 1) % 256;
    return pid;
  endfunction

  task automatic write_message(int qpn, bit [63:0] va, int length, bit with_imm, int index);
    int offset;
    int mtu;
    mtu = 1024;
    offset = 0;
    while (offset < length || (length == 0 && offset == 0)) begin
      logic [`DN_RXPKT_W-1:0] p;
      int chunk;
      int pid;
      int header;
      bit first, last;
      chunk = (length - offset > mtu) ? mtu : length - offset;
      first = (offset == 0);
      last  = (offset + chunk == length);
      pid   = take_pid();
      while (pid_busy.exists(pid) && pid_busy[pid]) @(posedge clk);
      pid_busy[pid] = 1;
      header = rng.range(54, 106);
      frames[pid].delete();
      for (int i = 0; i < header; i++) frames[pid].push_back(8'h5a);
      for (int i = 0; i < chunk; i++) begin
        byte unsigned value;
        value = byte'($urandom_range(0, 255) ^ (va + offset + i));
        frames[pid].push_back(value);
        expect_byte(qpn, translate(va + offset + i), value);
      end
      for (int i = 0; i < 4; i++) frames[pid].push_back(8'ha5);
      p = '0;
      p[`DN_RXPKT_PID] = pid;
      p[`DN_RXPKT_CSLOT] = qpn + 3;
      p[`DN_RXPKT_QPN] = qpn;
      p[`DN_RXPKT_OPCODE] = (first && last) ? (with_imm ? `DN_OP_WRITE_ONLY_IMM : `DN_OP_WRITE_ONLY) :
                            first ? `DN_OP_WRITE_FIRST : last ?
                            (with_imm ? `DN_OP_WRITE_LAST_IMM : `DN_OP_WRITE_LAST) : `DN_OP_WRITE_MIDDLE;
      p[`DN_RXPKT_PSN] = offset / mtu;
      p[`DN_RXPKT_CLASS] = `DN_RXC_NEW;
      p[`DN_RXPKT_PAYLOAD_OFF] = header;
      p[`DN_RXPKT_PAYLOAD_LEN] = chunk;
      p[`DN_RXPKT_RADDR] = va;
      p[`DN_RXPKT_RKEY] = GOOD_RKEY;
      p[`DN_RXPKT_MSG_OFFSET] = offset;
      p[`DN_RXPKT_IMM] = 32'hc0ffee00 + index;
      p[`DN_RXPKT_RQ_INDEX] = index;
      p[`DN_RXPKT_MSG_FIRST] = first;
      p[`DN_RXPKT_MSG_LAST] = last;
      if (last && with_imm) begin
        cpl_t c;
        c.srq = 0;
        c.opcode = `DN_CQE_OP_RECV_WRITE_IMM;
        c.status = 0;
        c.index = index;
        c.length = length;
        c.imm = 32'hc0ffee00 + index;
        c.has_imm = 1;
        expected_cpl_list[qpn].push_back(c);
        expected_cpls++;
      end
      offer(p, last || rng.percent(30), `DN_RSPK_ACK, 0);
      offset += chunk;
      if (length == 0) break;
    end
  endtask

  task automatic read_request(int qpn, int rre);
    logic [`DN_RXPKT_W-1:0] p;
    int pid;
    pid = take_pid();
    while (pid_busy.exists(pid) && pid_busy[pid]) @(posedge clk);
    pid_busy[pid] = 1;
    frames[pid].delete();
    for (int i = 0; i < 80; i++) frames[pid].push_back(8'h33);
    p = '0;
    p[`DN_RXPKT_PID] = pid;
    p[`DN_RXPKT_CSLOT] = qpn + 3;
    p[`DN_RXPKT_QPN] = qpn;
    p[`DN_RXPKT_OPCODE] = `DN_OP_READ_REQ;
    p[`DN_RXPKT_PSN] = 24'h100 + rre;
    p[`DN_RXPKT_CLASS] = `DN_RXC_NEW;
    p[`DN_RXPKT_RADDR] = read_va(qpn, rre);
    p[`DN_RXPKT_RKEY] = read_rkey(qpn, rre);
    p[`DN_RXPKT_DMALEN] = 100 * rre + qpn + 1;
    p[`DN_RXPKT_RRE_INDEX] = rre;
    p[`DN_RXPKT_MSG_FIRST] = 1;
    p[`DN_RXPKT_MSG_LAST] = 1;
    offer(p, 1, `DN_RSPK_READ, rre[3:0]);
  endtask

  // a response event alone, as the commit stage sends for an RNR
  task automatic offer_event(int qpn, bit [2:0] kind, bit [7:0] syndrome, bit [23:0] psn);
    job_t j;
    j = '{default: 0};
    j.mark = offered_of(qpn);
    j.kind = kind;
    j.psn = psn;
    j.syndrome = syndrome;
    j.msn = qp_msn.exists(qpn) ? qp_msn[qpn] : 0;
    qp_msn[qpn] = j.msn + 1;
    j.write_pid = -1;
    expected_jobs[qpn].push_back(j);
    @(negedge clk);
    rspev_valid                    <= 1;
    rspev_data                     <= '0;
    rspev_data[`DN_RSPEV_QPN]      <= qpn;
    rspev_data[`DN_RSPEV_CSLOT]    <= qpn + 3;
    rspev_data[`DN_RSPEV_KIND]     <= kind;
    rspev_data[`DN_RSPEV_PSN]      <= psn;
    rspev_data[`DN_RSPEV_MSN]      <= j.msn;
    rspev_data[`DN_RSPEV_SYNDROME] <= syndrome;
    do @(posedge clk); while (!rspev_ready);
    rspev_valid <= 0;
  endtask

  // a NAK after commit carries the PSN of the packet that failed and the
  // message number of the QP's last event
  function automatic void expect_nak(int qpn, bit [7:0] syndrome, bit [23:0] psn);
    job_t j;
    j = '{default: 0};
    j.mark = offered_of(qpn);
    j.kind = `DN_RSPK_NAK;
    j.psn = psn;
    j.syndrome = syndrome;
    j.msn = qp_msn.exists(qpn) ? qp_msn[qpn] - 1 : 0;
    j.write_pid = -1;
    expected_jobs[qpn].push_back(j);
  endfunction

  function automatic void expect_error(int qpn, bit [7:0] status, int index, bit [7:0] opcode);
    cpl_t c;
    c = '{default: 0};
    c.status = status;
    c.index = index;
    c.opcode = opcode;
    expected_err_list[qpn].push_back(c);
    expected_errs++;
  endfunction

  // ==========================================================================
  // Receive WQEs and SEND messages
  // ==========================================================================
  typedef struct {
    bit [63:0] address[4];
    bit [31:0] length[4];
    bit [31:0] key[4];
    int        count;
  } rwqe_t;

  int message_done_mark[int];
  int message_done_qpn [int];

  // A receive WQE slot is written again only once the message that used it
  // sixteen posts earlier has been released.
  task automatic post_rwqe(int qpn, int index, rwqe_t w, bit srq = 0);
    bit [63:0] at;
    int key;
    key = srq ? (-1 - (index % (1 << SRQ_LOG))) : qpn * 65536 + (index % 16);
    if (message_done_mark.exists(key))
      while (released_of(message_done_qpn[key]) < message_done_mark[key]) @(posedge clk);
    at = srq ? SRQ_BASE + 64 * (index % (1 << SRQ_LOG)) :
        rq_base_of(qpn) + 64 * (index % (1 << RQ_LOG));
    for (int k = 0; k < 4; k++) begin
      bit [127:0] sge;
      sge = {w.key[k], w.length[k], w.address[k]};
      if (k >= w.count) begin
        // the list ends at the first zero length; later SGEs hold noise
        sge = (k == w.count) ? {32'h0bad_0bad, 32'd0, 64'hdead_0000} :
                               {GOOD_LKEY, 32'd999, 64'h7_0000_0000 + k};
      end
      for (int b = 0; b < 16; b++) memory[at+16*k+b] = sge[8*b+:8];
    end
  endtask

  function automatic rwqe_t random_rwqe(int qpn, int m, int length, int slack);
    rwqe_t w;
    int    left;
    w.count = (length < 4) ? 1 : rng.range(1, 4);
    left = length + slack;
    for (int k = 0; k < 4; k++) begin
      w.address[k] = 64'h3_0000_0000 + qpn * 64'h100_0000 + (m % 256) * 64'h1_0000 + k * 64'h3000 +
                     rng.range(0, 4095);
      w.key[k] = GOOD_LKEY;
      if (k < w.count - 1) begin
        w.length[k] = rng.range(1, (left > w.count ? left / (w.count - k) * 2 : 1));
        if (w.length[k] > left - (w.count - 1 - k)) w.length[k] = left - (w.count - 1 - k);
        if (w.length[k] < 1) w.length[k] = 1;
      end else begin
        w.length[k] = (left < 1) ? 1 : left;
      end
      if (k < w.count) left -= w.length[k];
    end
    return w;
  endfunction

  // bytes of a message land in the SGEs in order
  function automatic bit [63:0] message_va(rwqe_t w, int offset);
    for (int k = 0; k < w.count; k++) begin
      if (offset < w.length[k]) return w.address[k] + offset;
      offset -= w.length[k];
    end
    return 64'hffff_ffff_ffff_ffff;
  endfunction

  task automatic send_message(int qpn, rwqe_t w, int length, bit with_imm, int index, bit place = 1,
                              bit srq = 0);
    int offset;
    int mtu;
    mtu = 1024;
    offset = 0;
    post_rwqe(qpn, index, w, srq);
    while (offset < length || (length == 0 && offset == 0)) begin
      logic [`DN_RXPKT_W-1:0] p;
      int chunk;
      int pid;
      int header;
      bit first, last;
      chunk = (length - offset > mtu) ? mtu : length - offset;
      first = (offset == 0);
      last  = (offset + chunk == length);
      pid   = take_pid();
      while (pid_busy.exists(pid) && pid_busy[pid]) @(posedge clk);
      pid_busy[pid] = 1;
      header = rng.range(54, 106);
      frames[pid].delete();
      for (int i = 0; i < header; i++) frames[pid].push_back(8'h5a);
      for (int i = 0; i < chunk; i++) begin
        byte unsigned value;
        value = byte'($urandom_range(0, 255) ^ (offset + i));
        frames[pid].push_back(value);
        if (place) expect_byte(qpn, translate(message_va(w, offset + i)), value);
      end
      for (int i = 0; i < 4; i++) frames[pid].push_back(8'ha5);
      p = '0;
      p[`DN_RXPKT_PID] = pid;
      p[`DN_RXPKT_CSLOT] = qpn + 3;
      p[`DN_RXPKT_QPN] = qpn;
      p[`DN_RXPKT_OPCODE] = (first && last) ? (with_imm ? `DN_OP_SEND_ONLY_IMM : `DN_OP_SEND_ONLY) :
                            first ? `DN_OP_SEND_FIRST : last ?
                            (with_imm ? `DN_OP_SEND_LAST_IMM : `DN_OP_SEND_LAST) : `DN_OP_SEND_MIDDLE;
      p[`DN_RXPKT_PSN] = 24'h200 + offset / mtu;
      p[`DN_RXPKT_CLASS] = `DN_RXC_NEW;
      p[`DN_RXPKT_PAYLOAD_OFF] = header;
      p[`DN_RXPKT_PAYLOAD_LEN] = chunk;
      p[`DN_RXPKT_MSG_OFFSET] = offset;
      p[`DN_RXPKT_IMM] = 32'h5e4d0000 + index;
      p[`DN_RXPKT_RQ_INDEX] = index;
      p[`DN_RXPKT_MSG_FIRST] = first;
      p[`DN_RXPKT_MSG_LAST] = last;
      p[`DN_RXPKT_SRQ] = srq;
      if (last && place) begin
        cpl_t c;
        c.srq = srq;
        c.opcode = with_imm ? `DN_CQE_OP_RECV_IMM : `DN_CQE_OP_RECV;
        c.status = 0;
        c.index = index;
        c.length = length;
        c.imm = 32'h5e4d0000 + index;
        c.has_imm = with_imm;
        expected_cpl_list[qpn].push_back(c);
        expected_cpls++;
      end
      offer(p, place && (last || rng.percent(30)), `DN_RSPK_ACK, 0);
      offset += chunk;
      if (length == 0) break;
    end
    begin
      int key;
      key = srq ? (-1 - (index % (1 << SRQ_LOG))) : qpn * 65536 + (index % 16);
      message_done_mark[key] = offered_of(qpn);
      message_done_qpn[key] = qpn;
    end
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  int send_index[int];

  function automatic int next_index(int qpn);
    if (!send_index.exists(qpn)) send_index[qpn] = 0;
    return send_index[qpn]++;
  endfunction

  task automatic drain();
    for (
        int i = 0;
        i < 200000 && (released < sent_requests || done_due.size() != 0 ||
                                    jobs_left() != 0 || seen_cpls < expected_cpls ||
                                    seen_errs < expected_errs);
        i++
    )
      @(posedge clk);
    repeat (400) @(posedge clk);
  endtask

  task automatic check_phase(string name);
    int wrong;
    wrong = 0;
    foreach (expected[address]) begin
      if (!memory.exists(address)) wrong++;
      else if (either.exists(address)) begin
        if (!(memory[address] inside {either[address]})) wrong++;
      end else if (memory[address] != expected[address]) wrong++;
    end
    if (wrong != 0)
      fail($sformatf("%s: %0d placed bytes wrong of %0d", name, wrong, expected.size()));
    if (released != sent_requests)
      fail($sformatf("%s: %0d of %0d packets released", name, released, sent_requests));
    if (pins != 0) fail($sformatf("%s: %0d pins not released", name, pins));
    if (jobs_left() != 0) begin
      fail($sformatf("%s: %0d jobs missing", name, jobs_left()));
      foreach (expected_jobs[qpn])
      for (int i = 0; i < expected_jobs[qpn].size(); i++)
      $display(
          "  QP %0d kind %0d PSN %06x", qpn, expected_jobs[qpn][i].kind, expected_jobs[qpn][i].psn
      );
    end
    if (seen_cpls != expected_cpls)
      fail($sformatf("%s: %0d completions, expected %0d", name, seen_cpls, expected_cpls));
    if (seen_errs != expected_errs)
      fail($sformatf("%s: %0d errors, expected %0d", name, seen_errs, expected_errs));
    $display(
        "%s: %0d bytes, %0d bursts, %0d requests, %0d jobs, %0d completions, %0d host reads (%0d of ring entries), %0d errors so far",
        name, expected.size(), issued_count, sent_requests, seen_jobs, seen_cpls, host_read_count,
        ring_read_count, errors);
  endtask

  task automatic qp_error_notice(int qpn);
    @(posedge clk);
    qperr_valid <= 1;
    qperr_data <= '0;
    qperr_data[`DN_QPERR_QPN] <= qpn;
    qperr_data[`DN_QPERR_CSLOT] <= qpn + 3;
    @(posedge clk);
    qperr_valid <= 0;
  endtask

  // WRITE, WRITE with immediate, SEND across SGEs and pages, READs; QPs 1
  // and 33 share resource cache lines
  task automatic mixed_traffic(int messages, int first_message);
    int rre_next[int];
    for (int m = first_message; m < first_message + messages; m++) begin
      int qpn;
      int choice;
      qpn = rng.percent(15) ? 33 : rng.below(4);
      choice = rng.below(14);
      if (choice < 5) begin
        write_message(qpn, 64'h1_0000_0000 + qpn * 64'h100_0000 + m * 8192 + rng.range(0, 4095),
                      rng.range(0, 5000), choice >= 4, m);
      end else if (choice < 10) begin
        int length;
        int index;
        rwqe_t w;
        length = rng.range(0, 6000);
        index = next_index(qpn);
        w = random_rwqe(qpn, m, length, rng.percent(50) ? 0 : rng.range(1, 300));
        send_message(qpn, w, length, choice >= 8, index);
      end else begin
        if (!rre_next.exists(qpn)) rre_next[qpn] = 0;
        read_request(qpn, rre_next[qpn] % 16);
        rre_next[qpn]++;
      end
    end
  endtask

  // a message longer than its receive WQE, a bad lkey and a bad rkey
  task automatic error_cases();
    rwqe_t w;
    logic [`DN_RXPKT_W-1:0] p;
    int index;

    // longer than the receive WQE: NAK invalid request, local length error
    w = random_rwqe(40, 1, 200, 0);
    index = next_index(40);
    expect_error(40, `DN_CQS_LOC_LEN_ERR, index, `DN_CQE_OP_RECV);
    send_message(40, w, 300, 0, index, 0);
    expect_nak(40, {3'b011, 5'd1}, 24'h200);
    while (seen_errs < expected_errs) @(posedge clk);
    qp_error_notice(40);

    // bad lkey in the receive WQE: NAK remote access error
    w = random_rwqe(41, 2, 500, 0);
    w.key[w.count-1] = 32'h0bad_0001;
    index = next_index(41);
    expect_error(41, `DN_CQS_LOC_PROT_ERR, index, `DN_CQE_OP_RECV_IMM);
    send_message(41, w, 500, 1, index, 0);
    expect_nak(41, {3'b011, 5'd2}, 24'h200);
    while (seen_errs < expected_errs) @(posedge clk);
    qp_error_notice(41);

    // bad rkey on a WRITE
    expect_error(42, `DN_CQS_REM_ACCESS_ERR, 0, 8'd0);
    begin
      int pid;
      pid = take_pid();
      while (pid_busy.exists(pid) && pid_busy[pid]) @(posedge clk);
      pid_busy[pid] = 1;
      frames[pid].delete();
      for (int i = 0; i < 200; i++) frames[pid].push_back(8'h77);
      p = '0;
      p[`DN_RXPKT_PID] = pid;
      p[`DN_RXPKT_CSLOT] = 42 + 3;
      p[`DN_RXPKT_QPN] = 42;
      p[`DN_RXPKT_OPCODE] = `DN_OP_WRITE_ONLY;
      p[`DN_RXPKT_CLASS] = `DN_RXC_NEW;
      p[`DN_RXPKT_PAYLOAD_OFF] = 60;
      p[`DN_RXPKT_PAYLOAD_LEN] = 100;
      p[`DN_RXPKT_RADDR] = 64'h5_0000_0000;
      p[`DN_RXPKT_RKEY] = 32'h0bad_0002;
      p[`DN_RXPKT_MSG_FIRST] = 1;
      p[`DN_RXPKT_MSG_LAST] = 1;
      offer(p, 0, `DN_RSPK_ACK, 0);
      expect_nak(42, {3'b011, 5'd2}, 24'h0);
    end
    while (seen_errs < expected_errs) @(posedge clk);
    qp_error_notice(42);

    // A good rkey does not open a QP whose remote write, read or atomic
    // enable is clear: NAK remote access error, and no write or job.
    begin
      int pid;
      new_pid(pid, 200);
      p = request_packet(pid, 46, `DN_OP_WRITE_ONLY, 24'h30, 0);
      p[`DN_RXPKT_PAYLOAD_OFF] = 60;
      p[`DN_RXPKT_PAYLOAD_LEN] = 100;
      p[`DN_RXPKT_RADDR] = 64'h5_1000_0000;
      p[`DN_RXPKT_RKEY] = GOOD_RKEY;
      expect_error(46, `DN_CQS_REM_ACCESS_ERR, 0, 8'd0);
      offer(p, 0, `DN_RSPK_ACK, 0);
      expect_nak(46, {3'b011, 5'd2}, 24'h30);
      while (seen_errs < expected_errs) @(posedge clk);
      qp_error_notice(46);

      new_pid(pid, 80);
      p = request_packet(pid, 47, `DN_OP_READ_REQ, 24'h40, 0);
      p[`DN_RXPKT_RADDR] = read_va(47, 0);
      p[`DN_RXPKT_RKEY] = read_rkey(47, 0);
      p[`DN_RXPKT_DMALEN] = 300;
      expect_error(47, `DN_CQS_REM_ACCESS_ERR, 0, 8'd0);
      offer(p, 0, `DN_RSPK_READ, 4'd0);
      expect_nak(47, {3'b011, 5'd2}, 24'h40);
      while (seen_errs < expected_errs) @(posedge clk);
      qp_error_notice(47);

`ifndef DN_NO_ATOMIC
      new_pid(pid, 90);
      p = request_packet(pid, 48, `DN_OP_FETCH_ADD, 24'h50, 0);
      p[`DN_RXPKT_RADDR] = 64'h0_3000_0a00;
      p[`DN_RXPKT_RKEY] = ATOMIC_RKEY;
      p[`DN_RXPKT_ATOMIC_SWAP] = 64'd1;
      expect_error(48, `DN_CQS_REM_ACCESS_ERR, 0, 8'd0);
      offer(p, 0, `DN_RSPK_ATOMIC, 4'd0);
      expect_nak(48, {3'b011, 5'd2}, 24'h50);
      while (seen_errs < expected_errs) @(posedge clk);
      qp_error_notice(48);
`endif
    end

    // QPs 1 and 33 share cache lines, so the first READ's entry comes back
    // from host memory
    read_request(1, 9);
    read_request(33, 9);
    read_request(1, 10);
    read_request(33, 10);

    // RNR, then the post, then the retried SEND is placed once
    offer_event(43, `DN_RSPK_RNR, {3'b001, 5'd12}, 24'h200);
    repeat (50) @(posedge clk);
    index = next_index(43);
    w = random_rwqe(43, 3, 700, 20);
    send_message(43, w, 700, 0, index);
  endtask

  // A SEND whose lkey answers retry for a long time must not hold a WRITE of
  // another QP committed after it.
  task automatic parking_case();
    rwqe_t w;
    int first_pid;
    int index;
    int slow_release;
    int other_release;
    slow_key_retries = 0;
    slow_key_limit = 300;
    w = random_rwqe(44, 4, 256, 0);
    for (int k = 0; k < w.count; k++) w.key[k] = SLOW_LKEY;
    index = next_index(44);
    first_pid = pid_next;
    send_message(44, w, 256, 0, index);
    write_message(45, 64'h1_0000_0000 + 45 * 64'h100_0000, 64, 0, 7);
    drain();
    slow_release  = -1;
    other_release = -1;
    foreach (release_order[i]) begin
      if (release_order[i] == first_pid) slow_release = i;
      if (release_order[i] == (first_pid + 1) % 256) other_release = i;
    end
    if (!(other_release >= 0 && slow_release > other_release))
      fail($sformatf(
           "parking: the WRITE of QP 45 waited behind the slow key of QP 44 (%0d, %0d)",
           slow_release,
           other_release
           ));
    slow_key_limit = 0;
  endtask

  // ==========================================================================
  // READ and atomic requests from the model
  // ==========================================================================
  task automatic new_pid(output int pid, input int bytes);
    pid = take_pid();
    while (pid_busy.exists(pid) && pid_busy[pid]) @(posedge clk);
    pid_busy[pid] = 1;
    frames[pid].delete();
    for (int i = 0; i < bytes; i++) frames[pid].push_back(8'h44);
  endtask

  function automatic logic [`DN_RXPKT_W-1:0] request_packet(int pid, int qpn, bit [7:0] opcode,
                                                            bit [23:0] psn, bit duplicate);
    logic [`DN_RXPKT_W-1:0] p;
    p = '0;
    p[`DN_RXPKT_PID] = pid;
    p[`DN_RXPKT_CSLOT] = qpn + 3;
    p[`DN_RXPKT_QPN] = qpn;
    p[`DN_RXPKT_OPCODE] = opcode;
    p[`DN_RXPKT_PSN] = psn;
    p[`DN_RXPKT_CLASS] = duplicate ? `DN_RXC_DUP : `DN_RXC_NEW;
    p[`DN_RXPKT_MSG_FIRST] = 1;
    p[`DN_RXPKT_MSG_LAST] = 1;
    return p;
  endfunction

  // memory model value at a virtual address of the atomic region
  function automatic bit [63:0] read64(bit [63:0] va);
    bit [63:0] value;
    for (int i = 0; i < 8; i++) value[8*i+:8] = memory[translate(va)+i];
    return value;
  endfunction

  function automatic void write64(bit [63:0] va, bit [63:0] value);
    for (int i = 0; i < 8; i++) memory[translate(va)+i] = value[8*i+:8];
  endfunction

  function automatic void expect64(bit [63:0] va, bit [63:0] value);
    for (int i = 0; i < 8; i++) expected[translate(va)+i] = value[8*i+:8];
  endfunction

  task automatic atomic_request(int qpn, bit [7:0] opcode, bit [23:0] psn, int rre, bit [63:0] va,
                                bit [63:0] compare, bit [63:0] swap_add, bit [63:0] result,
                                bit any_result = 0, bit duplicate = 0);
    logic [`DN_RXPKT_W-1:0] p;
    int pid;
    new_pid(pid, 90);
    p = request_packet(pid, qpn, opcode, psn, duplicate);
    p[`DN_RXPKT_RADDR] = va;
    p[`DN_RXPKT_RKEY] = ATOMIC_RKEY;
    p[`DN_RXPKT_ATOMIC_CMP] = compare;
    p[`DN_RXPKT_ATOMIC_SWAP] = swap_add;
    p[`DN_RXPKT_RRE_INDEX] = duplicate ? 4'd0 : rre[3:0];
    offer(p, !duplicate, `DN_RSPK_ATOMIC, rre[3:0], result, any_result);
  endtask

  function automatic void expect_duplicate(int qpn, bit [2:0] kind, bit [23:0] psn, int rre,
                                           bit [23:0] msn, bit [63:0] va, bit [31:0] len,
                                           bit [31:0] rkey, bit [63:0] result);
    job_t j;
    j = '{default: 0};
    j.mark = offered_of(qpn);
    j.kind = kind;
    j.psn = psn;
    j.syndrome = 8'h1f;
    j.msn = msn;
    j.fields = 1;
    j.va = va;
    j.len = len;
    j.rkey = rkey;
    j.rre = rre;
    j.result = result;
    j.write_pid = -1;
    expected_jobs[qpn].push_back(j);
  endfunction

  task automatic wait_jobs(int qpn);
    for (int i = 0; i < 100000 && expected_jobs[qpn].size() != 0; i++) @(posedge clk);
  endtask

  // ==========================================================================
  // Duplicates while response staging takes no job
  // ==========================================================================
  // With the job port held, the job queue and the four duplicate slots fill,
  // and every later duplicate READ is dropped without an answer. Requests
  // keep being taken and released meanwhile, and the parked duplicates are
  // answered once the port is let go.
  localparam int HELD_QPS = 12;
  localparam int HELD_BASE = 80;

  task automatic duplicates_held();
    logic [`DN_RXPKT_W-1:0] p;
    int pid;
    int qpn;
    int drops_before;
    int dropped;
    bit [63:0] va;
    bit [23:0] msn[HELD_QPS];

    // one READ on each QP, answered at once
    for (int n = 0; n < HELD_QPS; n++) begin
      qpn = HELD_BASE + n;
      new_pid(pid, 80);
      p = request_packet(pid, qpn, `DN_OP_READ_REQ, 24'hb00, 0);
      p[`DN_RXPKT_RADDR] = 64'h2_6000_0000 + n * 4096;
      p[`DN_RXPKT_RKEY] = read_rkey(qpn, 0);
      p[`DN_RXPKT_DMALEN] = 1024;
      p[`DN_RXPKT_RRE_INDEX] = 0;
      offer(p, 1, `DN_RSPK_READ, 4'd0);
      msn[n] = qp_msn[qpn] - 1;
    end
    for (int n = 0; n < HELD_QPS; n++) wait_jobs(HELD_BASE + n);

    // a duplicate of each READ while no job leaves
    job_hold = 1;
    drops_before = dup_drops;
    for (int n = 0; n < HELD_QPS; n++) begin
      qpn = HELD_BASE + n;
      va  = 64'h2_6000_0000 + n * 4096;
      new_pid(pid, 80);
      p = request_packet(pid, qpn, `DN_OP_READ_REQ, 24'hb00, 1);
      p[`DN_RXPKT_RADDR] = va;
      p[`DN_RXPKT_RKEY] = read_rkey(qpn, 0);
      p[`DN_RXPKT_DMALEN] = 1024;
      offer(p, 0, `DN_RSPK_READ, 4'd0);
      expect_duplicate(qpn, `DN_RSPK_READ, 24'hb00, 0, msn[n], va, 1024, read_rkey(qpn, 0),
                       64'd0);
      repeat (100) @(posedge clk);
    end

    // the commit path still moves
    write_message(HELD_BASE + HELD_QPS, 64'h1_9200_0000, 2000, 0, 0);
    for (int i = 0; i < 20000 && released != sent_requests; i++) @(posedge clk);
    if (released != sent_requests)
      fail($sformatf("job port held: %0d of %0d packets released", released, sent_requests));

    // Slots are freed only by issues, so the drops are the latest duplicates.
    dropped = dup_drops - drops_before;
    if (dropped == 0 || dropped > HELD_QPS - 4)
      fail($sformatf("job port held: %0d of %0d duplicates dropped", dropped, HELD_QPS));
    for (int n = HELD_QPS - dropped; n < HELD_QPS; n++) begin
      expected_jobs[HELD_BASE+n].delete();
    end
    $display("job port held: %0d of %0d duplicate READs dropped", dropped, HELD_QPS);

    job_hold = 0;
    for (int n = 0; n <= HELD_QPS; n++) wait_jobs(HELD_BASE + n);
  endtask

  // ==========================================================================
  // Duplicates answered from the ring
  // ==========================================================================
  // A duplicate READ in the middle of its entry is answered from its PSN to
  // the end of the entry, a duplicate atomic with the stored original value,
  // and a duplicate that matches no entry is dropped without an answer.
  task automatic duplicate_cases();
    logic [`DN_RXPKT_W-1:0] p;
    int pid;
    bit [63:0] va;
    bit [23:0] msn;
    bit [63:0] target;

    // a READ of 5,000 bytes, then a WRITE, then the READ again from PSN + 2
    new_pid(pid, 80);
    va = 64'h2_4000_0100;
    p = request_packet(pid, 50, `DN_OP_READ_REQ, 24'h300, 0);
    p[`DN_RXPKT_RADDR] = va;
    p[`DN_RXPKT_RKEY] = 32'h7700_5003;
    p[`DN_RXPKT_DMALEN] = 5000;
    p[`DN_RXPKT_RRE_INDEX] = 3;
    offer(p, 1, `DN_RSPK_READ, 4'd3);
    msn = qp_msn[50] - 1;
    write_message(50, 64'h1_5000_0000, 700, 0, 0);
    wait_jobs(50);
    new_pid(pid, 80);
    p = request_packet(pid, 50, `DN_OP_READ_REQ, 24'h302, 1);
    p[`DN_RXPKT_RADDR] = va + 2048;
    p[`DN_RXPKT_RKEY] = 32'h7700_5003;
    p[`DN_RXPKT_DMALEN] = 5000 - 2048;
    offer(p, 0, `DN_RSPK_READ, 4'd0);
    expect_duplicate(50, `DN_RSPK_READ, 24'h302, 3, msn, va + 2048, 5000 - 2048, 32'h7700_5003,
                     64'd0);
    wait_jobs(50);

    // a duplicate READ whose entry was reused is dropped
    new_pid(pid, 80);
    p = request_packet(pid, 50, `DN_OP_READ_REQ, 24'h280, 1);
    offer(p, 0, `DN_RSPK_READ, 4'd0);

    // An ACK that is pending when a duplicate READ arrives goes out after the
    // duplicate's answer (rule R14). Slow host reads keep the duplicate's ring
    // search long, so the first READ's job is done while the ACK is pending.
    host_latency = 300;
    new_pid(pid, 80);
    va = 64'h2_5000_0000;
    p = request_packet(pid, 57, `DN_OP_READ_REQ, 24'h900, 0);
    p[`DN_RXPKT_RADDR] = va;
    p[`DN_RXPKT_RKEY] = 32'h7700_5703;
    p[`DN_RXPKT_DMALEN] = 3000;
    p[`DN_RXPKT_RRE_INDEX] = 2;
    offer(p, 1, `DN_RSPK_READ, 4'd2);
    msn = qp_msn[57] - 1;
    new_pid(pid, 60);
    p = request_packet(pid, 57, `DN_OP_WRITE_ONLY, 24'h903, 0);
    p[`DN_RXPKT_PAYLOAD_OFF] = 60;
    p[`DN_RXPKT_RADDR] = 64'h1_5700_0000;
    p[`DN_RXPKT_RKEY] = GOOD_RKEY;
    offer(p, 1, `DN_RSPK_ACK, 0);
    new_pid(pid, 80);
    p = request_packet(pid, 57, `DN_OP_READ_REQ, 24'h901, 1);
    p[`DN_RXPKT_RADDR] = va + 1024;
    p[`DN_RXPKT_RKEY] = 32'h7700_5703;
    p[`DN_RXPKT_DMALEN] = 3000 - 1024;
    offer(p, 0, `DN_RSPK_READ, 4'd0);
    expect_duplicate(57, `DN_RSPK_READ, 24'h901, 2, msn, va + 1024, 3000 - 1024, 32'h7700_5703,
                     64'd0);
    begin
      job_t ack;
      ack = expected_jobs[57][1];
      expected_jobs[57].delete(1);
      expected_jobs[57].push_back(ack);
    end
    wait_jobs(57);
    host_latency = 0;

    // Two duplicates of one READ arrive while the READ's own job is still at
    // the scheduler. Both are answered, in order, and the ACK of a duplicate
    // WRITE behind them comes last.
    done_delay = 600;
    new_pid(pid, 80);
    va = 64'h2_5800_0000;
    p = request_packet(pid, 58, `DN_OP_READ_REQ, 24'ha00, 0);
    p[`DN_RXPKT_RADDR] = va;
    p[`DN_RXPKT_RKEY] = 32'h7700_5801;
    p[`DN_RXPKT_DMALEN] = 3000;
    p[`DN_RXPKT_RRE_INDEX] = 1;
    offer(p, 1, `DN_RSPK_READ, 4'd1);
    msn = qp_msn[58] - 1;
    for (int k = 1; k <= 2; k++) begin
      new_pid(pid, 80);
      p = request_packet(pid, 58, `DN_OP_READ_REQ, 24'ha00 + k, 1);
      p[`DN_RXPKT_RADDR] = va + k * 1024;
      p[`DN_RXPKT_RKEY] = 32'h7700_5801;
      p[`DN_RXPKT_DMALEN] = 3000 - k * 1024;
      offer(p, 0, `DN_RSPK_READ, 4'd0);
      expect_duplicate(58, `DN_RSPK_READ, 24'ha00 + k, 1, msn, va + k * 1024, 3000 - k * 1024,
                       32'h7700_5801, 64'd0);
    end
    wait_jobs(58);
    done_delay = 0;

    duplicates_held();

`ifndef DN_NO_ATOMIC
    // fetch and add, then its duplicate, then a compare and swap
    target = 64'h0_3000_0040;
    write64(target, 64'd100);
    atomic_request(51, `DN_OP_FETCH_ADD, 24'h400, 0, target, 64'd0, 64'd5, 64'd100);
    msn = qp_msn[51] - 1;
    wait_jobs(51);
    atomic_request(51, `DN_OP_FETCH_ADD, 24'h400, 0, target, 64'd0, 64'd5, 64'd100, 0, 1);
    expect_duplicate(51, `DN_RSPK_ATOMIC, 24'h400, 0, msn, 64'd0, 32'd0, 32'd0, 64'd100);
    atomic_request(51, `DN_OP_CMP_SWAP, 24'h401, 1, target, 64'd105, 64'd7, 64'd105);
    expect64(target, 64'd7);
`endif
  endtask

  // ==========================================================================
  // Atomics of several QPs on one counter
  // ==========================================================================
  // Four QPs add 1 twice each to one counter while write responses are slow.
  // The counter must end at 8 and the eight original values must be 0 to 7.
  task automatic atomic_race();
    bit [63:0] counter;
    bit [ 7:0] seen;
    counter = 64'h0_3000_0800;
    write64(counter, 64'd0);
    atomic_results.delete();
    for (int round = 0; round < 2; round++) begin
      for (int qpn = 52; qpn < 56; qpn++) begin
        atomic_request(qpn, `DN_OP_FETCH_ADD, 24'h600 + round, round, counter, 64'd0, 64'd1, 64'd0,
                       1);
      end
    end
    drain();
    expect64(counter, 64'd8);
    seen = 0;
    foreach (atomic_results[i]) begin
      if (atomic_results[i] > 7 || seen[atomic_results[i]])
        fail($sformatf("atomic original value %0d seen twice or out of range", atomic_results[i]));
      else seen[atomic_results[i]] = 1;
    end
    if (seen != 8'hff) fail($sformatf("atomic original values %b, expected 0 to 7", seen));
  endtask

  // Six QPs add 1 to one counter once each, and each key check is answered
  // after the ones asked after it, so the checks finish in the reverse of
  // commit order. The atomics must still run in commit order, so the one
  // committed k-th reads k.
  task automatic atomic_commit_order();
    bit [63:0] counter;
    counter = 64'h0_3000_0c00;
    write64(counter, 64'd0);
    atomic_key_step  = 40;
    atomic_key_asked = 0;
    for (int k = 0; k < 6; k++) begin
      atomic_request(80 + k, `DN_OP_FETCH_ADD, 24'h800, 0, counter, 64'd0, 64'd1, 64'(k));
    end
    drain();
    atomic_key_step = 0;
    expect64(counter, 64'd6);
  endtask

  // QP 100 holds two lanes with a SEND on a slow lkey and a WRITE, and its
  // atomic waits behind them in the park list. Twelve QPs then each send an
  // atomic and a WRITE, so every lane the SEND and WRITE free is wanted by a
  // later atomic or by a WRITE that follows one. Every request must still be
  // placed and answered, and QP 100's atomic must read its counter first.
  task automatic lane_reservation_case();
    rwqe_t w;
    bit [63:0] counter;
    slow_key_retries = 0;
    slow_key_limit = 150;
    w = random_rwqe(100, 0, 256, 0);
    for (int k = 0; k < w.count; k++) w.key[k] = SLOW_LKEY;
    send_message(100, w, 256, 0, next_index(100));
    write_message(100, 64'h1_0000_0000 + 100 * 64'h100_0000, 500, 0, 0);
    for (int qpn = 100; qpn <= 112; qpn++) begin
      counter = 64'h0_3000_2000 + 64'(qpn) * 64;
      write64(counter, 64'(qpn) * 1000);
      atomic_request(qpn, `DN_OP_FETCH_ADD, 24'hb00, 0, counter, 64'd0, 64'd1, 64'(qpn) * 1000);
      expect64(counter, 64'(qpn) * 1000 + 1);
      if (qpn != 100) write_message(qpn, 64'h1_0000_0000 + qpn * 64'h100_0000, 300, 0, 0);
    end
    drain();
    slow_key_limit = 0;
  endtask

  // with atomics left out of the build an atomic is an invalid request
  task automatic atomic_refused();
    logic [`DN_RXPKT_W-1:0] p;
    int pid;
    new_pid(pid, 90);
    p = request_packet(pid, 56, `DN_OP_FETCH_ADD, 24'h700, 0);
    p[`DN_RXPKT_RADDR] = 64'h0_3000_0900;
    p[`DN_RXPKT_RKEY] = ATOMIC_RKEY;
    expect_error(56, `DN_CQS_REM_INV_REQ_ERR, 0, 8'd0);
    offer(p, 0, `DN_RSPK_ATOMIC, 4'd0);
    expect_nak(56, {3'b011, 5'd1}, 24'h700);
    while (seen_errs < expected_errs) @(posedge clk);
    qp_error_notice(56);
  endtask

  // ==========================================================================
  // Shared receive queue
  // ==========================================================================
  // Three QPs take WQEs of one SRQ in the order the commit stage hands them
  // out, and each completion names its SRQ index and the SRQ.
  task automatic srq_case();
    int srq_next;
    int used[int];
    @(negedge clk);
    cmd_valid <= 1;
    cmd_data <= '0;
    cmd_data[`DN_CMD_OP] <= `DN_CMD_SRQ_CREATE;
    cmd_data[`DN_CMD_ARG0] <= SRQN;
    cmd_data[`DN_CMD_ARG1] <= SRQ_BASE[31:0];
    cmd_data[`DN_CMD_ARG2] <= SRQ_BASE[63:32];
    cmd_data[`DN_CMD_ARG3] <= SRQ_LOG;
    @(negedge clk);
    cmd_valid <= 0;
    srq_next = 0;
    for (int m = 0; m < 30; m++) begin
      int qpn;
      int length;
      rwqe_t w;
      qpn = 60 + rng.below(3);
      length = rng.range(0, 3000);
      w = random_rwqe(qpn, 300 + m, length, rng.range(0, 100));
      send_message(qpn, w, length, rng.percent(30), srq_next, 1, 1);
      srq_next++;
    end
    drain();
    for (int qpn = 60; qpn < 63; qpn++) begin
      int last;
      last = -1;
      for (int i = 0; i < srq_indices[qpn].size(); i++) begin
        if (srq_indices[qpn][i] <= last)
          fail($sformatf("QP %0d SRQ completions out of SRQ order", qpn));
        if (used.exists(srq_indices[qpn][i]))
          fail($sformatf("SRQ index %0d completed twice", srq_indices[qpn][i]));
        used[srq_indices[qpn][i]] = 1;
        last = srq_indices[qpn][i];
      end
    end
    if (used.size() != srq_next)
      fail($sformatf("%0d SRQ completions, expected %0d", used.size(), srq_next));
  endtask

  // ==========================================================================
  // QP error with work parked
  // ==========================================================================
  // QP 70's SEND waits on a key that never resolves, with more of its packets
  // parked behind it. The error notice drops them all and releases their pins,
  // while QP 71 keeps going. QP 61's SEND took SRQ WQE 30 and waits on the
  // same key, so its error notice completes that WQE as flushed.
  task automatic qperr_case();
    rwqe_t w;
    rwqe_t srq_wqe;
    cpl_t flush;
    int index;
    int early;
    int srq_base;
    slow_key_retries = 0;
    slow_key_limit = 1 << 30;
    w = random_rwqe(70, 5, 600, 0);
    for (int k = 0; k < w.count; k++) w.key[k] = SLOW_LKEY;
    index = next_index(70);
    send_message(70, w, 600, 0, index, 0);
    srq_wqe = random_rwqe(61, 6, 300, 0);
    for (int k = 0; k < srq_wqe.count; k++) srq_wqe.key[k] = SLOW_LKEY;
    srq_base = released_of(61);
    send_message(61, srq_wqe, 300, 1, 30, 0, 1);
    for (int i = 0; i < 3; i++) begin
      logic [`DN_RXPKT_W-1:0] p;
      int pid;
      new_pid(pid, 300);
      p = request_packet(pid, 70, `DN_OP_WRITE_ONLY, 24'h201 + i, 0);
      p[`DN_RXPKT_PAYLOAD_OFF] = 60;
      p[`DN_RXPKT_PAYLOAD_LEN] = 200;
      p[`DN_RXPKT_RADDR] = 64'h1_7000_0000 + i * 4096;
      p[`DN_RXPKT_RKEY] = GOOD_RKEY;
      offer(p, 0, `DN_RSPK_ACK, 0);
    end
    write_message(71, 64'h1_7100_0000, 3000, 0, 0);
    repeat (400) @(posedge clk);
    early = released_of(70);
    if (early != 0) fail($sformatf("QP 70: %0d packets released before the error", early));
    if (released_of(61) != srq_base) fail("QP 61: its SEND released before the error");
    flush = '{opcode: `DN_CQE_OP_RECV, status: `DN_CQS_WR_FLUSH_ERR, index: 16'd30,
              length: 0, imm: 0, has_imm: 0, srq: 1};
    expected_cpl_list[61].push_back(flush);
    expected_cpls++;
    qp_error_notice(70);
    repeat (20) @(posedge clk);
    qp_error_notice(61);
    drain();
    if (released_of(70) != 4)
      fail($sformatf("QP 70: %0d of 4 parked packets released after the error", released_of(70)));
    if (released_of(61) != srq_base + 1) fail("QP 61: its SEND not released after the error");
    slow_key_limit = 0;
  endtask

  // ==========================================================================
  // Messages acknowledged before a QP error
  // ==========================================================================
  // Each receive WQE named to the doorbell manager, and each QP error
  // notice as -1, in the order they leave
  int rq_notes[int][$];

  always @(posedge clk) begin
    if (!rst && rqnote_valid) begin
      rq_notes[int'(rqnote_data[`DN_RQNOTE_QPN])].push_back(
          rqnote_data[`DN_RQNOTE_ERROR] ? -1 : int'(rqnote_data[`DN_RQNOTE_INDEX]));
    end
  end

  task automatic wait_released(int qpn, int count);
    for (int i = 0; i < 20000 && released_of(qpn) < count; i++) @(posedge clk);
    if (released_of(qpn) < count) fail($sformatf("QP %0d: message not released", qpn));
  endtask

  // With write responses 3,000 cycles late, a SEND on an RQ, a SEND on the
  // SRQ and a WRITE with immediate are released and acknowledged, and then
  // their QPs' error notices come. Each completes with success, and the
  // notice names the RQ WQEs after them.
  task automatic acked_case();
    rwqe_t w;
    int rq_index;
    int write_index;
    int base[int];
    host_latency = 3000;
    rq_notes.delete();
    for (int qpn = 73; qpn <= 74; qpn++) base[qpn] = released_of(qpn);
    base[60] = released_of(60);
    w = random_rwqe(73, 7, 200, 0);
    rq_index = next_index(73);
    send_message(73, w, 200, 0, rq_index);
    w = random_rwqe(60, 8, 200, 0);
    send_message(60, w, 200, 1, 31, 1, 1);
    write_index = next_index(74);
    write_message(74, 64'h1_7400_0000, 200, 1, write_index);
    foreach (base[qpn]) wait_released(qpn, base[qpn] + 1);
    repeat (80) @(posedge clk);
    qp_error_notice(73);
    repeat (20) @(posedge clk);
    qp_error_notice(60);
    repeat (20) @(posedge clk);
    qp_error_notice(74);
    drain();
    host_latency = 0;
    foreach (rq_notes[qpn]) begin
      $display("QP %0d receive queue notes %p", qpn, rq_notes[qpn]);
    end
    if (rq_notes[73].size() != 2 || rq_notes[73][0] != rq_index || rq_notes[73][1] != -1)
      fail($sformatf("QP 73: notes %p, expected RQ index %0d and then the error notice",
                     rq_notes[73], rq_index));
    if (rq_notes[74].size() != 2 || rq_notes[74][0] != write_index || rq_notes[74][1] != -1)
      fail($sformatf("QP 74: notes %p, expected RQ index %0d and then the error notice",
                     rq_notes[74], write_index));
  endtask

  // ==========================================================================
  // SRQ cut behind an earlier SEND of its QP
  // ==========================================================================
  // QP 62's SEND waits 3,000 cycles for its SRQ WQE 32 when the QP's error
  // notice comes, and the commit stage then cuts the SEND that took WQE 33.
  // WQE 32 must complete as flushed ahead of the cut's flush of WQE 33.
  task automatic cut_order_case();
    rwqe_t w;
    cpl_t flush;
    int base;
    host_latency = 3000;
    w = random_rwqe(62, 9, 300, 0);
    base = released_of(62);
    send_message(62, w, 300, 0, 32, 0, 1);
    flush = '{opcode: `DN_CQE_OP_RECV, status: `DN_CQS_WR_FLUSH_ERR, index: 16'd32,
              length: 0, imm: 0, has_imm: 0, srq: 1};
    expected_cpl_list[62].push_back(flush);
    flush.index = 16'd33;
    expected_cpl_list[62].push_back(flush);
    expected_cpls += 2;
    repeat (200) @(posedge clk);
    qp_error_notice(62);
    repeat (30) @(negedge clk);
    cut_valid <= 1;
    cut_data <= '0;
    cut_data[`DN_RXCUT_QPN] <= 62;
    cut_data[`DN_RXCUT_INDEX] <= 33;
    cut_data[`DN_RXCUT_EPSN] <= 24'h302;
    cut_data[`DN_RXCUT_OFFSET] <= 2048;
    cut_data[`DN_RXCUT_RCQN] <= CQN;
    cut_data[`DN_RXCUT_SRQN] <= SRQN;
    cut_data[`DN_RXCUT_PMTU] <= 3;
    @(posedge clk);
    while (!cut_ready) @(posedge clk);
    @(negedge clk);
    cut_valid <= 0;
    drain();
    host_latency = 0;
    if (released_of(62) != base + 1) fail("QP 62: its SEND not released after the error");
  endtask

  // reset in mid-traffic, and a request in the first cycle after it
  task automatic reset_case(int seed);
    logic [`DN_RXPKT_W-1:0] p;
    int pid;
    fork
      mixed_traffic(40, 500);
    join_none
    repeat (rng.range(300, 1500)) @(posedge clk);
    disable fork;
    rst <= 1;
    rxreq_valid <= 0;
    rspev_valid <= 0;
    qperr_valid <= 0;
    repeat (4) @(posedge clk);

    // models start again empty
    expected.delete();
    expected_qpn.delete();
    either.delete();
    expected_jobs.delete();
    expected_cpl_list.delete();
    expected_err_list.delete();
    issued_at_pid.delete();
    pid_qpn.delete();
    qp_offered.delete();
    qp_released.delete();
    qp_msn.delete();
    atomic_results.delete();
    srq_indices.delete();
    message_done_mark.delete();
    message_done_qpn.delete();
    pid_busy.delete();
    release_order.delete();
    released = 0;
    sent_requests = 0;
    issued_count = 0;
    expected_cpls = 0;
    expected_errs = 0;
    seen_jobs = 0;
    seen_cpls = 0;
    seen_errs = 0;
    pins = 0;
    pid_next = 0;

    pid = take_pid();
    pid_busy[pid] = 1;
    frames[pid].delete();
    for (int i = 0; i < 64; i++) frames[pid].push_back(8'h11);
    for (int i = 0; i < 100; i++) begin
      frames[pid].push_back(8'(i * 3 + 1));
      expected[translate(64'h6_0000_0100+i)] = 8'(i * 3 + 1);
    end
    p = '0;
    p[`DN_RXPKT_PID] = pid;
    p[`DN_RXPKT_CSLOT] = 2 + 3;
    p[`DN_RXPKT_QPN] = 2;
    p[`DN_RXPKT_OPCODE] = `DN_OP_WRITE_ONLY;
    p[`DN_RXPKT_CLASS] = `DN_RXC_NEW;
    p[`DN_RXPKT_PAYLOAD_OFF] = 64;
    p[`DN_RXPKT_PAYLOAD_LEN] = 100;
    p[`DN_RXPKT_RADDR] = 64'h6_0000_0100;
    p[`DN_RXPKT_RKEY] = GOOD_RKEY;
    p[`DN_RXPKT_MSG_FIRST] = 1;
    p[`DN_RXPKT_MSG_LAST] = 1;
    // a request offered from the first cycle after reset is taken in the
    // first cycle after initialization and not before
    pid_qpn[pid] = 2;
    rst <= 0;
    rxreq_valid <= 1;
    rxreq_data <= p;
    @(posedge clk);
    while (!init_done) begin
      if (rxreq_ready) fail("request taken during initialization");
      @(posedge clk);
    end
    if (!rxreq_ready) fail("request not taken in the first cycle after initialization");
    while (!rxreq_ready) @(posedge clk);
    rxreq_valid <= 0;
    sent_requests++;
    qp_offered[2] = 1;
    pins++;
    mixed_traffic(30, 700);
    drain();
  endtask


  // ==========================================================================
  // Line rate: 4 KB packets over 64 QPs against a 400-cycle host
  // ==========================================================================
  // Frames arrive at 200 Gb/s whether or not the responder takes them. A
  // frame holds its RX buffer cells from its arrival until its release, and
  // one that would find the request share of the buffer full counts as a
  // drop.
  localparam int LINE_FIRST_QP = 100;
  int            line_qps = 64;
  localparam int LINE_MTU = 4096;
  localparam int LINE_MESSAGE_PACKETS = 4;
  // receive WQEs posted ahead of the message arriving, and named by its hint
  localparam int LINE_AHEAD = 2;
  localparam int REQUEST_CELLS = 224;

  int     line_cells_of    [int];
  int     line_qpn_of      [int];
  int     line_bytes_of    [int];
  int     line_held_total = 0;
  int     line_held_qp     [int];
  int     line_peak_total = 0;
  int     line_peak_qp = 0;
  int     line_buffer_drops = 0;
  int     line_released = 0;
  longint line_worst_wait = 0;
  bit     line_window_open = 0;
  longint line_window_start = 0;
  longint line_window_end = 0;
  longint line_window_bytes = 0;

  always @(posedge clk) begin
    if (!rst && done_valid && line_cells_of.exists(done_data)) begin
      line_held_total -= line_cells_of[done_data];
      line_held_qp[line_qpn_of[done_data]] -= line_cells_of[done_data];
      if (line_window_open) line_window_bytes += line_bytes_of[done_data];
      line_released++;
      if ($test$plusargs("residency")) $display("RES %0d pid %0d qpn %0d", cycle, done_data, line_qpn_of[done_data]);
      line_cells_of.delete(done_data);
    end
  end

  typedef struct {
    logic [`DN_RXPKT_W-1:0] packet;
    bit                     has_event;
    longint                 arrival;
  } line_packet_t;

  line_packet_t line_queue[$];

  // odd QPs place across page boundaries
  function automatic bit [63:0] line_va(int qpn, int message);
    return 64'h8_0000_0000 + qpn * 64'h10_0000 + (message % 3) * 64'h1_0000 +
           ((qpn % 2) ? 64'(100 + qpn * 8) : 64'd0);
  endfunction

  function automatic rwqe_t line_rwqe(int qpn, int message);
    rwqe_t w;
    w.count      = 1;
    w.address[0] = line_va(qpn, message);
    w.length[0]  = LINE_MTU * LINE_MESSAGE_PACKETS;
    w.key[0]     = GOOD_LKEY;
    for (int k = 1; k < 4; k++) begin
      w.address[k] = 0;
      w.length[k]  = 0;
      w.key[k]     = 0;
    end
    return w;
  endfunction

  // The commit stage names the WQE posted behind the one a first packet
  // takes, as its look at the queue after the take finds it.
  logic [`DN_RAHEAD_W-1:0] rahead_queue[$];

  always @(negedge clk) begin
    rahead_valid <= 0;
    if (!rst && rahead_queue.size() != 0) begin
      rahead_valid <= 1;
      rahead_data  <= rahead_queue.pop_front();
    end
  end

  // one packet of QP message traffic, set up in the frame and memory models
  task automatic line_packet(int n, bit sends, output line_packet_t item);
    logic [`DN_RXPKT_W-1:0] p;
    int qpn;
    int part;
    int message;
    int pid;
    int header;
    bit first;
    bit last;
    bit [63:0] va;
    rwqe_t w;
    qpn     = LINE_FIRST_QP + n % line_qps;
    part    = (n / line_qps) % LINE_MESSAGE_PACKETS;
    message = n / (line_qps * LINE_MESSAGE_PACKETS);
    first   = (part == 0);
    last    = (part == LINE_MESSAGE_PACKETS - 1);
    va      = line_va(qpn, message);
    header  = (first && !sends) ? 70 : 54;
    pid     = take_pid();
    while (pid_busy.exists(pid) && pid_busy[pid]) @(posedge clk);
    pid_busy[pid] = 1;
    pid_qpn[pid]  = qpn;
    frames[pid].delete();
    for (int i = 0; i < header; i++) frames[pid].push_back(8'h5a);
    // software keeps LINE_AHEAD receive WQEs posted ahead of the message
    // arriving
    if (sends && first) begin
      if (message == 0) begin
        for (int k = 0; k < LINE_AHEAD; k++) begin
          w = line_rwqe(qpn, k);
          post_rwqe(qpn, k, w);
        end
      end
      w = line_rwqe(qpn, message + LINE_AHEAD);
      post_rwqe(qpn, message + LINE_AHEAD, w);
    end
    for (int i = 0; i < LINE_MTU; i++) begin
      byte unsigned value;
      value = byte'($urandom_range(0, 255));
      frames[pid].push_back(value);
      expect_byte(qpn, translate(va + part * LINE_MTU + i), value);
    end
    for (int i = 0; i < 4; i++) frames[pid].push_back(8'ha5);
    p = '0;
    p[`DN_RXPKT_PID] = pid;
    p[`DN_RXPKT_CSLOT] = qpn + 3;
    p[`DN_RXPKT_QPN] = qpn;
    if (sends)
      p[`DN_RXPKT_OPCODE] = first ? `DN_OP_SEND_FIRST : last ? `DN_OP_SEND_LAST :
                                                           `DN_OP_SEND_MIDDLE;
    else
      p[`DN_RXPKT_OPCODE] = first ? `DN_OP_WRITE_FIRST : last ? `DN_OP_WRITE_LAST :
                                                            `DN_OP_WRITE_MIDDLE;
    p[`DN_RXPKT_PSN] = 24'h1000 + n / line_qps;
    p[`DN_RXPKT_CLASS] = `DN_RXC_NEW;
    p[`DN_RXPKT_PAYLOAD_OFF] = header;
    p[`DN_RXPKT_PAYLOAD_LEN] = LINE_MTU;
    p[`DN_RXPKT_RADDR] = va;
    p[`DN_RXPKT_RKEY] = GOOD_RKEY;
    p[`DN_RXPKT_MSG_OFFSET] = part * LINE_MTU;
    p[`DN_RXPKT_RQ_INDEX] = message;
    p[`DN_RXPKT_MSG_FIRST] = first;
    p[`DN_RXPKT_MSG_LAST] = last;
    if (sends && last) begin
      cpl_t c;
      c = '{default: 0};
      c.opcode = `DN_CQE_OP_RECV;
      c.index = message;
      c.length = LINE_MTU * LINE_MESSAGE_PACKETS;
      expected_cpl_list[qpn].push_back(c);
      expected_cpls++;
    end
    line_cells_of[pid] = (frames[pid].size() + 255) / 256;
    line_qpn_of[pid]   = qpn;
    line_bytes_of[pid] = frames[pid].size();
    item.packet        = p;
    item.has_event     = last;
  endtask

  task automatic line_rate_case(bit sends, int packets, string name);
    longint start;
    longint bytes;
    int fed;
    real rate;
    line_released = 0;
    line_window_bytes = 0;
    line_worst_wait = 0;
    line_buffer_drops = 0;
    line_peak_total = 0;
    line_peak_qp = 0;
    start = cycle + 10;
    bytes = 0;
    fed = 0;
    fork
      // arrivals at 78.125 bytes a cycle
      for (int n = 0; n < packets; n++) begin
        line_packet_t item;
        int pid;
        int qpn;
        line_packet(n, sends, item);
        pid = item.packet[`DN_RXPKT_PID];
        qpn = item.packet[`DN_RXPKT_QPN];
        item.arrival = start + (bytes * 8) / 625;
        while (cycle < item.arrival) @(posedge clk);
        // placement is measured from the arrival of the first eighth of the
        // packets to that of the last eighth, leaving out the start and drain
        if (n == packets / 8) begin
          line_window_open  = 1;
          line_window_start = cycle;
        end
        if (n == packets - packets / 8) begin
          line_window_open = 0;
          line_window_end  = cycle;
        end
        bytes += line_bytes_of[pid];
        if (line_held_total + line_cells_of[pid] > REQUEST_CELLS) line_buffer_drops++;
        if (!line_held_qp.exists(qpn)) line_held_qp[qpn] = 0;
        line_held_total += line_cells_of[pid];
        line_held_qp[qpn] += line_cells_of[pid];
        if (line_held_total > line_peak_total) line_peak_total = line_held_total;
        if (line_held_qp[qpn] > line_peak_qp) line_peak_qp = line_held_qp[qpn];
        line_queue.push_back(item);
        if ($test$plusargs("residency")) $display("ARR %0d pid %0d qpn %0d held %0d", cycle, pid, qpn, line_held_total);
      end
      // the commit stage hands them over as the responder takes them
      while (fed < packets) begin
        line_packet_t item;
        if (line_queue.size() == 0) begin
          @(posedge clk);
        end else begin
          item = line_queue.pop_front();
          if (sends && item.packet[`DN_RXPKT_MSG_FIRST]) begin
            logic [`DN_RAHEAD_W-1:0] hint;
            hint = '0;
            hint[`DN_RAHEAD_INDEX] = item.packet[`DN_RXPKT_RQ_INDEX] + 1;
            hint[`DN_RAHEAD_QN]    = item.packet[`DN_RXPKT_QPN];
            hint[`DN_RAHEAD_CSLOT] = item.packet[`DN_RXPKT_CSLOT];
            hint[`DN_RAHEAD_COUNT] = LINE_AHEAD;
            rahead_queue.push_back(hint);
          end
          offer(item.packet, item.has_event, `DN_RSPK_ACK, 0);
          if (cycle - item.arrival > line_worst_wait) line_worst_wait = cycle - item.arrival;
          fed++;
        end
      end
    join
    drain();
    rate = (line_window_end > line_window_start) ?
        real'(line_window_bytes) / real'(line_window_end - line_window_start) : 0.0;
    $display("%s: %0d packets over %0d QPs, %0.2f frame bytes per cycle placed, %0d key misses",
             name, packets, line_qps, rate, key_misses);
    $display("%s: peak %0d buffer cells, peak %0d cells of one QP, longest wait %0d cycles",
             name, line_peak_total, line_peak_qp, line_worst_wait);
    $display("%s: %0d dropped for buffer room", name, line_buffer_drops);
    if (line_released != packets)
      fail($sformatf("%s: %0d of %0d packets released", name, line_released, packets));
    if (rate < 78.0) fail($sformatf("%s: %0.2f frame bytes per cycle, below 78", name, rate));
    if (line_buffer_drops != 0)
      fail($sformatf("%s: %0d packets would be dropped", name, line_buffer_drops));
  endtask

  initial begin
    longint unsigned seed;
    int phase_start;
    // the run's seed comes from the simulator's seed unless it is given
    if (!$value$plusargs("seed=%d", seed)) seed = {32'($urandom), 32'($urandom)};
    rng = new(seed);
    cfg = '0;
    cfg[`DN_CFG_RRE_BASE] = RRE_BASE;
    rxreq_valid = 0;
    rspev_valid = 0;
    rahead_valid = 0;
    qperr_valid = 0;
    qperr_data = '0;
    cmd_valid = 0;
    cmd_data = '0;
    rst = 1;
    repeat (5) @(posedge clk);
    rst <= 0;
    @(posedge clk);
    while (!init_done) @(posedge clk);

    // the line-rate measurements run as their own tests, resp_line_rate and
    // resp_line_rate_send
    if ($test$plusargs("line_rate")) begin
      int packets;
      if (!$value$plusargs("packets=%d", packets)) packets = 4096;
      if (!$value$plusargs("key_miss_percent=%d", key_miss_percent)) key_miss_percent = 0;
      if (!$value$plusargs("qps=%d", line_qps)) line_qps = 64;
      bp = 0;
      host_latency = 400;
      phase_start = errors;
      if ($test$plusargs("sends")) begin
        line_rate_case(1, packets, "line-rate SENDs");
        check_phase("line-rate SENDs");
      end else begin
        line_rate_case(0, packets, "line-rate WRITEs");
        check_phase("line-rate WRITEs");
      end
      $display("phase line rate: %0d errors", errors - phase_start);
      if (errors == 0) $display("PASS resp seed %0d", seed);
      else $display("FAIL resp seed %0d: %0d errors", seed, errors);
      $finish;
    end

    // the lane kept for the oldest parked atomic runs as its own test,
    // resp_atomic_lanes
`ifndef DN_NO_ATOMIC
    if ($test$plusargs("atomic_lanes")) begin
      phase_start = errors;
      lane_reservation_case();
      check_phase("lanes behind a parked atomic");
      $display("phase lanes behind a parked atomic: %0d errors", errors - phase_start);
      if (errors == 0) $display("PASS resp seed %0d", seed);
      else $display("FAIL resp seed %0d: %0d errors", seed, errors);
      $finish;
    end
`endif

    phase_start = errors;
    mixed_traffic(MESSAGES, 0);
    drain();
    check_phase("mixed traffic");
    $display("phase mixed traffic: %0d errors", errors - phase_start);

    phase_start = errors;
    error_cases();
    drain();
    check_phase("errors and RNR");
    $display("phase errors and RNR: %0d errors", errors - phase_start);

    // per-QP parking runs as its own test, resp_park
    if ($test$plusargs("park")) begin
      phase_start = errors;
      parking_case();
      check_phase("per-QP parking");
      $display("phase per-QP parking: %0d errors", errors - phase_start);
    end

    phase_start = errors;
    duplicate_cases();
    drain();
    check_phase("duplicates from the ring");
    $display("phase duplicates from the ring: %0d errors", errors - phase_start);

    phase_start = errors;
`ifndef DN_NO_ATOMIC
    atomic_race();
    atomic_commit_order();
`else
    atomic_refused();
    drain();
`endif
    check_phase("atomics on one address");
    $display("phase atomics on one address: %0d errors", errors - phase_start);

    phase_start = errors;
    srq_case();
    check_phase("shared receive queue");
    $display("phase shared receive queue: %0d errors", errors - phase_start);

    phase_start = errors;
    qperr_case();
    check_phase("QP error with parked work");
    $display("phase QP error with parked work: %0d errors", errors - phase_start);

    phase_start = errors;
    acked_case();
    check_phase("messages acknowledged before a QP error");
    $display("phase messages acknowledged before a QP error: %0d errors", errors - phase_start);

    phase_start = errors;
    cut_order_case();
    check_phase("SRQ cut behind an earlier SEND");
    $display("phase SRQ cut behind an earlier SEND: %0d errors", errors - phase_start);

    phase_start = errors;
    reset_case(int'(seed));
    check_phase("reset");
    $display("phase reset: %0d errors", errors - phase_start);

    if (errors == 0) $display("PASS resp seed %0d", seed);
    else $display("FAIL resp seed %0d: %0d errors", seed, errors);
    $finish;
  end

  initial begin
    #(CLOCK_NS * 1000000);
    $error(
        "timeout: %0d of %0d released, lane steps %0d %0d %0d %0d, writer busy %0b beat %0d of %0d, %0d jobs left",
        released, sent_requests, u_dut.g_lane[0].u_place.step_reg, u_dut.g_lane[1].u_place.step_reg,
        u_dut.g_lane[2].u_place.step_reg, u_dut.g_lane[3].u_place.step_reg, u_dut.u_host.u_write.busy_reg,
        u_dut.u_host.u_write.beat_reg, u_dut.u_host.u_write.beats_reg, jobs_left());
    $finish;
  end

endmodule
