// ----------------------------------------------------------------------------
// tb.sv
// Healthy QPs beside dead-peer QPs of their own class
// ----------------------------------------------------------------------------
// Sixteen healthy QPs of class 0 stream WRITEs, first alone and then beside
// 512 QPs of class 0 whose peer never answers, each with one WQE sent and
// unacknowledged. The healthy QPs must keep the throughput they reach alone,
// and every dead QP must still time out, resend and complete with status 10
// (transport retry exceeded) as section 8.3 of the specification gives.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     HEALTHY_QPS    = 16;
  localparam int unsigned     HEALTHY_A      = 150;
  localparam int unsigned     HEALTHY_B      = 750;
  localparam int unsigned     HEALTHY_WQES   = 4;
  localparam longint unsigned HEALTHY_BYTES  = 65536;
  localparam int unsigned     DEAD_QPS       = 512;
  localparam int unsigned     DEAD_A         = 3000;
  localparam int unsigned     DEAD_B         = 5000;
  localparam int unsigned     DEAD_CQ        = 2;
  localparam longint unsigned DEAD_BYTES     = 256;
  localparam int unsigned     HOST_LATENCY   = 200;
  localparam int unsigned     LINE_MILLIBYTES = 78125;
  localparam int unsigned     TICK_CYCLES    = 128;
  localparam bit [4:0]        TIMEOUT        = 5'd8;
  localparam bit [2:0]        RETRY_CNT      = 3'd2;
  localparam int unsigned     WARM_CYCLES    = 4000;
  localparam int unsigned     WINDOW_CYCLES  = 16000;
  localparam real             KEEP           = 0.95;
  localparam bit [7:0]        RETRY_EXCEEDED = 8'd10;
  localparam bit [7:0]        EVENT_QP_ERROR = 8'd2;
  localparam bit [19:0]       REG_EQ_CI      = 20'h0003c;

  // One timeout in cycles. The spacing is seen on the transmit port, but a
  // packet counts as sent when it is issued, a payload read and any frames
  // queued ahead of it before its first beat. Once the dead QPs' slots free,
  // the healthy QPs stream beside them, so an eighth of a timeout is allowed.
  localparam longint unsigned TIMEOUT_CYCLES = longint'(TICK_CYCLES) << TIMEOUT;
  localparam longint unsigned EARLIEST_GAP   = TIMEOUT_CYCLES - TIMEOUT_CYCLES / 8;
  localparam longint unsigned LATEST_GAP     = 2 * TIMEOUT_CYCLES;

  dn_harness h ();

  dn_model_region  source[HEALTHY_QPS];
  dn_model_region  target[HEALTHY_QPS];
  longint unsigned dead_error_cycle[int unsigned];
  int unsigned     dead_events[int unsigned];

  // ==========================================================================
  // Healthy load
  // ==========================================================================
  function automatic void post_healthy();
    dn_send_wqe_t wqe;
    for (int unsigned w = 0; w < HEALTHY_WQES; w++) begin
      for (int unsigned q = 0; q < HEALTHY_QPS; q++) begin
        wqe         = '{default: 0};
        wqe.op      = WOP_WRITE;
        wqe.flags   = (w == HEALTHY_WQES - 1) ? 8'h01 : 8'h00;
        wqe.num_sge = 1;
        wqe.sge0    = h.sge_of(source[q], 0, HEALTHY_BYTES);
        wqe.raddr   = target[q].base_va;
        wqe.rkey    = target[q].key();
        h.a.post_send(HEALTHY_A + q, wqe);
      end
    end
  endfunction

  // Frame bytes a cycle that A sends to the healthy QPs in the window. Each
  // QP has 256 KB posted, more than twice its share of a window at line
  // rate, so none runs dry inside it.
  task automatic measure_healthy(string phase, output real rate);
    longint unsigned bytes;
    for (int unsigned q = 0; q < HEALTHY_QPS; q++) begin
      h.a.ring_sq(HEALTHY_A + q);
    end
    repeat (WARM_CYCLES) @(posedge h.clk);
    h.meter_begin();
    for (int unsigned c = 0; c < WINDOW_CYCLES; c += 64) begin
      repeat (64) @(posedge h.clk);
      service_dead();
    end
    bytes = 0;
    for (int unsigned q = 0; q < HEALTHY_QPS; q++) begin
      if (h.a_bytes_by_dqpn.exists(HEALTHY_B + q)) begin
        bytes += h.a_bytes_by_dqpn[HEALTHY_B + q];
      end
    end
    rate = real'(bytes) / real'(h.meter_cycles());
    $display("top_dead_peer_class: healthy QPs %s, %0d frame bytes in %0d cycles (%0.2f a cycle)",
             phase, bytes, h.meter_cycles(), rate);
  endtask

  // ==========================================================================
  // Dead QPs
  // ==========================================================================
  // The engine's retry exhaustion is what the model does not time, so each
  // CQE of the dead QPs' CQ fails that QP's WQE in the model before the
  // scoreboard compares it. Its status, the resends and their spacing are
  // checked against the specification in check_dead.
  task automatic service_dead();
    dn_bytes_t  data;
    dn_cqe_t    cqe;
    bit [511:0] reserved;
    bit [127:0] entry;
    bit         taken;
    while (h.a.take_cqe(DEAD_CQ, data)) begin
      cqe = unpack_cqe(data, reserved);
      if (cqe.qpn < DEAD_A || cqe.qpn >= DEAD_A + DEAD_QPS) begin
        h.fail($sformatf("CQE for QP %0d on the dead QPs' CQ", cqe.qpn));
      end else if (dead_error_cycle.exists(int'(cqe.qpn))) begin
        h.fail($sformatf("dead QP %0d completed twice", cqe.qpn));
      end else begin
        dead_error_cycle[int'(cqe.qpn)] = h.cycle;
        h.a.model.fail_next_send(int'(cqe.qpn), RETRY_EXCEEDED);
      end
      h.board.check_cqe(0, DEAD_CQ, data);
    end
    taken = 1'b0;
    while (h.a.take_event(entry)) begin
      taken = 1'b1;
      if (entry[7:0] != EVENT_QP_ERROR || entry[15:8] != RETRY_EXCEEDED ||
          entry[55:32] < DEAD_A || entry[55:32] >= DEAD_A + DEAD_QPS) begin
        h.fail($sformatf("A event type %0d syndrome %0d QP %0d, expected type %0d syndrome %0d for a dead QP",
                         entry[7:0], entry[15:8], entry[55:32], EVENT_QP_ERROR,
                         RETRY_EXCEEDED));
      end else begin
        dead_events[int'(entry[55:32])]++;
      end
    end
    if (taken) begin
      h.a.reg_write(REG_EQ_CI, 32'(h.a.eq_consumer));
    end
    h.a.return_cqes(DEAD_CQ);
  endtask

  // Every dead QP sent its WQE once and resent it RETRY_CNT times, one
  // timeout apart, then failed it one timeout after the last resend. Faults
  // are counted by kind, with the first few shown, so that one kind does not
  // use up the simulator's error limit.
  function automatic void note(ref int unsigned count, input string kind, input string message);
    if (count < 4) begin
      $display("top_dead_peer_class: %s: %s", kind, message);
    end
    count++;
  endfunction

  function automatic void check_dead();
    longint unsigned starts[int unsigned][$];
    longint unsigned gap;
    int unsigned     qpn;
    int unsigned     unfinished;
    int unsigned     wrong_sends;
    int unsigned     wrong_gaps;
    int unsigned     wrong_events;
    foreach (h.a_frame_starts[i]) begin
      if (h.a_frame_starts[i].dqpn >= DEAD_B && h.a_frame_starts[i].dqpn < DEAD_B + DEAD_QPS) begin
        starts[int'(h.a_frame_starts[i].dqpn) - DEAD_B + DEAD_A].push_back(
            h.a_frame_starts[i].cycle);
      end
    end
    unfinished   = 0;
    wrong_sends  = 0;
    wrong_gaps   = 0;
    wrong_events = 0;
    for (int unsigned q = 0; q < DEAD_QPS; q++) begin
      qpn = DEAD_A + q;
      if (!dead_events.exists(qpn) || dead_events[qpn] != 1) begin
        note(wrong_events, "events", $sformatf("QP %0d has %0d QP error events, expected one", qpn,
                                               dead_events.exists(qpn) ? dead_events[qpn] : 0));
      end
      if (!dead_error_cycle.exists(qpn)) begin
        note(unfinished, "unfinished", $sformatf("QP %0d never completed its WQE", qpn));
        continue;
      end
      if (!starts.exists(qpn) || starts[qpn].size() != RETRY_CNT + 1) begin
        note(wrong_sends, "sends", $sformatf("QP %0d sent its WQE %0d times, expected %0d", qpn,
                                             starts.exists(qpn) ? starts[qpn].size() : 0,
                                             RETRY_CNT + 1));
        continue;
      end
      starts[qpn].push_back(dead_error_cycle[qpn]);
      for (int unsigned n = 1; n < starts[qpn].size(); n++) begin
        gap = starts[qpn][n] - starts[qpn][n-1];
        if (gap < EARLIEST_GAP || gap > LATEST_GAP) begin
          note(wrong_gaps, "spacing", $sformatf("QP %0d: %0d cycles before its %s, expected %0d to %0d",
                                                qpn, gap,
                                                (n == starts[qpn].size() - 1) ? "error CQE" : "resend",
                                                EARLIEST_GAP, LATEST_GAP));
          break;
        end
      end
    end
    $display("top_dead_peer_class: of %0d dead QPs, %0d unfinished, %0d with a wrong number of sends, %0d with a wrong spacing, %0d with wrong events",
             DEAD_QPS, unfinished, wrong_sends, wrong_gaps, wrong_events);
    if (unfinished + wrong_sends + wrong_gaps + wrong_events != 0) begin
      h.fail("the dead QPs did not all time out, resend and fail as specified");
    end
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  dead_source;
    dn_model_region  dead_target;
    dn_send_wqe_t    wqe;
    real             alone;
    real             beside;
    longint unsigned start;

    h.test_name      = "top_dead_peer_class";
    h.watchdog_limit = 4_000_000;
    h.seed_from_simulator();
    h.open_captures("top_dead_peer_class");
    h.a.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 20);
    h.b.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 20);
    h.link.a_to_b.sink.set_backpressure_rate(LINE_MILLIBYTES);
    h.a.model.cfg.timer_tick = TICK_CYCLES;
    h.b.model.cfg.timer_tick = TICK_CYCLES;
    h.set_lossy();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.a.create_cq(DEAD_CQ, 10);
    h.b.create_cq(1, 12);

    for (int unsigned q = 0; q < HEALTHY_QPS; q++) begin
      cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'(q * 5000), 24'(q * 3), 1);
      cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'(q * 3), 24'(q * 5000), 1);
      cfg_a.class_id = 3'd0;
      h.connect(HEALTHY_A + q, HEALTHY_B + q, cfg_a, cfg_b);
      source[q] = h.a.create_region(HEALTHY_BYTES);
      target[q] = h.b.create_region(HEALTHY_BYTES);
      h.fill_region(0, source[q]);
    end
    for (int unsigned q = 0; q < DEAD_QPS; q++) begin
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(q * 50), 24'(q * 70), DEAD_CQ);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(q * 70), 24'(q * 50), 1);
      cfg_a.class_id  = 3'd0;
      cfg_a.timeout   = TIMEOUT;
      cfg_a.retry_cnt = RETRY_CNT;
      h.connect(DEAD_A + q, DEAD_B + q, cfg_a, cfg_b);
    end
    h.commit_on_answers();

    // healthy QPs alone
    post_healthy();
    measure_healthy("alone", alone);
    h.wait_quiet(600_000);

    // the dead peer: every frame to it is lost and never acknowledged
    dead_source = h.a.create_region(DEAD_BYTES);
    dead_target = h.b.create_region(DEAD_BYTES);
    h.fill_region(0, dead_source);
    for (int unsigned q = 0; q < DEAD_QPS; q++) begin
      h.link.a_to_b.drop_all(DEAD_B + q);
      wqe         = '{default: 0};
      wqe.op      = WOP_WRITE;
      wqe.flags   = 8'h01;
      wqe.num_sge = 1;
      wqe.sge0    = h.sge_of(dead_source, 0, DEAD_BYTES);
      wqe.raddr   = dead_target.base_va;
      wqe.rkey    = dead_target.key();
      h.a.post_send(DEAD_A + q, wqe);
    end
    h.a_frame_starts = {};
    h.meter_log      = 1'b1;
    for (int unsigned q = 0; q < DEAD_QPS; q++) begin
      h.a.ring_sq(DEAD_A + q);
    end

    // healthy QPs beside them, once the dead QPs have sent what they can
    repeat (WARM_CYCLES) @(posedge h.clk);
    post_healthy();
    measure_healthy("beside 512 dead-peer QPs", beside);
    $display("top_dead_peer_class: healthy throughput beside the dead QPs is %0.3f of alone, at least %0.2f required",
             (alone > 0.0) ? beside / alone : 0.0, KEEP);
    if (alone <= 0.0) begin
      h.fail("the healthy QPs sent nothing alone");
    end else if (beside < KEEP * alone) begin
      h.fail($sformatf("healthy QPs fell from %0.2f to %0.2f frame bytes a cycle beside the dead QPs",
                       alone, beside));
    end

    // every dead QP runs out of retries
    start = h.cycle;
    while (dead_error_cycle.size() < DEAD_QPS &&
           h.cycle - start < 2 * (RETRY_CNT + 2) * TIMEOUT_CYCLES) begin
      repeat (64) @(posedge h.clk);
      service_dead();
    end
    repeat (2000) @(posedge h.clk);
    service_dead();
    h.meter_log = 1'b0;
    check_dead();

    h.wait_quiet(600_000);
    h.finish();
  end

endmodule
