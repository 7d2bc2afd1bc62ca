// ----------------------------------------------------------------------------
// tb.sv
// QPs of one class waiting on a dead peer
// ----------------------------------------------------------------------------
// Sixty-four QPs of class 0 on A send WRITEs to a peer that never answers:
// the link drops every frame for them, and their retransmit timer is off, so
// each WQE they have sent holds its WQE buffer slot for good. A QP of class 1
// sends 4 KB WRITEs before and after.
//
// What is guaranteed. The WQE buffer has 512 slots. Each class keeps 8 of its
// own and holds at most 384, so QPs of one class that wait on a dead peer
// cannot stop the other classes. Healthy QPs of the same class are not
// covered: their slots can run out, which is a known issue. The test checks
// that class 0 never has more than 384 WQEs sent (a sent WQE holds a slot),
// that the class 1 QP completes every WQE, and that its doorbell-to-CQE
// latency with class 0 stuck is within 1.25 times its latency alone. With at
// least 128 slots left over, more than its own budget of 16, and nothing sent
// by class 0 once its frames are out, class 1 sees the engine as idle, so the
// factor covers only host latency jitter.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     DEAD_QPS      = 64;
  localparam int unsigned     DEAD_WQES     = 10;
  localparam int unsigned     DEAD_A        = 3000;
  localparam int unsigned     DEAD_B        = 5000;
  localparam int unsigned     CLASS_MOST    = 384;
  localparam int unsigned     HEALTHY_A     = 150;
  localparam int unsigned     HEALTHY_B     = 750;
  localparam int unsigned     HEALTHY_CQ    = 6;
  localparam int unsigned     MESSAGES      = 16;
  localparam longint unsigned MESSAGE_BYTES = 4096;
  localparam real             FACTOR        = 1.25;

  dn_harness h ();

  int unsigned healthy_done = 0;

  // Doorbell-to-CQE cycles of one WRITE on the healthy QP.
  task automatic timed_write(output longint unsigned latency);
    longint unsigned start;
    longint unsigned base;
    h.post_transfer(0, HEALTHY_A, HEALTHY_B, WOP_WRITE, MESSAGE_BYTES, 1);
    base  = h.a.cqs[HEALTHY_CQ].base + CQE_BYTES * healthy_done;
    start = h.cycle;
    h.a.ring_sq(HEALTHY_A);
    while (h.a.mem.peek(base + 63) < 8'h80) begin
      @(posedge h.clk);
      if (h.cycle - start > 200_000) begin
        h.board.mismatch($sformatf("healthy WRITE %0d did not complete in 200000 cycles",
                                   healthy_done));
        break;
      end
    end
    latency = h.cycle - start;
    healthy_done++;
  endtask

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    longint unsigned latency;
    longint unsigned alone_total;
    longint unsigned stuck_total;
    longint unsigned dead_sent;
    longint unsigned settled;
    real             ratio;

    h.test_name      = "top_dead_peer";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_dead_peer");
    h.a.mem.set_latency(200, 200, 20);
    h.b.mem.set_latency(200, 200, 20);
    h.set_lossy();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    h.a.create_cq(HEALTHY_CQ, 10);

    cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'd100, 24'd200, 1);
    cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'd200, 24'd100, 1);
    cfg_a.class_id = 3'd1;
    cfg_a.scqn     = 10'(HEALTHY_CQ);
    h.connect(HEALTHY_A, HEALTHY_B, cfg_a, cfg_b);
    for (int unsigned q = 0; q < DEAD_QPS; q++) begin
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(q * 50), 24'(q * 70), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(q * 70), 24'(q * 50), 1);
      cfg_a.class_id    = 3'd0;
      cfg_a.slot_budget = 8;
      cfg_a.prefetch    = 8;
      cfg_a.timeout     = 5'd0;
      h.connect(DEAD_A + q, DEAD_B + q, cfg_a, cfg_b);
    end

    // healthy QP alone
    alone_total = 0;
    for (int unsigned m = 0; m < MESSAGES; m++) begin
      timed_write(latency);
      alone_total += latency;
    end
    h.wait_quiet(200_000);

    // the dead peer: every frame of class 0 is lost and never acknowledged
    for (int unsigned q = 0; q < DEAD_QPS; q++) begin
      h.link.a_to_b.drop_all(DEAD_B + q);
      for (int unsigned w = 0; w < DEAD_WQES; w++) begin
        h.post_transfer(0, DEAD_A + q, DEAD_B + q, WOP_WRITE, 256, 1);
      end
      h.a.model.qps[DEAD_A + q].abandoned = 1'b1;
    end
    for (int unsigned q = 0; q < DEAD_QPS; q++) begin
      h.a.ring_sq(DEAD_A + q);
    end

    // wait until class 0 has sent all it can
    settled   = 0;
    dead_sent = 0;
    while (settled < 20_000) begin
      longint unsigned now_sent;
      repeat (1000) @(posedge h.clk);
      now_sent = 0;
      for (int unsigned q = 0; q < DEAD_QPS; q++) begin
        now_sent += h.link.a_to_b.rule_hits(q);
      end
      settled   = (now_sent == dead_sent) ? settled + 1000 : 0;
      dead_sent = now_sent;
    end
    $display("top_dead_peer: class 0 sent %0d of %0d WQEs to the dead peer", dead_sent,
             DEAD_QPS * DEAD_WQES);
    if (dead_sent > CLASS_MOST) begin
      h.board.mismatch($sformatf("class 0 sent %0d WQEs that hold slots, more than %0d",
                                 dead_sent, CLASS_MOST));
    end

    // healthy QP beside the stuck class
    stuck_total = 0;
    for (int unsigned m = 0; m < MESSAGES; m++) begin
      timed_write(latency);
      stuck_total += latency;
    end
    ratio = real'(stuck_total) / real'(alone_total);
    $display("top_dead_peer: healthy mean latency %0d alone, %0d beside the dead class, ratio %0.3f, limit %0.2f",
             alone_total / MESSAGES, stuck_total / MESSAGES, ratio, FACTOR);
    if (ratio > FACTOR) begin
      h.board.mismatch($sformatf("healthy QP latency rose %0.3f times beside the dead class, limit %0.2f",
                                 ratio, FACTOR));
    end

    h.wait_quiet(400_000);
    h.finish();
  end

endmodule
