// ----------------------------------------------------------------------------
// tb.sv
// QP_MODIFY state changes on idle and busy QPs
// ----------------------------------------------------------------------------
// The allowed changes (RESET to INIT, INIT to RTR, RTR to RTS, any state to
// ERROR or RESET) must end with status 0 and take effect, and the others
// tried here (RTS to INIT, RTR to INIT, INIT to RTS, RESET to RTR, RTS to
// RTR) must end with status 2 and leave the QP sending and receiving as the
// model predicts. A modify that keeps the state is not tried. The link holds
// the requests of the two pairs that go to ERROR with work in flight, so
// nothing of theirs is acknowledged first, and the models follow what the
// link delivers.
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned NEIGHBOURS   = 3;
  localparam int unsigned ROUNDS       = 5;
  localparam int unsigned NEIGHBOUR_A  = 100;
  localparam int unsigned NEIGHBOUR_B  = 700;

  // idle QP taken through every state, then given traffic
  localparam int unsigned CHAIN_A      = 110;
  localparam int unsigned CHAIN_B      = 710;

  // idle QPs of A without a peer, moved to ERROR or RESET
  localparam int unsigned LONE_A       = 120;
  localparam int unsigned LONE_COUNT   = 7;
  localparam int unsigned LONE_DQPN    = 1520;

  // busy pairs: both in RTS, B in RTR, B in INIT
  localparam int unsigned BUSY_A       = 130;
  localparam int unsigned BUSY_B       = 730;
  localparam int unsigned RTR_A        = 131;
  localparam int unsigned RTR_B        = 731;
  localparam int unsigned INIT_A       = 132;
  localparam int unsigned INIT_B       = 732;

  // pairs moved to ERROR with their requests held on the link
  localparam int unsigned SENDER_A     = 140;
  localparam int unsigned SENDER_B     = 740;
  localparam int unsigned HELD_WQES    = 12;
  localparam int unsigned LATE_WQES    = 4;
  localparam int unsigned HOLD_CYCLES  = 40_000;

  localparam int unsigned QUIET_CYCLES = 30_000;
  localparam int unsigned EVENT_QP     = 8'd2;

  localparam int unsigned CNT_RX_QP_DROP = 5;
  localparam int unsigned CNT_PARK_DROP  = 6;
  localparam int unsigned CNT_RX_DUP     = 7;
  localparam int unsigned CNT_SEQ_NAK    = 8;
  localparam int unsigned CNT_RNR_NAK    = 9;
  localparam int unsigned CNT_RETRANSMIT = 10;
  localparam int unsigned CNT_TIMEOUT    = 11;
  localparam int unsigned CNT_DMA_ERROR  = 15;

  dn_harness h ();

  int unsigned accepted;
  int unsigned refused;
  int unsigned wrong;
  bit          errored[int unsigned];

  // ==========================================================================
  // Steps
  // ==========================================================================
  function automatic string state_name(bit [2:0] state);
    case (state)
      QPS_RESET: return "RESET";
      QPS_INIT:  return "INIT";
      QPS_RTR:   return "RTR";
      QPS_RTS:   return "RTS";
      QPS_ERROR: return "ERROR";
      default:   return $sformatf("state %0d", state);
    endcase
  endfunction

  // A modify whose status the model predicts, and which the test means to be
  // allowed (wanted 0) or refused (wanted 2). The PSN bits are those of
  // software's own INIT to RTR and RTR to RTS.
  task automatic modify(int side, int unsigned qpn, bit [2:0] to, bit [7:0] wanted);
    dn_model_qp qp;
    bit [2:0]   from;
    bit         set_sq_psn;
    bit         set_epsn;
    bit [7:0]   status;
    bit [7:0]   expected;
    qp         = side ? h.b.model.qp_of(qpn) : h.a.model.qp_of(qpn);
    from       = qp.state;
    set_epsn   = (from == QPS_INIT && to == QPS_RTR);
    set_sq_psn = (from == QPS_RTR && to == QPS_RTS);
    if (side) begin
      h.b.modify_qp_status(qpn, to, set_sq_psn, qp.cfg.sq_psn, set_epsn, qp.cfg.epsn, status,
                           expected);
    end else begin
      h.a.modify_qp_status(qpn, to, set_sq_psn, qp.cfg.sq_psn, set_epsn, qp.cfg.epsn, status,
                           expected);
    end
    $display("top_modify_state_rule: %s QP %0d %s to %s: status %0d, model %0d", side ? "B" : "A",
             qpn, state_name(from), state_name(to), status, expected);
    if (expected != wanted) begin
      h.fail($sformatf("the model gives status %0d to %s QP %0d from %s to %s, the test means %0d",
                       expected, side ? "B" : "A", qpn, state_name(from), state_name(to),
                       wanted));
    end
    if (expected == 0) begin
      accepted++;
      if (to == QPS_ERROR) begin
        errored[side * 65536 + qpn] = 1'b1;
      end
    end else begin
      refused++;
    end
    if (status != expected) begin
      wrong++;
      h.fail($sformatf("%s QP %0d from %s to %s ended with status %0d, expected %0d",
                       side ? "B" : "A", qpn, state_name(from), state_name(to), status,
                       expected));
    end
  endtask

  // A QP that must not send: its request frames stay as they were.
  task automatic hold_silent(int side, int unsigned qpn, int unsigned cycles, string why);
    longint unsigned sent_before;
    dn_model_qp      qp;
    qp     = side ? h.b.model.qps[qpn] : h.a.model.qps[qpn];
    sent_before = qp.request_frames;
    repeat (cycles) @(posedge h.clk);
    if (qp.request_frames != sent_before) begin
      h.fail($sformatf("%s QP %0d sent %0d request frames %s", side ? "B" : "A", qpn,
                       qp.request_frames - sent_before, why));
    end
  endtask

  task automatic traffic(int unsigned round);
    for (int unsigned n = 0; n < NEIGHBOURS; n++) begin
      h.post_random(0, NEIGHBOUR_A + n, NEIGHBOUR_B + n, 1'b1, 6000);
      h.post_random(1, NEIGHBOUR_B + n, NEIGHBOUR_A + n, 1'b1, 6000);
      h.a.ring_sq(NEIGHBOUR_A + n);
      h.b.ring_sq(NEIGHBOUR_B + n);
    end
    for (int unsigned k = 0; k < 2; k++) begin
      h.post_random(0, BUSY_A, BUSY_B, 1'b1, 6000);
      h.post_random(1, BUSY_B, BUSY_A, 1'b1, 6000);
    end
    h.a.ring_sq(BUSY_A);
    h.b.ring_sq(BUSY_B);
    h.post_random(0, CHAIN_A, CHAIN_B, 1'b1, 6000);
    h.post_random(1, CHAIN_B, CHAIN_A, 1'b1, 6000);
    h.a.ring_sq(CHAIN_A);
    h.b.ring_sq(CHAIN_B);

    // B's QP in RTR only receives, so A sends it SENDs and WRITEs
    h.post_transfer(0, RTR_A, RTR_B, h.random.percent(50) ? WOP_SEND : WOP_WRITE_IMM,
                    h.random.range(1, 5000), h.random.range(1, 3));
    h.post_transfer(0, RTR_A, RTR_B, WOP_WRITE, h.random.range(1, 5000), 1);
    h.a.ring_sq(RTR_A);
  endtask

  // QP error events on side, one for each QP that was moved to ERROR
  function automatic void check_events(int side);
    bit [127:0]  entry;
    int unsigned seen[int unsigned];
    bit          got;
    forever begin
      got = side ? h.b.take_event(entry) : h.a.take_event(entry);
      if (!got) begin
        break;
      end
      if (entry[7:0] == 8'(EVENT_QP)) begin
        seen[int'(entry[55:32])]++;
      end
    end
    foreach (errored[key]) begin
      int unsigned q;
      if (key / 65536 != side) begin
        continue;
      end
      q = key % 65536;
      if (!seen.exists(q)) begin
        h.fail($sformatf("%s wrote no QP error event for QP %0d", side ? "B" : "A", q));
      end else if (seen[q] != 1) begin
        h.fail($sformatf("%s wrote %0d QP error events for QP %0d", side ? "B" : "A", seen[q],
                         q));
      end
    end
    foreach (seen[q]) begin
      if (!errored.exists(side * 65536 + q)) begin
        h.fail($sformatf("%s wrote a QP error event for QP %0d, which was not moved to ERROR",
                         side ? "B" : "A", q));
      end
    end
  endfunction

  // The link loses nothing, so no retry of any kind is spent unless a
  // request was refused for room (rule R22), when the figures are reported.
  task automatic check_retry_counters();
    int unsigned retry_counters[6] = '{CNT_RX_DUP, CNT_SEQ_NAK, CNT_RNR_NAK, CNT_RETRANSMIT,
                                       CNT_TIMEOUT, CNT_DMA_ERROR};
    bit [31:0]   value;
    bit [31:0]   refusals;
    bit [31:0]   qp_drops;
    for (int side = 0; side < 2; side++) begin
      if (side) begin
        h.b.read_counter(CNT_PARK_DROP, refusals);
        h.b.read_counter(CNT_RX_QP_DROP, qp_drops);
      end else begin
        h.a.read_counter(CNT_PARK_DROP, refusals);
        h.a.read_counter(CNT_RX_QP_DROP, qp_drops);
      end
      $display("top_modify_state_rule: %s dropped %0d frames for a QP not in RTR or RTS and refused %0d requests",
               side ? "B" : "A", qp_drops, refusals);
      foreach (retry_counters[n]) begin
        if (side) begin
          h.b.read_counter(retry_counters[n], value);
        end else begin
          h.a.read_counter(retry_counters[n], value);
        end
        $display("top_modify_state_rule: %s counter %0d reads %0d", side ? "B" : "A",
                 retry_counters[n], value);
        if (value != 0 && (refusals == 0 || retry_counters[n] == CNT_DMA_ERROR)) begin
          h.fail($sformatf("%s counter %0d reads %0d, expected 0", side ? "B" : "A",
                           retry_counters[n], value));
        end
      end
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    dn_model_region buffer;
    dn_recv_wqe_t   rwqe;
    int unsigned    waited;

    h.test_name      = "top_modify_state_rule";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_modify_state_rule");
    h.a.mem.set_latency(200, 200, 60);
    h.b.mem.set_latency(200, 200, 60);
    h.set_lossy();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    for (int unsigned n = 0; n < NEIGHBOURS; n++) begin
      cfg_a = h.pair_config(PMTU_1024, n[0], 24'(n * 577 + 3), 24'(n * 211 + 17), 1);
      cfg_b = h.pair_config(PMTU_1024, n[0], 24'(n * 211 + 17), 24'(n * 577 + 3), 1);
      h.connect(NEIGHBOUR_A + n, NEIGHBOUR_B + n, cfg_a, cfg_b);
    end
    cfg_a = h.pair_config(PMTU_2048, 1'b0, 24'hff_ff00, 24'h00_4321, 1);
    cfg_b = h.pair_config(PMTU_2048, 1'b0, 24'h00_4321, 24'hff_ff00, 1);
    h.connect_states(CHAIN_A, CHAIN_B, cfg_a, cfg_b, QPS_INIT, QPS_RTS);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'h01_0000, 24'h02_0000, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'h02_0000, 24'h01_0000, 1);
    h.connect(BUSY_A, BUSY_B, cfg_a, cfg_b);
    cfg_a = h.pair_config(PMTU_2048, 1'b0, 24'h30_0000, 24'h31_0000, 1);
    cfg_b = h.pair_config(PMTU_2048, 1'b0, 24'h31_0000, 24'h30_0000, 1);
    h.connect_states(RTR_A, RTR_B, cfg_a, cfg_b, QPS_RTS, QPS_RTR);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'h40_0000, 24'h41_0000, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'h41_0000, 24'h40_0000, 1);
    h.connect_states(INIT_A, INIT_B, cfg_a, cfg_b, QPS_RTS, QPS_INIT);
    for (int unsigned k = 0; k < 2; k++) begin
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(24'h50_0000 + k * 24'h1000), 24'(k * 99 + 5), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(k * 99 + 5), 24'(24'h50_0000 + k * 24'h1000), 1);
      cfg_a.timeout     = 5'd0;
      cfg_a.slot_budget = 8'(HELD_WQES + LATE_WQES);
      cfg_a.prefetch    = 4'd15;
      h.connect_states(SENDER_A + k, SENDER_B + k, cfg_a, cfg_b, QPS_RTS,
                     k ? QPS_RTR : QPS_RTS);
    end
    for (int unsigned n = 0; n < LONE_COUNT; n++) begin
      cfg_a      = h.pair_config(PMTU_1024, 1'b0, 24'(n * 31), 24'(n * 37), 1);
      cfg_a.dqpn = LONE_DQPN + n;
      cfg_a.dmac = h.b.model.cfg.mac;
      cfg_a.dip  = {h.b.model.cfg.ipv4, 96'h0};
      h.a.create_qp(LONE_A + n, cfg_a, (n < 2) ? QPS_INIT : (n < 4) ? QPS_RTR : QPS_RTS);
    end
    h.commit_on_answers();

    // ------------------------------------------------------------------------
    // Idle QPs
    // ------------------------------------------------------------------------
    // A's chain QP through every state; only the allowed steps move it
    modify(0, CHAIN_A, QPS_RESET, 8'd0);
    modify(0, CHAIN_A, QPS_RTR, 8'd2);
    modify(0, CHAIN_A, QPS_INIT, 8'd0);
    modify(0, CHAIN_A, QPS_RTS, 8'd2);
    modify(0, CHAIN_A, QPS_RTR, 8'd0);
    modify(0, CHAIN_A, QPS_INIT, 8'd2);
    modify(0, CHAIN_A, QPS_RTS, 8'd0);
    modify(0, CHAIN_A, QPS_INIT, 8'd2);
    modify(0, CHAIN_A, QPS_RTR, 8'd2);

    // lone QPs of A, from INIT (0, 1), RTR (2, 3) and RTS (4 to 6)
    modify(0, LONE_A + 0, QPS_ERROR, 8'd0);
    modify(0, LONE_A + 0, QPS_RESET, 8'd0);
    modify(0, LONE_A + 1, QPS_RESET, 8'd0);
    modify(0, LONE_A + 1, QPS_RTR, 8'd2);
    modify(0, LONE_A + 1, QPS_ERROR, 8'd0);
    modify(0, LONE_A + 2, QPS_INIT, 8'd2);
    modify(0, LONE_A + 2, QPS_ERROR, 8'd0);
    modify(0, LONE_A + 3, QPS_RESET, 8'd0);
    modify(0, LONE_A + 3, QPS_INIT, 8'd0);
    modify(0, LONE_A + 4, QPS_RTR, 8'd2);
    modify(0, LONE_A + 4, QPS_ERROR, 8'd0);
    modify(0, LONE_A + 5, QPS_INIT, 8'd2);
    modify(0, LONE_A + 5, QPS_RESET, 8'd0);
    modify(0, LONE_A + 5, QPS_ERROR, 8'd0);
    modify(0, LONE_A + 6, QPS_RESET, 8'd0);
    modify(0, LONE_A + 6, QPS_RTR, 8'd2);

    // B's INIT QP rings its doorbells, which must wait for RTS
    for (int unsigned k = 0; k < 3; k++) begin
      h.post_random(1, INIT_B, INIT_A, 1'b1, 6000);
    end
    h.b.ring_sq(INIT_B);
    modify(1, INIT_B, QPS_RTS, 8'd2);

    // ------------------------------------------------------------------------
    // QPs with traffic
    // ------------------------------------------------------------------------
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      traffic(round);
      repeat (h.random.range(150, 700)) @(posedge h.clk);
      case (round)
        0: begin
          modify(0, BUSY_A, QPS_INIT, 8'd2);
          modify(1, BUSY_B, QPS_RTR, 8'd2);
          modify(1, RTR_B, QPS_INIT, 8'd2);
          modify(0, CHAIN_A, QPS_RTR, 8'd2);
        end
        1: begin
          modify(0, BUSY_A, QPS_RTR, 8'd2);
          modify(1, BUSY_B, QPS_INIT, 8'd2);
          modify(1, INIT_B, QPS_RTS, 8'd2);
          modify(1, CHAIN_B, QPS_INIT, 8'd2);
        end
        2: begin
          modify(1, RTR_B, QPS_INIT, 8'd2);
          modify(0, CHAIN_A, QPS_INIT, 8'd2);
        end
        3: begin
          // B's RTR QP starts sending what it was given in RTR
          h.post_random(1, RTR_B, RTR_A, 1'b1, 6000);
          h.post_random(1, RTR_B, RTR_A, 1'b1, 6000);
          h.b.ring_sq(RTR_B);
          hold_silent(1, RTR_B, 3000, "while in RTR");
          if (h.b.model.qps[RTR_B].request_frames != 0) begin
            h.fail($sformatf("B's QP %0d sent %0d request frames in RTR", RTR_B,
                             h.b.model.qps[RTR_B].request_frames));
          end
          modify(1, RTR_B, QPS_RTS, 8'd0);
          modify(1, RTR_B, QPS_RTR, 8'd2);
        end
        default: begin
          // B's INIT QP took no request and sent nothing
          hold_silent(1, INIT_B, 1000, "while in INIT");
          if (h.b.model.qps[INIT_B].request_frames != 0) begin
            h.fail($sformatf("B's QP %0d sent %0d request frames in INIT", INIT_B,
                             h.b.model.qps[INIT_B].request_frames));
          end
          modify(1, INIT_B, QPS_RTR, 8'd0);
          modify(1, INIT_B, QPS_INIT, 8'd2);
          modify(1, INIT_B, QPS_RTS, 8'd0);
          h.post_random(0, INIT_A, INIT_B, 1'b1, 6000);
          h.a.ring_sq(INIT_A);
          modify(0, BUSY_A, QPS_INIT, 8'd2);
          modify(1, BUSY_B, QPS_RTR, 8'd2);
        end
      endcase
    end
    for (int unsigned k = 0; k < 2; k++) begin
      h.post_random(1, RTR_B, RTR_A, 1'b1, 6000);
      h.post_random(0, RTR_A, RTR_B, 1'b1, 6000);
      h.post_random(1, INIT_B, INIT_A, 1'b1, 6000);
      h.post_random(0, INIT_A, INIT_B, 1'b1, 6000);
    end
    h.b.ring_sq(RTR_B);
    h.a.ring_sq(RTR_A);
    h.b.ring_sq(INIT_B);
    h.a.ring_sq(INIT_A);
    h.wait_quiet(1_000_000);
    if (h.b.model.qps[INIT_B].request_frames == 0) begin
      h.fail($sformatf("B's QP %0d sent nothing after RTS", INIT_B));
    end

    // ------------------------------------------------------------------------
    // ERROR with work in flight
    // ------------------------------------------------------------------------
    // A's senders' requests wait on the link; B's second QP is still in RTR
    buffer = h.a.create_region(4096);
    for (int unsigned k = 0; k < 2; k++) begin
      h.link.a_to_b.delay_match(-1, SENDER_B + k, -1, HOLD_CYCLES, 0, 0);
      for (int unsigned w = 0; w < HELD_WQES; w++) begin
        h.post_transfer(0, SENDER_A + k, SENDER_B + k,
                        (k == 0 && w % 4 == 3) ? WOP_READ : (w % 2) ? WOP_SEND : WOP_WRITE,
                        h.random.range(0, 3000), h.random.range(1, 4));
      end
      for (int unsigned w = 0; w < 3; w++) begin
        rwqe      = '{default: 0};
        rwqe.sge0 = h.sge_of(buffer, 0, 4096);
        h.a.post_recv(SENDER_A + k, rwqe);
      end
      h.a.ring_rq(SENDER_A + k);
      h.a.ring_sq(SENDER_A + k);
    end
    waited = 0;
    for (int unsigned k = 0; k < 2; k++) begin
      while (h.a.model.qps[SENDER_A + k].sq_built != h.a.model.qps[SENDER_A + k].sq_doorbell ||
             h.a.model.qps[SENDER_A + k].expected_requests.size() != 0) begin
        @(posedge h.clk);
        waited++;
        if (waited > HOLD_CYCLES / 2) begin
          $fatal(1, "top_modify_state_rule: A's QP %0d had not sent its work after %0d cycles",
                 SENDER_A + k, waited);
        end
      end
    end
    traffic(ROUNDS);
    modify(0, SENDER_A, QPS_ERROR, 8'd0);
    modify(1, SENDER_B + 1, QPS_ERROR, 8'd0);
    modify(0, SENDER_A + 1, QPS_ERROR, 8'd0);
    for (int unsigned k = 0; k < 2; k++) begin
      for (int unsigned w = 0; w < LATE_WQES; w++) begin
        h.post_transfer(0, SENDER_A + k, SENDER_B + k, (w % 2) ? WOP_WRITE : WOP_READ, 100 + w, 1);
      end
      h.a.ring_sq(SENDER_A + k);
    end

    // RESET on QPs that carried traffic, and a doorbell that must stay unsent
    h.wait_quiet(1_000_000);
    modify(0, SENDER_A, QPS_RESET, 8'd0);
    modify(0, SENDER_A, QPS_RTR, 8'd2);
    modify(0, BUSY_A, QPS_RESET, 8'd0);
    modify(1, BUSY_B, QPS_ERROR, 8'd0);
    h.post_transfer(0, BUSY_A, BUSY_B, WOP_WRITE, h.random.range(1, 3000), 1);
    h.a.ring_sq(BUSY_A);
    hold_silent(0, BUSY_A, QUIET_CYCLES, "while in RESET");
    h.a.model.qps[BUSY_A].abandoned = 1'b1;
    modify(0, BUSY_A, QPS_RTR, 8'd2);

    h.link.wait_idle();
    h.wait_quiet(200_000);
    $display("top_modify_state_rule: %0d modifies accepted, %0d refused, %0d with the wrong status",
             accepted, refused, wrong);
    check_events(0);
    check_events(1);
    check_retry_counters();
    h.finish();
  end

endmodule
