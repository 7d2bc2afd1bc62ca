// ----------------------------------------------------------------------------
// tb.sv
// Sends held until each QP reaches RTS
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     PAIRS        = 4;
  localparam int unsigned     QPN_A_FIRST  = 5385;
  localparam int unsigned     QPN_B_FIRST  = 700;
  localparam int unsigned     QPN_STEP     = 37;
  localparam int unsigned     HOLD_CYCLES  = 20_000;
  localparam longint unsigned QUIET_CYCLES = 1_000_000;

  dn_harness h ();

  function automatic int unsigned qpn_a(int unsigned k);
    return QPN_A_FIRST + QPN_STEP * k;
  endfunction

  function automatic int unsigned qpn_b(int unsigned k);
    return QPN_B_FIRST + QPN_STEP * k;
  endfunction

  // A's QP stops in state, its peer on B goes to RTS
  task automatic make_pair(int unsigned k, bit [2:0] state);
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    cfg_a      = h.pair_config(PMTU_1024, k[0], 24'(k * 4099 + 7), 24'(k * 811 + 3), 1);
    cfg_b      = h.pair_config(PMTU_1024, k[0], 24'(k * 811 + 3), 24'(k * 4099 + 7), 1);
    cfg_a.dqpn = qpn_b(k);
    cfg_b.dqpn = qpn_a(k);
    cfg_a.dmac = h.b.model.cfg.mac;
    cfg_b.dmac = h.a.model.cfg.mac;
    cfg_a.dip  = cfg_a.ipv6() ? h.b.model.cfg.ipv6 : {h.b.model.cfg.ipv4, 96'h0};
    cfg_b.dip  = cfg_b.ipv6() ? h.a.model.cfg.ipv6 : {h.a.model.cfg.ipv4, 96'h0};
    fork
      h.a.create_qp(qpn_a(k), cfg_a, state);
      h.b.create_qp(qpn_b(k), cfg_b, QPS_RTS);
    join
  endtask

  task automatic post_and_ring(int unsigned k);
    h.post_transfer(0, qpn_a(k), qpn_b(k), WOP_WRITE, h.random.range(1, 3000),
                    h.random.range(1, 4));
    h.a.ring_sq(qpn_a(k));
  endtask

  // Nothing of A's QPs may reach the wire before RTS
  task automatic hold_and_check(string state_name);
    repeat (HOLD_CYCLES) @(posedge h.clk);
    for (int unsigned k = 0; k < PAIRS; k++) begin
      if (h.a.model.qps[qpn_a(k)].request_frames != 0) begin
        h.fail($sformatf("A's QP %0d sent %0d request frames while in %s", qpn_a(k),
                         h.a.model.qps[qpn_a(k)].request_frames, state_name));
      end
    end
  endtask

  initial begin
    dn_model_qp      qp;
    longint unsigned sent_before;

    h.test_name      = "top_send_rts_only";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.open_captures("top_send_rts_only");

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    // half of A's QPs in INIT, half in RTR
    for (int unsigned k = 0; k < PAIRS; k++) begin
      make_pair(k, (k < PAIRS / 2) ? QPS_INIT : QPS_RTR);
    end

    // first WRITE posted and rung before RTS
    for (int unsigned k = 0; k < PAIRS; k++) begin
      post_and_ring(k);
    end
    hold_and_check("INIT or RTR");

    // INIT to RTR, second WRITE posted and rung in RTR
    for (int unsigned k = 0; k < PAIRS / 2; k++) begin
      qp = h.a.model.qps[qpn_a(k)];
      h.a.modify_qp(qpn_a(k), QPS_RTR, 1'b0, 0, 1'b1, qp.cfg.epsn);
    end
    for (int unsigned k = 0; k < PAIRS; k++) begin
      post_and_ring(k);
    end
    hold_and_check("RTR");

    // RTS with no further doorbell
    for (int unsigned k = 0; k < PAIRS; k++) begin
      qp = h.a.model.qps[qpn_a(k)];
      h.a.modify_qp(qpn_a(k), QPS_RTS, 1'b1, qp.cfg.sq_psn, 1'b0, 0);
    end
    h.wait_quiet(QUIET_CYCLES);
    for (int unsigned k = 0; k < PAIRS; k++) begin
      if (h.a.model.qps[qpn_a(k)].request_frames == 0) begin
        h.fail($sformatf("A's QP %0d sent nothing after RTS", qpn_a(k)));
      end
    end

    // RTS to RESET, then a WRITE posted and rung that must stay unsent
    sent_before = h.a.model.qps[qpn_a(0)].request_frames;
    h.a.modify_qp(qpn_a(0), QPS_RESET, 1'b0, 0, 1'b0, 0);
    h.post_transfer(0, qpn_a(0), qpn_b(0), WOP_WRITE, h.random.range(1, 3000), 1);
    h.a.ring_sq(qpn_a(0));
    repeat (HOLD_CYCLES) @(posedge h.clk);
    if (h.a.model.qps[qpn_a(0)].request_frames != sent_before) begin
      h.fail($sformatf("A's QP %0d sent %0d request frames while in RESET", qpn_a(0),
                       h.a.model.qps[qpn_a(0)].request_frames - sent_before));
    end
    h.a.model.qps[qpn_a(0)].abandoned = 1'b1;

    h.check_counters();
    h.finish();
  end

endmodule
