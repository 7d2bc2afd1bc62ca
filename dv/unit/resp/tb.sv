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
  logic                      unpin_valid;
  logic [   `DN_UNPIN_W-1:0] unpin_data;
  logic                      job_valid;
  logic                      job_ready;
  logic [    `DN_RJOB_W-1:0] job_data;
  logic                      cpl_valid;
  logic                      cpl_ready;
  logic [     `DN_CPL_W-1:0] cpl_data;
  logic                      err_valid;
  logic [     `DN_CPL_W-1:0] err_data;

  dn_resp u_dut (
      .clk                  (clk),
      .rst                  (rst),
      .cfg                  (cfg),
      .init_done            (init_done),
      .s_cmd_valid          (1'b0),
      .s_cmd_data           ('0),
      .cmd_done             (cmd_done),
      .cmd_status           (cmd_status),
      .s_rxreq_valid        (rxreq_valid),
      .s_rxreq_ready        (rxreq_ready),
      .s_rxreq_data         (rxreq_data),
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
      .s_rspwr_rsp_valid    (1'b0),
      .s_rspwr_rsp_data     ('0),
      .wr_issued            (wr_issued),
      .wr_done              (wr_done),
      .m_punpin_valid       (unpin_valid),
      .m_punpin_data        (unpin_data),
      .s_qperr_valid        (qperr_valid),
      .s_qperr_data         (qperr_data),
      .m_rjob_valid         (job_valid),
      .m_rjob_ready         (job_ready),
      .m_rjob_data          (job_data),
      .s_rjdone_valid       (1'b0),
      .s_rjdone_data        ('0),
      .m_rcpl_valid         (cpl_valid),
      .m_rcpl_ready         (cpl_ready),
      .m_rcpl_data          (cpl_data),
      .m_rsperr_valid       (err_valid),
      .m_rsperr_ready       (1'b1),
      .m_rsperr_data        (err_data)
  );

  bind dn_resp dn_resp_chk u_chk (.*);

  dn_rand rng;
  int     errors = 0;
  int     bp = 20;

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
  byte unsigned        memory           [bit [63:0]];
  int                  burst_left = 0;
  bit           [63:0] burst_address;
  int                  issued_count = 0;
  longint              done_due         [$];
  longint              cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    wr_ready <= !rng.percent(bp);
    if (rst) begin
      wr_issued <= 0;
      wr_done   <= 0;
      burst_left = 0;
      done_due.delete();
    end else begin
      if (wr_valid && wr_ready) begin
        logic [`DN_KEEP_W-1:0] strobe;
        strobe = wr_data[`DN_WRBEAT_STRB];
        if (burst_left == 0) begin
          burst_left    = wr_data[`DN_WRBEAT_BEATS];
          burst_address = wr_data[`DN_WRBEAT_ADDR];
          if (burst_left < 1 || burst_left > 4) fail("burst of a bad length");
          if (burst_address[6:0] != 0) fail("burst address not aligned");
          if ((burst_address[8:7] + burst_left) > 4) fail("burst crosses 512 bytes");
          wr_issued <= wr_issued + 1;
          issued_count++;
          done_due.push_back(cycle + rng.range(20, 300));
        end
        for (int i = 0; i < 128; i++) begin
          if (strobe[i]) memory[burst_address+i] = wr_data[8*i+:8];
        end
        burst_left--;
        if (wr_data[`DN_WRBEAT_LAST] != (burst_left == 0)) fail("burst last flag wrong");
        burst_address += 128;
      end
      if (done_due.size() != 0 && done_due[0] <= cycle) begin
        void'(done_due.pop_front());
        wr_done <= wr_done + 1;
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
        r.due = cycle + rng.range(4, 60);
        if (hrd_data[`DN_RDREQ_BEATS] != 1) fail("receive WQE or ring read not one beat");
        if (hrd_data[6:0] != 0) fail("host read address not aligned");
        host_reads.push_back(r);
        host_read_count++;
        if (hrd_data[`DN_RDREQ_USER] != 0) ring_read_count++;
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

  always @(posedge clk) begin
    conn_1                         <= !rst && conn_valid;
    conn_slot_1                    <= conn_data;
    conn_rsp_valid                 <= conn_1;
    conn_rsp_data                  <= '0;
    conn_rsp_data[`DN_QPC_PD]      <= PD;
    conn_rsp_data[`DN_QPC_RCQN]    <= CQN;
    conn_rsp_data[`DN_QPC_RQ_BASE] <= rq_base_of(int'(conn_slot_1) - 3) | RQ_LOG;
  end

  typedef struct {
    longint                due;
    logic [`DN_KRSP_W-1:0] data;
  } key_answer_t;
  key_answer_t key_answers          [$];
  int          key_checks = 0;
  int          slow_key_retries = 0;
  int          slow_key_limit = 0;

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
      if (key_data[`DN_KREQ_REMOTE] && key_data[`DN_KREQ_ACCESS] != (4'd1 << `DN_ACC_REM_WRITE))
        fail("rkey check without remote write");
      if (!key_data[`DN_KREQ_REMOTE] && key_data[`DN_KREQ_ACCESS] != (4'd1 << `DN_ACC_LOCAL_WRITE))
        fail("lkey check without local write");
      key_checks++;
      if (key_data[`DN_KREQ_REMOTE] ? (key_data[`DN_KREQ_KEY] != GOOD_RKEY) :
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
      if (slow_key_retries > slow_key_limit && a.data[`DN_KRSP_STATUS] == `DN_KS_RETRY &&
          key_data[`DN_KREQ_KEY] == SLOW_LKEY) begin
        a.data[`DN_KRSP_STATUS] = `DN_KS_OK;
        a.data[`DN_KRSP_PA] = translate(va);
        a.data[`DN_KRSP_PAGE_LEFT] = 4096 - va[11:0];
      end
      key_answers.push_back(a);
    end
    if (rst) key_answers.delete();
    if (key_answers.size() != 0 && key_answers[0].due <= cycle) begin
      key_rsp_valid <= 1;
      key_rsp_data  <= key_answers.pop_front().data;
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
  typedef struct {
    logic [`DN_RXPKT_W-1:0] packet;
    bit                     has_event;
    logic [`DN_RSPEV_W-1:0] event_data;
  } item_t;

  item_t        items             [$];
  int           released = 0;
  int           sent_requests = 0;
  int           issued_at_release [int];
  int           event_seq         [$];
  byte unsigned expected          [bit   [63:0]];
  typedef struct {
    int       mark;
    bit [2:0] kind;
    bit [7:0] syndrome;
  } job_t;
  typedef struct {
    bit [7:0]  opcode;
    bit [7:0]  status;
    bit [15:0] index;
    bit [31:0] length;
    bit [31:0] imm;
    bit        has_imm;
  } cpl_t;
  job_t expected_jobs          [int] [$];
  cpl_t expected_cpl_list      [int] [$];
  cpl_t expected_err_list      [int] [$];
  int   expected_errs = 0;
  int   seen_errs = 0;
  int   expected_job_count = 0;
  int   expected_cpls = 0;
  int   seen_jobs = 0;
  int   seen_cpls = 0;
  int   read_issue_mark        [int];
  bit   pid_busy               [int];
  int   pins = 0;
  int   release_order          [$];

  // releases: count, and record the write count at each release
  always @(posedge clk) begin
    if (!rst && done_valid) begin
      released++;
      pid_busy[done_data] = 0;
      issued_at_release[released] = issued_count;
    end
    if (!rst && unpin_valid) pins--;
    if (!rst && done_valid) release_order.push_back(done_data);
  end


  // jobs: ACKs only after their packets were placed, READs only after the writes
  always @(posedge clk) begin
    job_ready <= !rng.percent(bp);
    cpl_ready <= !rng.percent(bp);
    if (!rst && job_valid && job_ready) begin
      job_t want;
      int   qpn;
      qpn = job_data[`DN_RJOB_QPN];
      seen_jobs++;
      if (expected_jobs[qpn].size() == 0) begin
        fail($sformatf("job of QP %0d, kind %0d, not expected", qpn, job_data[`DN_RJOB_KIND]));
      end else begin
        want = expected_jobs[qpn].pop_front();
        expected_job_count--;
        if (released < want.mark)
          fail($sformatf("job before its %0d packets were placed (%0d)", want.mark, released));
        if (job_data[`DN_RJOB_KIND] != want.kind)
          fail($sformatf(
               "QP %0d job kind %0d, expected %0d", qpn, job_data[`DN_RJOB_KIND], want.kind));
        if (want.kind == `DN_RSPK_NAK || want.kind == `DN_RSPK_RNR) begin
          if (job_data[`DN_RJOB_AETH] >> 24 != want.syndrome)
            fail(
                $sformatf(
                "QP %0d syndrome %h, expected %h", qpn, job_data[`DN_RJOB_AETH] >> 24, want.syndrome
                ));
        end
        if (job_data[`DN_RJOB_KIND] == `DN_RSPK_READ) begin
          int need;
          need = issued_at_release[want.mark];
          if ($signed(16'(wr_done - need)) < 0)
            fail("READ job released before earlier writes completed");
          if (job_data[`DN_RJOB_RKEY] != read_rkey(
                  qpn, job_data[`DN_RJOB_RRE_INDEX]
              ) || job_data[`DN_RJOB_LEN] != 32'd100 * job_data[`DN_RJOB_RRE_INDEX] + qpn + 1 ||
                  job_data[`DN_RJOB_VA] != read_va(
                  qpn, job_data[`DN_RJOB_RRE_INDEX]
              ))
            fail($sformatf("QP %0d READ job fields from the ring entry wrong", qpn));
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
            cpl_data[`DN_CPL_STATUS] != 0 || cpl_data[`DN_CPL_INDEX] != want.index ||
            cpl_data[`DN_CPL_BYTE_LEN] != want.length ||
            cpl_data[`DN_CPL_FLAGS] != (want.has_imm ? 8'h02 : 8'h00) ||
            (want.has_imm && cpl_data[`DN_CPL_IMM] != want.imm))
          fail($sformatf(
               "QP %0d receive completion %h, expected opcode %h index %0d length %0d",
               qpn,
               cpl_data,
               want.opcode,
               want.index,
               want.length
               ));
      end
    end
    if (!rst && err_valid) begin
      int qpn;
      qpn = err_data[`DN_CPL_QPN];
      seen_errs++;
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

  task automatic push_item(item_t it);
    items.push_back(it);
  endtask

  // a request, and an event for it when the model calls for one
  // Requests and events are set up on the falling edge, so a set never meets
  // the clear of the previous transfer in one time step: Verilator commits
  // such a pair in the order of the statements in the source.
  task automatic offer(logic [`DN_RXPKT_W-1:0] packet, bit has_event, bit [2:0] kind,
                       bit [3:0] rre);
    @(negedge clk);
    rxreq_valid <= 1;
    rxreq_data  <= packet;
    do @(posedge clk); while (!rxreq_ready);
    rxreq_valid <= 0;
    sent_requests++;
    pins++;
    if (has_event) begin
      @(negedge clk);
      rspev_valid <= 1;
      rspev_data <= '0;
      rspev_data[`DN_RSPEV_QPN] <= packet[`DN_RXPKT_QPN];
      rspev_data[`DN_RSPEV_KIND] <= kind;
      rspev_data[`DN_RSPEV_PSN] <= packet[`DN_RXPKT_PSN];
      rspev_data[`DN_RSPEV_RRE_INDEX] <= rre;
      begin
        job_t j;
        j.mark = sent_requests;
        j.kind = kind;
        j.syndrome = 0;
        expected_jobs[packet[`DN_RXPKT_QPN]].push_back(j);
      end
      expected_job_count++;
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
        expected[translate(va+offset+i)] = value;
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
    @(negedge clk);
    rspev_valid                    <= 1;
    rspev_data                     <= '0;
    rspev_data[`DN_RSPEV_QPN]      <= qpn;
    rspev_data[`DN_RSPEV_CSLOT]    <= qpn + 3;
    rspev_data[`DN_RSPEV_KIND]     <= kind;
    rspev_data[`DN_RSPEV_PSN]      <= psn;
    rspev_data[`DN_RSPEV_SYNDROME] <= syndrome;
    j.mark = sent_requests;
    j.kind = kind;
    j.syndrome = syndrome;
    expected_jobs[qpn].push_back(j);
    expected_job_count++;
    do @(posedge clk); while (!rspev_ready);
    rspev_valid <= 0;
  endtask

  function automatic void expect_nak(int qpn, bit [7:0] syndrome);
    job_t j;
    j.mark = sent_requests;
    j.kind = `DN_RSPK_NAK;
    j.syndrome = syndrome;
    expected_jobs[qpn].push_back(j);
    expected_job_count++;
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

  // A receive WQE slot is written again only once the message that used it
  // sixteen posts earlier has been released.
  task automatic post_rwqe(int qpn, int index, rwqe_t w);
    bit [63:0] at;
    int key;
    key = qpn * 65536 + (index % 16);
    if (message_done_mark.exists(key)) while (released < message_done_mark[key]) @(posedge clk);
    at = rq_base_of(qpn) + 64 * (index % (1 << RQ_LOG));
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

  task automatic send_message(int qpn, rwqe_t w, int length, bit with_imm, int index,
                              bit place = 1);
    int offset;
    int mtu;
    mtu = 1024;
    offset = 0;
    post_rwqe(qpn, index, w);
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
        if (place) expected[translate(message_va(w, offset+i))] = value;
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
      if (last && place) begin
        cpl_t c;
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
    message_done_mark[qpn*65536+(index%16)] = sent_requests;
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
                                    expected_job_count != 0 || seen_cpls < expected_cpls ||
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
      if (!memory.exists(address) || memory[address] != expected[address]) wrong++;
    end
    if (wrong != 0)
      fail($sformatf("%s: %0d placed bytes wrong of %0d", name, wrong, expected.size()));
    if (released != sent_requests)
      fail($sformatf("%s: %0d of %0d packets released", name, released, sent_requests));
    if (pins != 0) fail($sformatf("%s: %0d pins not released", name, pins));
    if (expected_job_count != 0) fail($sformatf("%s: %0d jobs missing", name, expected_job_count));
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
    expect_nak(40, {3'b011, 5'd1});
    while (seen_errs < expected_errs) @(posedge clk);
    qp_error_notice(40);

    // bad lkey in the receive WQE: NAK remote access error
    w = random_rwqe(41, 2, 500, 0);
    w.key[w.count-1] = 32'h0bad_0001;
    index = next_index(41);
    expect_error(41, `DN_CQS_LOC_PROT_ERR, index, `DN_CQE_OP_RECV_IMM);
    send_message(41, w, 500, 1, index, 0);
    expect_nak(41, {3'b011, 5'd2});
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
      expect_nak(42, {3'b011, 5'd2});
    end
    while (seen_errs < expected_errs) @(posedge clk);
    qp_error_notice(42);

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
    expected_jobs.delete();
    expected_cpl_list.delete();
    expected_err_list.delete();
    issued_at_release.delete();
    message_done_mark.delete();
    pid_busy.delete();
    release_order.delete();
    released = 0;
    sent_requests = 0;
    issued_count = 0;
    expected_job_count = 0;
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
    rst <= 0;
    rxreq_valid <= 1;
    rxreq_data <= p;
    @(posedge clk);
    if (!rxreq_ready) fail("request not taken in the first cycle after reset");
    while (!rxreq_ready) @(posedge clk);
    rxreq_valid <= 0;
    sent_requests++;
    pins++;
    mixed_traffic(30, 700);
    drain();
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
    qperr_valid = 0;
    qperr_data = '0;
    rst = 1;
    repeat (5) @(posedge clk);
    rst <= 0;
    @(posedge clk);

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
        "timeout: %0d of %0d released, step %0d, writer busy %0b beat %0d of %0d, rows valid %0b credit %0d",
        released, sent_requests, u_dut.u_place.step_reg, u_dut.u_write.busy_reg,
        u_dut.u_write.beat_reg, u_dut.u_write.beats_reg, u_dut.u_write.row_valid,
        u_dut.u_write.credit_reg);
    $finish;
  end

endmodule
