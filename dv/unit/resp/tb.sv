// ----------------------------------------------------------------------------
// tb.sv
// Responder unit test: WRITE placement, READ jobs, ACK order
// ----------------------------------------------------------------------------
`timescale 1ns / 1ps
`include "dn_defs.vh"

module tb;
  import dn_tb_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int        CLOCK_NS  = 3;
  localparam int        MESSAGES  = 120;
  localparam bit [31:0] GOOD_RKEY = 32'h0000_5101;
  localparam bit [63:0] RRE_BASE  = 64'h0000_0070_0000_0000;
  localparam int        PD        = 7;
  localparam int        CQN       = 5;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst = 1'b1;

  always #(CLOCK_NS / 2.0) clk = ~clk;

  logic [      `DN_CFG_W-1:0] cfg;
  logic                       init_done;
  logic                       cmd_done;
  logic [                7:0] cmd_status;
  logic                       rxreq_valid;
  logic                       rxreq_ready;
  logic [    `DN_RXPKT_W-1:0] rxreq_data;
  logic                       rspev_valid;
  logic                       rspev_ready;
  logic [    `DN_RSPEV_W-1:0] rspev_data;
  logic                       rd_valid;
  logic                       rd_ready;
  logic [     `DN_RXRD_W-1:0] rd_data;
  logic                       rd_rsp_valid;
  logic [     `DN_DATA_W-1:0] rd_rsp_data;
  logic                       done_valid;
  logic [   `DN_RXDONE_W-1:0] done_data;
  logic                       conn_valid;
  logic [  `DN_SLOTREQ_W-1:0] conn_data;
  logic                       conn_rsp_valid;
  logic [ `DN_QPC_CONN_W-1:0] conn_rsp_data;
  logic                       key_valid;
  logic                       key_ready;
  logic [     `DN_KREQ_W-1:0] key_data;
  logic                       key_rsp_valid;
  logic [     `DN_KRSP_W-1:0] key_rsp_data;
  logic                       hrd_valid;
  logic [    `DN_RDREQ_W-1:0] hrd_data;
  logic                       wr_valid;
  logic                       wr_ready;
  logic [   `DN_WRBEAT_W-1:0] wr_data;
  logic [    `DN_WRNUM_W-1:0] wr_issued;
  logic [    `DN_WRNUM_W-1:0] wr_done;
  logic                       unpin_valid;
  logic [    `DN_UNPIN_W-1:0] unpin_data;
  logic                       job_valid;
  logic                       job_ready;
  logic [     `DN_RJOB_W-1:0] job_data;
  logic                       cpl_valid;
  logic                       cpl_ready;
  logic [      `DN_CPL_W-1:0] cpl_data;
  logic                       err_valid;
  logic [      `DN_CPL_W-1:0] err_data;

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
    .m_rsprd_ready        (1'b1),
    .m_rsprd_data         (hrd_data),
    .s_rsprd_rsp_valid    (1'b0),
    .s_rsprd_rsp_data     ('0),
    .m_rspwr_valid        (wr_valid),
    .m_rspwr_ready        (wr_ready),
    .m_rspwr_data         (wr_data),
    .s_rspwr_rsp_valid    (1'b0),
    .s_rspwr_rsp_data     ('0),
    .wr_issued            (wr_issued),
    .wr_done              (wr_done),
    .m_punpin_valid       (unpin_valid),
    .m_punpin_data        (unpin_data),
    .s_qperr_valid        (1'b0),
    .s_qperr_data         ('0),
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
  byte unsigned memory[bit [63:0]];
  int           burst_left = 0;
  bit [63:0]    burst_address;
  int           issued_count = 0;
  longint       done_due[$];
  longint       cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    wr_ready <= !rng.percent(bp);
    if (rst) begin
      wr_issued <= 0;
      wr_done   <= 0;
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
  // Connection segment and key models
  // ==========================================================================
  logic conn_1;

  always @(posedge clk) begin
    conn_1         <= !rst && conn_valid;
    conn_rsp_valid <= conn_1;
    conn_rsp_data  <= '0;
    conn_rsp_data[`DN_QPC_PD]   <= PD;
    conn_rsp_data[`DN_QPC_RCQN] <= CQN;
  end

  typedef struct {
    longint                due;
    logic [`DN_KRSP_W-1:0] data;
  } key_answer_t;
  key_answer_t key_answers[$];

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
      if (key_data[`DN_KREQ_ACCESS] != (4'd1 << `DN_ACC_REM_WRITE)) fail("key check without remote write");
      if (key_data[`DN_KREQ_KEY] != GOOD_RKEY) begin
        a.data[`DN_KRSP_STATUS] = `DN_KS_BAD_KEY;
      end else if (rng.percent(5)) begin
        a.data[`DN_KRSP_STATUS] = `DN_KS_RETRY;
      end else begin
        a.data[`DN_KRSP_STATUS] = `DN_KS_OK;
        a.data[`DN_KRSP_PA] = translate(va);
        a.data[`DN_KRSP_PAGE_LEFT] = 4096 - va[11:0];
      end
      a.due = cycle + rng.range(1, 10);
      key_answers.push_back(a);
    end
    if (key_answers.size() != 0 && key_answers[0].due <= cycle) begin
      key_rsp_valid <= 1;
      key_rsp_data  <= key_answers.pop_front().data;
    end
  end

  // ==========================================================================
  // RX buffer model: frames by packet id, rows answered three cycles later
  // ==========================================================================
  byte unsigned frames[int][$];
  logic         rd_1;
  logic         rd_2;
  logic [13:0]  rd_req_1;
  logic [13:0]  rd_req_2;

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

  item_t       items[$];
  int          released = 0;
  int          sent_requests = 0;
  int          issued_at_release[int];
  int          event_seq[$];
  byte unsigned expected[bit [63:0]];
  int          expected_jobs[int][$];
  int          expected_job_count = 0;
  int          expected_cpls = 0;
  int          seen_jobs = 0;
  int          seen_cpls = 0;
  int          read_issue_mark[int];
  bit          pid_busy[int];
  int          pins = 0;

  // releases: count, and record the write count at each release
  always @(posedge clk) begin
    if (!rst && done_valid) begin
      released++;
      pid_busy[done_data] = 0;
      issued_at_release[released] = issued_count;
    end
    if (!rst && unpin_valid) pins--;
  end

  // jobs: ACKs only after their packets were placed, READs only after the writes
  always @(posedge clk) begin
    job_ready <= !rng.percent(bp);
    cpl_ready <= !rng.percent(bp);
    if (!rst && job_valid && job_ready) begin
      int mark;
      seen_jobs++;
      mark = expected_jobs[job_data[`DN_RJOB_QPN]].pop_front();
      expected_job_count--;
      if (released < mark) fail($sformatf("job before its %0d packets were placed (%0d)", mark, released));
      if (job_data[`DN_RJOB_KIND] == `DN_RSPK_READ) begin
        int need;
        need = issued_at_release[mark];
        if ($signed(16'(wr_done - need)) < 0) fail("READ job released before earlier writes completed");
        if (job_data[`DN_RJOB_RKEY] != 32'h7777_0000 + job_data[`DN_RJOB_RRE_INDEX] ||
            job_data[`DN_RJOB_LEN] != 32'd100 * job_data[`DN_RJOB_RRE_INDEX] + 1)
          fail("READ job fields from the ring entry wrong");
      end
    end
    if (!rst && cpl_valid && cpl_ready) begin
      seen_cpls++;
      if (cpl_data[`DN_CPL_OPCODE] != `DN_CQE_OP_RECV_WRITE_IMM || cpl_data[`DN_CPL_CQN] != CQN ||
          cpl_data[`DN_CPL_IMM] != 32'hc0ffee00 + cpl_data[`DN_CPL_INDEX])
        fail("receive completion fields wrong");
    end
    if (!rst && err_valid) fail("unexpected access error");
  end

  task automatic push_item(item_t it);
    items.push_back(it);
  endtask

  // a request, and an event for it when the model calls for one
  task automatic offer(logic [`DN_RXPKT_W-1:0] packet, bit has_event, bit [2:0] kind, bit [3:0] rre);
    rxreq_valid <= 1;
    rxreq_data  <= packet;
    do @(posedge clk); while (!rxreq_ready);
    rxreq_valid <= 0;
    sent_requests++;
    pins++;
    if (has_event) begin
      rspev_valid <= 1;
      rspev_data  <= '0;
      rspev_data[`DN_RSPEV_QPN]  <= packet[`DN_RXPKT_QPN];
      rspev_data[`DN_RSPEV_KIND] <= kind;
      rspev_data[`DN_RSPEV_PSN]  <= packet[`DN_RXPKT_PSN];
      rspev_data[`DN_RSPEV_RRE_INDEX] <= rre;
      expected_jobs[packet[`DN_RXPKT_QPN]].push_back(sent_requests);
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
      last = (offset + chunk == length);
      pid = take_pid();
      while (pid_busy.exists(pid) && pid_busy[pid]) @(posedge clk);
      pid_busy[pid] = 1;
      header = rng.range(54, 106);
      frames[pid].delete();
      for (int i = 0; i < header; i++) frames[pid].push_back(8'h5a);
      for (int i = 0; i < chunk; i++) begin
        byte unsigned value;
        value = byte'($urandom_range(0, 255) ^ (va + offset + i));
        frames[pid].push_back(value);
        expected[translate(va + offset + i)] = value;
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
      if (last && with_imm) expected_cpls++;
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
    p[`DN_RXPKT_RADDR] = 64'h2000_0000 + rre * 4096;
    p[`DN_RXPKT_RKEY] = 32'h7777_0000 + rre;
    p[`DN_RXPKT_DMALEN] = 100 * rre + 1;
    p[`DN_RXPKT_RRE_INDEX] = rre;
    p[`DN_RXPKT_MSG_FIRST] = 1;
    p[`DN_RXPKT_MSG_LAST] = 1;
    offer(p, 1, `DN_RSPK_READ, rre[3:0]);
  endtask

  initial begin
    longint unsigned seed;
    int rre_next[int];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);
    cfg = '0;
    cfg[`DN_CFG_RRE_BASE] = RRE_BASE;
    rxreq_valid = 0;
    rspev_valid = 0;
    rst = 1;
    repeat (5) @(posedge clk);
    rst <= 0;
    @(posedge clk);

    // WRITEs across 4 KB pages, WRITE with immediate, READs behind them
    for (int m = 0; m < MESSAGES; m++) begin
      int qpn;
      int choice;
      qpn = rng.below(4);
      choice = rng.below(10);
      if (choice < 7) begin
        write_message(qpn, 64'h1_0000_0000 + qpn * 64'h100_0000 + m * 8192 + rng.range(0, 4095),
                      rng.range(0, 5000), choice >= 5, m);
      end else begin
        if (!rre_next.exists(qpn)) rre_next[qpn] = 0;
        read_request(qpn, rre_next[qpn] % 16);
        rre_next[qpn]++;
      end
    end

    // drain
    for (int i = 0; i < 200000 && (released < sent_requests || done_due.size() != 0 ||
                                    expected_job_count != 0 ||
                                    seen_cpls < expected_cpls); i++)
      @(posedge clk);
    repeat (400) @(posedge clk);

    // memory image
    begin
      int wrong;
      wrong = 0;
      foreach (expected[address]) begin
        if (!memory.exists(address) || memory[address] != expected[address]) wrong++;
      end
      if (wrong != 0) fail($sformatf("%0d placed bytes wrong of %0d", wrong, expected.size()));
      $display("placed %0d bytes, %0d bursts, %0d requests, %0d jobs, %0d completions",
               expected.size(), issued_count, sent_requests, seen_jobs, seen_cpls);
    end
    if (released != sent_requests) fail($sformatf("%0d of %0d packets released", released, sent_requests));
    if (pins != 0) fail($sformatf("%0d pins not released", pins));
    if (expected_job_count != 0) fail($sformatf("%0d jobs missing", expected_job_count));
    if (seen_cpls != expected_cpls) fail($sformatf("%0d completions, expected %0d", seen_cpls, expected_cpls));

    if (errors == 0) $display("PASS resp seed %0d", seed);
    else $display("FAIL resp seed %0d: %0d errors", seed, errors);
    $finish;
  end

  initial begin
    #(CLOCK_NS * 300000);
    $error("timeout: %0d of %0d released, step %0d, writer busy %0b beat %0d of %0d, rows valid %0b credit %0d",
           released, sent_requests, u_dut.step_reg, u_dut.u_write.busy_reg, u_dut.u_write.beat_reg,
           u_dut.u_write.beats_reg, u_dut.u_write.row_valid, u_dut.u_write.credit_reg);
    $finish;
  end

endmodule
