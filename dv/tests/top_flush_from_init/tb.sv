// ----------------------------------------------------------------------------
// tb.sv
// Doorbells rung in INIT, then ERROR or RTS
// ----------------------------------------------------------------------------
// Send doorbells rung for a QP in INIT are kept. Four QPs of A ring theirs in
// INIT and are then moved to ERROR, so every rung WQE, and every WQE posted
// afterwards, must complete once with status 4 in post order, with one QP
// error event each. Two more QPs ring in INIT and are moved to RTR and RTS,
// where their WQEs must be sent. Neighbours in RTS send throughout and must
// keep sending after the errors.
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     NEIGHBOURS    = 3;
  localparam int unsigned     NEIGHBOUR_A   = 200;
  localparam int unsigned     NEIGHBOUR_B   = 800;
  localparam int unsigned     NEIGHBOUR_WQES = 30;

  // moved from INIT to ERROR
  localparam int unsigned     FLUSHED       = 4;
  localparam int unsigned     FLUSHED_A     = 5533;
  localparam int unsigned     FLUSHED_B     = 900;
  localparam int unsigned     RUNG_WQES     = 6;
  localparam int unsigned     LATE_WQES     = 3;
  localparam int unsigned     RECV_WQES     = 4;

  // moved from INIT to RTR and RTS
  localparam int unsigned     STARTED       = 2;
  localparam int unsigned     STARTED_A     = 5633;
  localparam int unsigned     STARTED_B     = 950;

  localparam int unsigned     HOLD_CYCLES   = 20_000;
  localparam longint unsigned QUIET_CYCLES  = 300_000;
  localparam int unsigned     EVENT_QP      = 2;

  dn_harness h ();

  // A's QP stops in INIT, its peer on B goes to RTS
  task automatic make_pair(int unsigned qpn_a, int unsigned qpn_b, int unsigned k);
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    cfg_a      = h.pair_config(PMTU_1024, k[0], 24'(k * 4099 + 7), 24'(k * 811 + 3), 1);
    cfg_b      = h.pair_config(PMTU_1024, k[0], 24'(k * 811 + 3), 24'(k * 4099 + 7), 1);
    cfg_a.slot_budget = 8'(RUNG_WQES + LATE_WQES + 4);
    cfg_a.dqpn = qpn_b;
    cfg_b.dqpn = qpn_a;
    cfg_a.dmac = h.b.model.cfg.mac;
    cfg_b.dmac = h.a.model.cfg.mac;
    cfg_a.dip  = cfg_a.ipv6() ? h.b.model.cfg.ipv6 : {h.b.model.cfg.ipv4, 96'h0};
    cfg_b.dip  = cfg_b.ipv6() ? h.a.model.cfg.ipv6 : {h.a.model.cfg.ipv4, 96'h0};
    fork
      h.a.create_qp(qpn_a, cfg_a, QPS_INIT);
      h.b.create_qp(qpn_b, cfg_b, QPS_RTS);
    join
  endtask

  function automatic bit [7:0] pick_op(int unsigned w);
    case (w % 4)
      0: return WOP_WRITE;
      1: return WOP_SEND;
      2: return WOP_READ;
      default: return WOP_FETCH_ADD;
    endcase
  endfunction

  // Nothing of the listed QPs of A may reach the wire
  task automatic hold_and_check(int unsigned first, int unsigned count, string state_name);
    repeat (HOLD_CYCLES) @(posedge h.clk);
    for (int unsigned k = 0; k < count; k++) begin
      if (h.a.model.qps[first + k].request_frames != 0) begin
        h.fail($sformatf("A's QP %0d sent %0d request frames while in %s", first + k,
                         h.a.model.qps[first + k].request_frames, state_name));
      end
    end
  endtask

  task automatic neighbour_work();
    for (int unsigned n = 0; n < NEIGHBOURS; n++) begin
      for (int unsigned w = 0; w < NEIGHBOUR_WQES / 3; w++) begin
        h.post_random(0, NEIGHBOUR_A + n, NEIGHBOUR_B + n, 1'b1, 6000);
        h.post_random(1, NEIGHBOUR_B + n, NEIGHBOUR_A + n, 1'b1, 6000);
      end
      h.a.ring_sq(NEIGHBOUR_A + n);
      h.b.ring_sq(NEIGHBOUR_B + n);
    end
  endtask

  // Request frames of A's neighbours so far
  function automatic longint unsigned neighbour_built();
    longint unsigned frames;
    frames = 0;
    for (int unsigned n = 0; n < NEIGHBOURS; n++) begin
      frames += h.a.model.qps[NEIGHBOUR_A + n].request_frames;
    end
    return frames;
  endfunction

  // One QP error event on A for each flushed QP, and no other
  function automatic void check_events();
    bit [127:0]  entry;
    int unsigned seen[int unsigned];
    while (h.a.take_event(entry)) begin
      if (entry[7:0] == 8'(EVENT_QP)) begin
        seen[int'(entry[55:32])]++;
      end else begin
        h.fail($sformatf("A wrote event %032x, expected QP error events only", entry));
      end
    end
    for (int unsigned k = 0; k < FLUSHED; k++) begin
      if (!seen.exists(FLUSHED_A + k) || seen[FLUSHED_A + k] != 1) begin
        h.fail($sformatf("A wrote %0d QP error events for QP %0d, expected 1",
                         seen.exists(FLUSHED_A + k) ? seen[FLUSHED_A + k] : 0, FLUSHED_A + k));
      end
    end
    foreach (seen[q]) begin
      if (q < FLUSHED_A || q >= FLUSHED_A + FLUSHED) begin
        h.fail($sformatf("A wrote a QP error event for QP %0d", q));
      end
    end
  endfunction

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_qp      qp;
    dn_model_region  buffer;
    dn_recv_wqe_t    rwqe;
    longint unsigned built_before;
    longint unsigned built_after;
    longint unsigned expected_flushes;

    h.test_name      = "top_flush_from_init";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.open_captures("top_flush_from_init");
    h.a.mem.set_latency(150, 150, 50);
    h.b.mem.set_latency(150, 150, 50);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    for (int unsigned n = 0; n < NEIGHBOURS; n++) begin
      cfg_a = h.pair_config(PMTU_2048, n[0], 24'(n * 3001 + 1), 24'(n * 17 + 2), 1);
      cfg_b = h.pair_config(PMTU_2048, n[0], 24'(n * 17 + 2), 24'(n * 3001 + 1), 1);
      h.connect(NEIGHBOUR_A + n, NEIGHBOUR_B + n, cfg_a, cfg_b);
    end
    for (int unsigned k = 0; k < FLUSHED; k++) begin
      make_pair(FLUSHED_A + k, FLUSHED_B + k, k);
    end
    for (int unsigned k = 0; k < STARTED; k++) begin
      make_pair(STARTED_A + k, STARTED_B + k, FLUSHED + k);
    end

    // WQEs posted and rung in INIT, the flushed QPs with receive WQEs too;
    // the last QP rings each WQE on its own
    neighbour_work();
    buffer = h.a.create_region(4096);
    for (int unsigned k = 0; k < FLUSHED; k++) begin
      for (int unsigned w = 0; w < RUNG_WQES; w++) begin
        h.post_transfer(0, FLUSHED_A + k, FLUSHED_B + k, pick_op(w + k),
                        h.random.range(0, 3000), h.random.range(1, 3), 0, 1'b0,
                        h.random.percent(75));
        if (k == FLUSHED - 1) begin
          h.a.ring_sq(FLUSHED_A + k);
        end
      end
      h.a.ring_sq(FLUSHED_A + k);
      for (int unsigned w = 0; w < RECV_WQES; w++) begin
        rwqe      = '{default: 0};
        rwqe.sge0 = h.sge_of(buffer, 0, 4096);
        h.a.post_recv(FLUSHED_A + k, rwqe);
      end
      h.a.ring_rq(FLUSHED_A + k);
    end
    for (int unsigned k = 0; k < STARTED; k++) begin
      for (int unsigned w = 0; w < RUNG_WQES; w++) begin
        h.post_transfer(0, STARTED_A + k, STARTED_B + k, pick_op(w + k),
                        h.random.range(0, 3000), h.random.range(1, 3));
      end
      h.a.ring_sq(STARTED_A + k);
    end
    hold_and_check(FLUSHED_A, FLUSHED, "INIT");
    hold_and_check(STARTED_A, STARTED, "INIT");

    // INIT to ERROR, then WQEs posted after the error
    neighbour_work();
    built_before = neighbour_built();
    for (int unsigned k = 0; k < FLUSHED; k++) begin
      h.a.modify_qp(FLUSHED_A + k, QPS_ERROR, 1'b0, 0, 1'b0, 0);
    end
    for (int unsigned k = 0; k < FLUSHED; k++) begin
      for (int unsigned w = 0; w < LATE_WQES; w++) begin
        h.post_transfer(0, FLUSHED_A + k, FLUSHED_B + k, pick_op(w + 2 * k), 100 + w, 1);
      end
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(buffer, 0, 4096);
      h.a.post_recv(FLUSHED_A + k, rwqe);
      h.a.ring_sq(FLUSHED_A + k);
      h.a.ring_rq(FLUSHED_A + k);
    end

    // INIT to RTR, a hold, then RTS with no further doorbell
    for (int unsigned k = 0; k < STARTED; k++) begin
      qp = h.a.model.qps[STARTED_A + k];
      h.a.modify_qp(STARTED_A + k, QPS_RTR, 1'b0, 0, 1'b1, qp.cfg.epsn);
    end
    hold_and_check(STARTED_A, STARTED, "RTR");
    for (int unsigned k = 0; k < STARTED; k++) begin
      qp = h.a.model.qps[STARTED_A + k];
      h.a.modify_qp(STARTED_A + k, QPS_RTS, 1'b1, qp.cfg.sq_psn, 1'b0, 0);
    end
    neighbour_work();

    h.wait_quiet(QUIET_CYCLES);

    // flushes, sends after RTS, and the neighbours kept sending
    expected_flushes = RUNG_WQES + LATE_WQES;
    for (int unsigned k = 0; k < FLUSHED; k++) begin
      qp = h.a.model.qps[FLUSHED_A + k];
      $display("top_flush_from_init: A's QP %0d has %0d of %0d send and %0d of %0d receive flush CQEs still unseen",
               FLUSHED_A + k, qp.expected_send_cqes.size(), qp.send_completions,
               qp.expected_recv_cqes.size(), qp.recv_completions);
      if (qp.send_completions != expected_flushes || qp.recv_completions != RECV_WQES + 1) begin
        h.fail($sformatf("the model expected %0d send and %0d receive completions of QP %0d",
                         qp.send_completions, qp.recv_completions, FLUSHED_A + k));
      end
      if (qp.request_frames != 0) begin
        h.fail($sformatf("A's QP %0d sent %0d request frames", FLUSHED_A + k,
                         qp.request_frames));
      end
    end
    for (int unsigned k = 0; k < STARTED; k++) begin
      if (h.a.model.qps[STARTED_A + k].request_frames == 0) begin
        h.fail($sformatf("A's QP %0d sent nothing after RTS", STARTED_A + k));
      end
    end
    built_after = neighbour_built();
    $display("top_flush_from_init: A's neighbours sent %0d request frames before the errors and %0d after",
             built_before, built_after - built_before);
    if (built_after == built_before) begin
      h.fail("A's neighbours sent nothing after the errors");
    end
    check_events();
    h.check_counters();
    h.finish();
  end

endmodule
