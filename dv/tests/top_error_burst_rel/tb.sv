// ----------------------------------------------------------------------------
// tb.sv
// Reliability errors beside refetches and healthy traffic
// ----------------------------------------------------------------------------
// Thirty-two QPs of class 0, whose peer the test plays, each keep a READ
// unanswered, so they are never released and keep class 0 short of WQE
// slots. Twenty-four further played QPs of class 0 sent their WQEs first and
// give their slots back. The test then answers the READs with a remote
// access NAK and the others with an ACK that covers all they sent, so the
// errors of the 32 QPs meet the refetches of the 24, while 24 QPs of class 1
// keep sending small SENDs and WRITEs to engine B. Every QP must complete
// all its WQEs as the model predicts, and a stop is reported as a stall.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;
  import dn_board_pkg::*;

  // ==========================================================================
  // Load
  // ==========================================================================
  localparam string           NAME            = "top_error_burst_rel";
  localparam int unsigned     PEER_OFFSET     = 8000;
  localparam int unsigned     CQ              = 1;
  localparam int unsigned     CQ_LOG          = 12;
  localparam int unsigned     TICK_CYCLES     = 64;

  // failing QPs: a READ to an rkey the peer refuses, then SENDs and WRITEs
  localparam int unsigned     FAILED_QPS      = 32;
  localparam int unsigned     FIRST_FAILED    = 9700;
  localparam int unsigned     FAILED_WQES     = 14;
  localparam int unsigned     FAILED_RECVS    = 8;
  localparam int unsigned     READ_MAX        = 1024;

  // waiting QPs: small SENDs and WRITEs, answered late by one ACK
  localparam int unsigned     WAITING_QPS     = 24;
  localparam int unsigned     FIRST_WAITING   = 9740;
  localparam int unsigned     WAITING_WQES    = 8;

  // healthy QPs of class 1 to engine B
  localparam int unsigned     HEALTHY_QPS     = 24;
  localparam int unsigned     FIRST_HEALTHY   = 9770;
  localparam int unsigned     HEALTHY_DEPTH   = 3;
  localparam int unsigned     HEALTHY_MAX     = 512;
  localparam longint unsigned HEALTHY_BYTES   = 16384;

  localparam int unsigned     PLAYED_BYTES    = 256;
  localparam longint unsigned REGION_BYTES    = 65536;
  localparam int unsigned     RECV_OFFSET     = 32768;
  localparam int unsigned     RECV_BYTES      = 512;

  // The played QPs' timers never expire within the test.
  localparam bit [4:0]        PLAYED_TIMEOUT  = 5'd13;

  // Class 0 holds at most 384 WQE slots (specification, section 7.1), so
  // once the failing QPs have sent this many WQEs, the waiting QPs hold
  // slots for at most four of them.
  localparam int unsigned     CLASS_SLOTS     = 384;
  localparam int unsigned     FAILED_SENT     = CLASS_SLOTS - 4 * WAITING_WQES;

  // Answer timing, drawn per run: the NAKs spread over a window, the ACKs
  // start at an offset from the first NAK and spread over their own window.
  localparam int unsigned     NAK_SPREAD_MIN  = 50;
  localparam int unsigned     NAK_SPREAD_MAX  = 1200;
  localparam int unsigned     ACK_OFFSET_MAX  = 2000;
  localparam int unsigned     ACK_SPREAD_MIN  = 20;
  localparam int unsigned     ACK_SPREAD_MAX  = 800;
  localparam int unsigned     WRITE_READY_MIN = 20;
  localparam int unsigned     WRITE_READY_MAX = 70;
  localparam int unsigned     WRITE_LATENCY   = 200;

  localparam int unsigned     SEND_CYCLES     = 20_000;
  localparam int unsigned     RELEASE_CYCLES  = 60_000;
  localparam int unsigned     HEALTHY_AFTER   = 20_000;
  localparam int unsigned     STALL_CYCLES    = 30_000;
  localparam int unsigned     QUIET_CYCLES    = 200_000;

  localparam bit [7:0]        NAK_REMOTE_ACCESS = 8'h62;
  localparam bit [7:0]        REMOTE_ACCESS     = 8'd8;
  localparam bit [7:0]        EVENT_QP_ERROR    = 8'd2;

  dn_harness h ();

  dn_model_region  regions[int unsigned];
  dn_model_region  targets[int unsigned];
  bit              healthy_run  = 1'b0;
  bit              watch_run    = 1'b0;
  longint unsigned burst_start  = 0;
  longint unsigned last_answer  = 0;

  function automatic int unsigned peer_of(int unsigned qpn);
    return qpn - PEER_OFFSET;
  endfunction

  // ==========================================================================
  // Setup
  // ==========================================================================
  // A QP of A whose peer the test plays. B's model holds the peer in ERROR,
  // so it executes nothing A sends, and the link drops those frames before
  // B's port.
  task automatic create_played(int unsigned qpn, bit [23:0] sq_psn, bit [23:0] epsn);
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    cfg_a          = h.pair_config(PMTU_1024, 1'b0, sq_psn, epsn, CQ);
    cfg_b          = h.pair_config(PMTU_1024, 1'b0, epsn, sq_psn, CQ);
    cfg_a.class_id = 3'd0;
    cfg_a.timeout  = PLAYED_TIMEOUT;
    cfg_a.dqpn     = peer_of(qpn);
    cfg_b.dqpn     = qpn;
    cfg_a.dmac     = h.b.model.cfg.mac;
    cfg_b.dmac     = h.a.model.cfg.mac;
    cfg_a.dip      = {h.b.model.cfg.ipv4, 96'h0};
    cfg_b.dip      = {h.a.model.cfg.ipv4, 96'h0};
    void'(h.b.model.add_qp(peer_of(qpn), cfg_b));
    h.b.model.set_state(peer_of(qpn), QPS_ERROR);
    h.link.a_to_b.drop_all(peer_of(qpn));
    h.a.create_qp(qpn, cfg_a);
    regions[qpn] = h.a.create_region(REGION_BYTES);
    h.a.write_virtual(regions[qpn].key(), regions[qpn].base_va,
                      h.a.random_bytes(PLAYED_BYTES * 2));
  endtask

  task automatic create_healthy(int unsigned qpn);
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    cfg_a          = h.pair_config(PMTU_1024, 1'b0, 24'(qpn * 731), 24'(qpn * 37), CQ);
    cfg_b          = h.pair_config(PMTU_1024, 1'b0, 24'(qpn * 37), 24'(qpn * 731), CQ);
    cfg_a.class_id = 3'd1;
    h.connect(qpn, peer_of(qpn), cfg_a, cfg_b);
    regions[qpn] = h.a.create_region(HEALTHY_BYTES);
    targets[qpn] = h.b.create_region(2 * HEALTHY_BYTES);
    h.fill_region(0, regions[qpn]);
  endtask

  function automatic dn_send_wqe_t small_wqe(int unsigned qpn, bit signaled);
    dn_send_wqe_t wqe;
    wqe         = '{default: 0};
    wqe.op      = h.random.percent(50) ? WOP_SEND : WOP_WRITE;
    wqe.flags   = {7'h0, signaled};
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(regions[qpn], h.random.below(PLAYED_BYTES),
                           h.random.range(1, PLAYED_BYTES));
    wqe.raddr   = 64'h6000_0000_0000 + 64'(qpn) * REGION_BYTES;
    wqe.rkey    = 32'h00c0_0000 | 32'(qpn);
    return wqe;
  endfunction

  // A READ to a key the peer does not know, then SENDs and WRITEs
  task automatic post_failing(int unsigned qpn);
    dn_send_wqe_t wqe;
    dn_recv_wqe_t rwqe;
    wqe         = '{default: 0};
    wqe.op      = WOP_READ;
    wqe.flags   = 8'h01;
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(regions[qpn], 4096, h.random.range(1, READ_MAX));
    wqe.raddr   = 64'h5000_0000_0000 + 64'(qpn) * REGION_BYTES;
    wqe.rkey    = 32'h00ba_d000 | 32'(qpn);
    h.a.post_send(qpn, wqe);
    for (int unsigned w = 1; w < FAILED_WQES; w++) begin
      h.a.post_send(qpn, small_wqe(qpn, h.random.percent(70)));
    end
    for (int unsigned r = 0; r < FAILED_RECVS; r++) begin
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(regions[qpn], RECV_OFFSET + RECV_BYTES * r, RECV_BYTES);
      h.a.post_recv(qpn, rwqe);
    end
    h.a.ring_rq(qpn);
  endtask

  task automatic post_waiting(int unsigned qpn);
    for (int unsigned w = 0; w < WAITING_WQES; w++) begin
      h.a.post_send(qpn, small_wqe(qpn, w == WAITING_WQES - 1 || h.random.percent(50)));
    end
  endtask

  // ==========================================================================
  // Healthy load
  // ==========================================================================
  // Each healthy QP keeps a few small SENDs and WRITEs outstanding until the
  // load is stopped.
  function automatic int unsigned outstanding(int unsigned qpn);
    dn_model_qp qp;
    qp = h.a.model.qps[qpn];
    return qp.pending.size() + h.unsent_wqes(qpn);
  endfunction

  task automatic post_healthy(int unsigned qpn);
    dn_send_wqe_t    wqe;
    dn_recv_wqe_t    rwqe;
    longint unsigned length;
    length      = h.random.range(1, HEALTHY_MAX);
    wqe         = '{default: 0};
    wqe.op      = h.random.percent(50) ? WOP_SEND : WOP_WRITE;
    wqe.flags   = {7'h0, h.random.percent(80)};
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(regions[qpn], h.random.below(int'(HEALTHY_BYTES - length)), length);
    if (wqe.op == WOP_SEND) begin
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(targets[qpn], HEALTHY_BYTES + h.random.below(int'(HEALTHY_BYTES / 2)),
                           HEALTHY_MAX);
      h.b.post_recv(peer_of(qpn), rwqe);
      h.b.ring_rq(peer_of(qpn));
    end else begin
      wqe.raddr = targets[qpn].base_va + h.random.below(int'(HEALTHY_BYTES - length));
      wqe.rkey  = targets[qpn].key();
    end
    h.a.post_send(qpn, wqe);
  endtask

  task automatic run_healthy();
    int unsigned qpn;
    bit          added;
    while (healthy_run) begin
      for (int unsigned q = 0; q < HEALTHY_QPS; q++) begin
        qpn   = FIRST_HEALTHY + q;
        added = 1'b0;
        while (outstanding(qpn) < HEALTHY_DEPTH && h.a.sq_free(qpn) > 0) begin
          post_healthy(qpn);
          added = 1'b1;
        end
        if (added) begin
          h.a.ring_sq(qpn);
        end
      end
      repeat (32) @(posedge h.clk);
    end
  endtask

  // ==========================================================================
  // Stall watch
  // ==========================================================================
  // CQEs are taken and checked throughout. A wait of STALL_CYCLES without a
  // CQE of either engine while the models still expect work ends the run.
  task automatic report_owed();
    dn_model_qp  qp;
    int unsigned failed_owe;
    int unsigned waiting_owe;
    int unsigned healthy_owe;
    failed_owe  = 0;
    waiting_owe = 0;
    healthy_owe = 0;
    for (int unsigned q = 0; q < FAILED_QPS; q++) begin
      qp = h.a.model.qps[FIRST_FAILED + q];
      failed_owe += (qp.expected_send_cqes.size() + qp.expected_recv_cqes.size() != 0);
    end
    for (int unsigned q = 0; q < WAITING_QPS; q++) begin
      qp = h.a.model.qps[FIRST_WAITING + q];
      waiting_owe += (qp.pending.size() + qp.expected_send_cqes.size() != 0);
    end
    for (int unsigned q = 0; q < HEALTHY_QPS; q++) begin
      qp = h.a.model.qps[FIRST_HEALTHY + q];
      healthy_owe += (qp.pending.size() + qp.expected_send_cqes.size() != 0);
    end
    $display("%s: CQEs still owed by %0d of %0d failing, %0d of %0d waiting and %0d of %0d healthy QPs",
             NAME, failed_owe, FAILED_QPS, waiting_owe, WAITING_QPS, healthy_owe, HEALTHY_QPS);
  endtask

  task automatic watch();
    longint unsigned seen;
    longint unsigned last;
    seen = 0;
    last = h.cycle;
    while (watch_run) begin
      repeat (64) @(posedge h.clk);
      h.drain_cqs();
      if (h.board.cqes_checked[0] + h.board.cqes_checked[1] != seen) begin
        seen = h.board.cqes_checked[0] + h.board.cqes_checked[1];
        last = h.cycle;
      end else if (h.board.idle()) begin
        last = h.cycle;
      end else if (h.cycle - last >= STALL_CYCLES) begin
        h.fail($sformatf("stalled: no CQE for %0d cycles from cycle %0d, %0d cycles after the first answer, while %s",
                         h.cycle - last, last, last - burst_start, h.board.busy_reason()));
        report_owed();
        healthy_run = 1'b0;
        h.finish();
      end
    end
  endtask

  // ==========================================================================
  // Played answers
  // ==========================================================================
  function automatic void send_nak(int unsigned qpn);
    dn_roce_packet nak;
    nak = h.b.model.make_ack(h.b.model.qps[peer_of(qpn)], h.a.model.qps[qpn].cfg.sq_psn,
                             24'd0);
    nak.aeth_syndrome = NAK_REMOTE_ACCESS;
    h.link.b_to_a.source.send(nak.pack());
    h.hand_frames[0]++;
    h.a.model.fail_next_send(qpn, REMOTE_ACCESS);
  endfunction

  // One ACK for every PSN the QP has sent
  function automatic void send_ack(int unsigned qpn);
    dn_roce_packet ack;
    ack = h.b.model.make_ack(h.b.model.qps[peer_of(qpn)], h.a.model.qps[qpn].next_psn - 24'd1,
                             24'(WAITING_WQES));
    h.link.b_to_a.source.send(ack.pack());
    h.hand_frames[0]++;
    h.a.model.receive(ack);
  endfunction

  task automatic play_answers();
    int unsigned     nak_spread;
    int unsigned     ack_offset;
    int unsigned     ack_spread;
    longint unsigned due[int unsigned];
    int unsigned     now[$];
    nak_spread = h.random.range(NAK_SPREAD_MIN, NAK_SPREAD_MAX);
    ack_offset = h.random.below(ACK_OFFSET_MAX + 1);
    ack_spread = h.random.range(ACK_SPREAD_MIN, ACK_SPREAD_MAX);
    burst_start = h.cycle;
    $display("%s: NAKs over %0d cycles from cycle %0d, ACKs over %0d cycles from %0d cycles later",
             NAME, nak_spread, burst_start, ack_spread, ack_offset);
    for (int unsigned q = 0; q < FAILED_QPS; q++) begin
      due[FIRST_FAILED + q] = burst_start + h.random.below(nak_spread);
    end
    for (int unsigned q = 0; q < WAITING_QPS; q++) begin
      due[FIRST_WAITING + q] = burst_start + ack_offset + h.random.below(ack_spread);
    end
    while (due.size() > 0) begin
      now = {};
      foreach (due[qpn]) begin
        if (due[qpn] <= h.cycle) begin
          now.push_back(qpn);
        end
      end
      foreach (now[i]) begin
        if (now[i] < FIRST_WAITING) begin
          send_nak(now[i]);
        end else begin
          send_ack(now[i]);
        end
        due.delete(now[i]);
      end
      @(posedge h.clk);
    end
    last_answer = h.cycle;
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  // Every waiting QP that gave its slots back fetched its WQEs again.
  function automatic void report_refetches();
    int unsigned refetched;
    refetched = 0;
    for (int unsigned q = 0; q < WAITING_QPS; q++) begin
      refetched += (h.refetched_slots(FIRST_WAITING + q) > 0);
    end
    $display("%s: %0d of %0d waiting QPs fetched their WQEs again", NAME, refetched,
             WAITING_QPS);
  endfunction

  // One QP error event for each failing QP, with the NAK's status
  task automatic check_events();
    bit [127:0]  entry;
    bit [7:0]    syndrome[int unsigned];
    int unsigned qpn;
    string       missing;
    int unsigned count;
    while (h.a.take_event(entry)) begin
      qpn = int'(entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR) begin
        h.fail($sformatf("A wrote event type %0d for %0d, expected QP error events only",
                         entry[7:0], qpn));
      end else if (syndrome.exists(qpn)) begin
        h.fail($sformatf("A wrote two QP error events for QP %0d", qpn));
      end else begin
        syndrome[qpn] = entry[15:8];
      end
    end
    while (h.b.take_event(entry)) begin
      h.fail($sformatf("B wrote event type %0d for %0d", entry[7:0], entry[55:32]));
    end
    missing = "";
    count   = 0;
    for (int unsigned q = 0; q < FAILED_QPS; q++) begin
      qpn = FIRST_FAILED + q;
      if (!syndrome.exists(qpn)) begin
        missing = $sformatf("%s %0d", missing, qpn);
        count++;
      end else if (syndrome[qpn] != REMOTE_ACCESS) begin
        h.fail($sformatf("A's QP error event for QP %0d carries syndrome %0d, expected %0d",
                         qpn, syndrome[qpn], REMOTE_ACCESS));
      end
      syndrome.delete(qpn);
    end
    if (count != 0) begin
      h.fail($sformatf("A wrote no QP error event for %0d QPs:%s", count, missing));
    end
    foreach (syndrome[extra]) begin
      h.fail($sformatf("A wrote a QP error event for QP %0d, which did not fail", extra));
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  // Waits until the played QPs have sent the given number of WQEs.
  task automatic wait_sent(int unsigned first, int unsigned count, int unsigned wanted,
                           int unsigned limit, string what);
    longint unsigned start;
    int unsigned     sent;
    start = h.cycle;
    do begin
      repeat (16) @(posedge h.clk);
      sent = 0;
      for (int unsigned q = 0; q < count; q++) begin
        sent += h.a.model.qps[first + q].sq_built;
      end
    end while (sent < wanted && h.cycle - start < limit);
    $display("%s: %s sent %0d WQEs by cycle %0d", NAME, what, sent, h.cycle);
    if (sent < wanted) begin
      h.fail($sformatf("%s sent %0d of %0d WQEs in %0d cycles", what, sent, wanted, limit));
    end
  endtask

  initial begin
    int unsigned write_ready;

    h.test_name      = NAME;
    h.watchdog_limit = 600_000;
    h.seed_from_simulator();
    h.open_captures(NAME);
    h.a.model.cfg.timer_tick = TICK_CYCLES;
    h.b.model.cfg.timer_tick = TICK_CYCLES;
    write_ready = h.random.range(WRITE_READY_MIN, WRITE_READY_MAX);
    $display("%s: A's host takes write addresses and data in %0d%% of cycles", NAME,
             write_ready);
    h.a.mem.set_latency(20, WRITE_LATENCY);
    h.a.mem.set_backpressure(write_ready, write_ready, 100, 100, 100);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(CQ, CQ_LOG);
    h.b.create_cq(CQ, CQ_LOG);

    for (int unsigned q = 0; q < FAILED_QPS; q++) begin
      create_played(FIRST_FAILED + q, 24'(q * 1000 + 17), 24'(q * 300 + 5));
    end
    for (int unsigned q = 0; q < WAITING_QPS; q++) begin
      create_played(FIRST_WAITING + q, 24'(q * 2000 + 900), 24'(q * 700 + 40));
    end
    for (int unsigned q = 0; q < HEALTHY_QPS; q++) begin
      create_healthy(FIRST_HEALTHY + q);
    end
    h.meter_log = 1'b1;

    fork
      begin
        watch_run = 1'b1;
        watch();
      end
      begin
        healthy_run = 1'b1;
        run_healthy();
      end
      begin
        // the waiting QPs send first, then the failing QPs fill class 0
        for (int unsigned q = 0; q < WAITING_QPS; q++) begin
          post_waiting(FIRST_WAITING + q);
          h.a.ring_sq(FIRST_WAITING + q);
        end
        wait_sent(FIRST_WAITING, WAITING_QPS, WAITING_QPS * WAITING_WQES, SEND_CYCLES,
                  "the waiting QPs");
        for (int unsigned q = 0; q < FAILED_QPS; q++) begin
          post_failing(FIRST_FAILED + q);
          h.a.ring_sq(FIRST_FAILED + q);
        end
        wait_sent(FIRST_FAILED, FAILED_QPS, FAILED_SENT, RELEASE_CYCLES, "the failing QPs");

        play_answers();
        repeat (HEALTHY_AFTER) @(posedge h.clk);
        healthy_run = 1'b0;

        // every QP completes
        while (!h.board.idle() && h.cycle - last_answer < QUIET_CYCLES) begin
          repeat (64) @(posedge h.clk);
        end
        watch_run = 1'b0;
      end
    join

    repeat (2000) @(posedge h.clk);
    h.drain_cqs();
    if (!h.board.idle()) begin
      report_owed();
    end
    report_refetches();
    check_events();
    h.finish();
  end

endmodule
