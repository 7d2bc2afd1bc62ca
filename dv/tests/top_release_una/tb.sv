// ----------------------------------------------------------------------------
// tb.sv
// Resends of QPs whose WQE slots were released
// ----------------------------------------------------------------------------
// Filler QPs hold class 1 at its slot limit behind READs whose responses the
// link holds, so reliability releases the slots of QPs that only wait on
// their peer. The first victim's 8-packet SEND is released with every
// acknowledgement held, and only the one covering its first four packets is
// then let through. The refetched SEND must resume at una in the middle of
// the message, and no packet below una may leave again. The second victim's
// 16-packet SEND is released while the transmit port is stalled after its
// first packets, so the rest are staged and not sent. They must leave as soon as
// the port runs again, not after the retransmit timeout. The models check
// every frame and completion.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     FILL_QPS       = 24;
  localparam int unsigned     FILL_WQES      = 16;
  localparam int unsigned     FILL_A         = 200;
  localparam int unsigned     FILL_B         = 800;
  localparam int unsigned     MID_A          = 100;
  localparam int unsigned     MID_B          = 700;
  localparam int unsigned     STAGED_A       = 101;
  localparam int unsigned     STAGED_B       = 701;
  localparam bit [23:0]       MID_PSN        = 24'hff_fffc;
  localparam bit [23:0]       STAGED_PSN     = 24'd5000;
  localparam int unsigned     PACKETS        = 8;
  localparam int unsigned     STAGED_PACKETS = 16;
  localparam int unsigned     SENT_BEFORE    = 2;
  localparam int unsigned     TICK_CYCLES    = 64;
  localparam int unsigned     ACK_REQ_INTV   = 4;
  localparam int unsigned     RESUME_CYCLES  = 20_000;
  localparam int unsigned     RELEASE_LIMIT  = 20_000;
  localparam int unsigned     HOLD_CYCLES    = 100_000_000;
  localparam int unsigned     RELEASE_GAP    = 400;
  localparam longint unsigned SMALL_BYTES    = 64;
  localparam longint unsigned SEND_BYTES     = 1024 * PACKETS;
  localparam longint unsigned STAGED_BYTES   = 1024 * STAGED_PACKETS;

  dn_harness h ();

  // Reliability's release decisions are counted from inside engine A, only
  // to know when a victim has been released.
  int unsigned victim_of_slot[int];
  bit          released_victim[int unsigned];

  always @(posedge h.clk) begin
    int slot;
    if (h.a.rnic.wqev_valid === 1'b1 &&
        (h.a.rnic.wqev_data[`DN_WQEV_QPN] == 14'(MID_A) ||
         h.a.rnic.wqev_data[`DN_WQEV_QPN] == 14'(STAGED_A))) begin
      victim_of_slot[int'(h.a.rnic.wqev_data[`DN_WQEV_CSLOT])] =
          int'(h.a.rnic.wqev_data[`DN_WQEV_QPN]);
    end
    if (h.a.rnic.u_rel.u_event.p1_fire === 1'b1 &&
        h.a.rnic.u_rel.u_event.u_rule.release_due === 1'b1) begin
      slot = int'(h.a.rnic.u_rel.u_event.ev_cslot_reg);
      if (victim_of_slot.exists(slot)) begin
        released_victim[victim_of_slot[slot]] = 1'b1;
      end
    end
  end

  function automatic bit [23:0] psn_of(dn_frame frame, output bit [23:0] dqpn);
    int unsigned bth;
    bth  = ({frame.data[12], frame.data[13]} == 16'h86dd) ? 62 : 42;
    dqpn = {frame.data[bth+5], frame.data[bth+6], frame.data[bth+7]};
    return {frame.data[bth+9], frame.data[bth+10], frame.data[bth+11]};
  endfunction

  // Frames that B sent to qpn_a, held on the link, with a PSN before
  // below, are let through at the next edge. Returns the highest PSN let
  // through plus one, or below when there was none.
  function automatic bit [23:0] let_through(int unsigned qpn_a, bit [23:0] below);
    bit [23:0] psn;
    bit [23:0] dqpn;
    bit [23:0] reach;
    reach = below;
    foreach (h.link.b_to_a.late_queue[i]) begin
      psn = psn_of(h.link.b_to_a.late_queue[i].frame, dqpn);
      if (dqpn == 24'(qpn_a) && psn_diff(psn, below) < 0) begin
        h.link.b_to_a.late_queue[i].due = h.link.b_to_a.cycle;
        if (reach == below || psn_diff(psn + 24'd1, reach) > 0) begin
          reach = psn + 24'd1;
        end
      end
    end
    return reach;
  endfunction

  // Lowest PSN that B acknowledged to qpn_a in a frame the link holds
  function automatic bit lowest_held(int unsigned qpn_a, output bit [23:0] lowest);
    bit [23:0] psn;
    bit [23:0] dqpn;
    bit        found;
    found = 1'b0;
    foreach (h.link.b_to_a.late_queue[i]) begin
      psn = psn_of(h.link.b_to_a.late_queue[i].frame, dqpn);
      if (dqpn == 24'(qpn_a) && (!found || psn_diff(psn, lowest) < 0)) begin
        lowest = psn;
        found  = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic int unsigned sent_count(int unsigned qpn_b);
    int unsigned count;
    count = 0;
    foreach (h.a_frame_starts[i]) begin
      if (h.a_frame_starts[i].dqpn == 24'(qpn_b)) begin
        count++;
      end
    end
    return count;
  endfunction

  task automatic wait_sent(int unsigned qpn_b, int unsigned frames, string what);
    for (int unsigned waited = 0; sent_count(qpn_b) < frames; waited += 16) begin
      if (waited > 200_000) begin
        h.fail($sformatf("%s never left engine A", what));
        return;
      end
      repeat (16) @(posedge h.clk);
    end
  endtask

  task automatic wait_released(int unsigned qpn_a);
    for (int unsigned waited = 0; !released_victim.exists(qpn_a); waited += 16) begin
      if (waited > RELEASE_LIMIT) begin
        h.fail($sformatf("QP %0d was not released within %0d cycles", qpn_a, RELEASE_LIMIT));
        return;
      end
      repeat (16) @(posedge h.clk);
    end
  endtask

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    bit [23:0]       una;
    bit [23:0]       reach;
    longint unsigned acked_at;
    longint unsigned resumed_at;
    int unsigned     below_una;
    int unsigned     sent_before_stall;
    bit              seen[int unsigned];

    h.test_name      = "top_release_una";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_release_una");
    h.a.mem.set_latency(200, 100, 0);
    h.b.mem.set_latency(200, 100, 0);
    h.a.model.cfg.timer_tick   = TICK_CYCLES;
    h.b.model.cfg.timer_tick   = TICK_CYCLES;
    h.a.model.cfg.ack_req_intv = ACK_REQ_INTV;
    h.set_lossy();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    // READs first, so that reliability never releases a filler
    for (int unsigned q = 0; q < FILL_QPS; q++) begin
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(q * 4000 + 11), 24'(q * 13), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(q * 13), 24'(q * 4000 + 11), 1);
      cfg_a.class_id    = 3'd1;
      cfg_a.prefetch    = 4'd15;
      cfg_a.slot_budget = 8'(FILL_WQES);
      cfg_a.timeout     = 5'd22;
      h.connect(FILL_A + q, FILL_B + q, cfg_a, cfg_b);
      h.link.b_to_a.delay_match(-1, FILL_A + q, -1, HOLD_CYCLES, 0, 0);
    end
    cfg_a = h.pair_config(PMTU_1024, 1'b0, MID_PSN, 24'd40, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd40, MID_PSN, 1);
    cfg_a.timeout = 5'd14;
    h.connect(MID_A, MID_B, cfg_a, cfg_b);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, STAGED_PSN, 24'd90, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd90, STAGED_PSN, 1);
    cfg_a.timeout = 5'd14;
    h.connect(STAGED_A, STAGED_B, cfg_a, cfg_b);
    h.commit_on_answers();
    h.link.b_to_a.delay_match(-1, MID_A, -1, HOLD_CYCLES, 0, 0);
    h.link.b_to_a.delay_match(-1, STAGED_A, -1, HOLD_CYCLES, 0, 0);

    h.meter_log = 1'b1;
    for (int unsigned q = 0; q < FILL_QPS; q++) begin
      h.post_transfer(0, FILL_A + q, FILL_B + q, WOP_READ, SMALL_BYTES, 1);
      for (int unsigned w = 1; w < FILL_WQES; w++) begin
        h.post_transfer(0, FILL_A + q, FILL_B + q, WOP_WRITE, SMALL_BYTES, 1, 0, 1'b0,
                        w == FILL_WQES - 1);
      end
      h.a.ring_sq(FILL_A + q);
    end
    for (int unsigned q = 0; q < FILL_QPS; q++) begin
      wait_sent(FILL_B + q, FILL_WQES, $sformatf("filler QP %0d", FILL_A + q));
    end

    // ========================================================================
    // Resume in the middle of a message
    // ========================================================================
    h.post_transfer(0, MID_A, MID_B, WOP_SEND, SEND_BYTES, 1);
    h.a.ring_sq(MID_A);
    wait_sent(MID_B, PACKETS, "the SEND of the first victim");
    wait_released(MID_A);
    if (!lowest_held(MID_A, reach) || psn_diff(reach, MID_PSN + 24'(PACKETS - 1)) >= 0) begin
      h.fail($sformatf("no acknowledgement inside the SEND of QP %0d was held", MID_A));
      reach = MID_PSN + 24'(PACKETS / 2 - 1);
    end
    una      = let_through(MID_A, reach + 24'd1);
    acked_at = h.cycle;
    $display("top_release_una: QP %0d released, acknowledged up to PSN %06x at cycle %0d",
             MID_A, una, acked_at);
    wait_sent(MID_B, PACKETS + psn_diff(MID_PSN + 24'(PACKETS), una),
              "the resend of the first victim");
    repeat (2000) @(posedge h.clk);

    below_una = 0;
    foreach (h.a_frame_starts[i]) begin
      if (h.a_frame_starts[i].dqpn == 24'(MID_B) && h.a_frame_starts[i].cycle > acked_at &&
          psn_diff(h.a_frame_starts[i].psn, una) < 0) begin
        below_una++;
      end
    end
    $display("top_release_una: QP %0d resent %0d frames after the release, %0d of them below una",
             MID_A, sent_count(MID_B) - PACKETS, below_una);
    if (below_una != 0) begin
      h.fail($sformatf("QP %0d resent %0d packets below una %06x after its release", MID_A,
                       below_una, una));
    end
    void'(let_through(MID_A, MID_PSN + 24'(2 * PACKETS)));

    // ========================================================================
    // Packets staged but not sent at the release
    // ========================================================================
    h.post_transfer(0, STAGED_A, STAGED_B, WOP_SEND, STAGED_BYTES, 1);
    h.a.ring_sq(STAGED_A);
    wait_sent(STAGED_B, SENT_BEFORE, "the first packets of the second victim");
    h.link.a_to_b.sink.set_backpressure_random(0);
    sent_before_stall = sent_count(STAGED_B);
    wait_released(STAGED_A);
    h.link.a_to_b.sink.set_backpressure_none();
    resumed_at = h.cycle;
    $display("top_release_una: QP %0d released after %0d of %0d packets, port running at cycle %0d",
             STAGED_A, sent_before_stall, STAGED_PACKETS, resumed_at);
    if (sent_before_stall >= STAGED_PACKETS) begin
      h.fail($sformatf("QP %0d sent all its packets before the port stalled", STAGED_A));
    end
    while (h.cycle < resumed_at + RESUME_CYCLES) begin
      seen.delete();
      foreach (h.a_frame_starts[i]) begin
        if (h.a_frame_starts[i].dqpn == 24'(STAGED_B)) begin
          seen[int'(h.a_frame_starts[i].psn)] = 1'b1;
        end
      end
      if (seen.size() == STAGED_PACKETS) begin
        break;
      end
      repeat (16) @(posedge h.clk);
    end
    $display("top_release_una: QP %0d sent %0d of %0d PSNs within %0d cycles of the port running",
             STAGED_A, seen.size(), STAGED_PACKETS, h.cycle - resumed_at);
    if (seen.size() != STAGED_PACKETS) begin
      h.fail($sformatf("QP %0d did not send its staged packets within %0d cycles", STAGED_A,
                       RESUME_CYCLES));
    end

    // everything answered from here on, a QP at a time
    h.link.b_to_a.set_lossless();
    void'(let_through(STAGED_A, STAGED_PSN + 24'(2 * STAGED_PACKETS)));
    repeat (RELEASE_GAP) @(posedge h.clk);
    for (int unsigned q = 0; q < FILL_QPS; q++) begin
      void'(let_through(FILL_A + q, 24'(q * 4000 + 11 + 2 * FILL_WQES)));
      repeat (RELEASE_GAP) @(posedge h.clk);
    end
    h.link.b_to_a.release_held();
    h.wait_quiet(400_000);
    h.finish();
  end

endmodule
