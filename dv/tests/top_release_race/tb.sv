// ----------------------------------------------------------------------------
// tb.sv
// Responses racing the release of a QP's WQE slots
// ----------------------------------------------------------------------------
// Class 0 is kept short of WQE slots by QPs whose READ responses B holds
// back. Meanwhile 160 QPs of class 1 send three WQEs each, and B's answers
// to each of them are held on the link for its own delay, swept in steps of
// 15 cycles across the moment at which a waiting QP is released. Every
// fourth QP also loses a packet, so a sequence NAK comes back instead of an
// ACK. Host reads on A are slowed and jittered so the refetches land at
// different points too. The scoreboard must see every WQE sent once under
// its own PSNs and completed once, in post order, and B must take each
// receive WQE once: every QP has spare receive WQEs, which a SEND sent twice
// would take.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     TICK_CYCLES    = 64;

  // class 0 kept short
  localparam int unsigned     FILLERS        = 95;
  localparam int unsigned     FILLER_A       = 1000;
  localparam int unsigned     FILLER_B       = 5000;
  localparam int unsigned     FILLER_HOLD    = 40_000;
  localparam bit [4:0]        FILLER_TIMEOUT = 5'd11;
  localparam int unsigned     FILL_CYCLES    = 5000;

  // racing QPs of class 1
  localparam int unsigned     RACERS         = 160;
  localparam int unsigned     RACER_A        = 2000;
  localparam int unsigned     RACER_B        = 6000;
  localparam int unsigned     HOLD_FIRST     = 400;
  localparam int unsigned     HOLD_STEP      = 15;
  localparam int unsigned     NAK_EVERY      = 4;
  localparam int unsigned     SPARE_RECVS    = 2;
  localparam int unsigned     GROUP          = 8;
  localparam int unsigned     GROUP_CYCLES   = 150;
  localparam bit [4:0]        TIMEOUT        = 5'd7;
  localparam int unsigned     CNT_RETRANSMIT = 10;
  localparam int unsigned     CNT_TIMEOUT    = 11;

  dn_harness h ();

  // ==========================================================================
  // Set-up
  // ==========================================================================
  task automatic make_pair(int unsigned qpn_a, int unsigned qpn_b, bit [2:0] class_id,
                           bit [23:0] psn, bit [4:0] timeout);
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    cfg_a = h.pair_config(PMTU_1024, 1'b0, psn, psn ^ 24'h33_3333, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, psn ^ 24'h33_3333, psn, 1);
    cfg_a.class_id = class_id;
    cfg_a.timeout  = timeout;
    cfg_a.sq_log   = 4;
    cfg_b.sq_log   = 4;
    h.connect(qpn_a, qpn_b, cfg_a, cfg_b);
  endtask

  function automatic bit [23:0] racer_psn(int unsigned r);
    return 24'(r * 4001 + 16'hff00);
  endfunction

  // Receive WQEs beyond what the racer's SENDs take
  task automatic post_spares(int unsigned r);
    dn_model_region region;
    dn_recv_wqe_t   rwqe;
    for (int unsigned n = 0; n < SPARE_RECVS; n++) begin
      region    = h.b.create_region(4096);
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(region, 0, 4096);
      h.b.post_recv(RACER_B + r, rwqe);
    end
    h.b.ring_rq(RACER_B + r);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    int unsigned     released;
    int unsigned     by_hold[4];
    longint unsigned resent;
    longint unsigned restarts;
    bit [31:0]       rewinds;
    bit [31:0]       timeouts;
    dn_model_qp      qp;

    h.test_name      = "top_release_race";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_release_race");
    h.a.mem.set_latency(300, 300, 300);
    h.a.mem.set_backpressure(100, 100, 70, 100, 100);
    h.b.mem.set_latency(150, 150, 60);
    h.a.model.cfg.timer_tick = TICK_CYCLES;
    h.b.model.cfg.timer_tick = TICK_CYCLES;
    h.set_lossy();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    for (int unsigned f = 0; f < FILLERS; f++) begin
      make_pair(FILLER_A + f, FILLER_B + f, 3'd0, 24'(f * 97), FILLER_TIMEOUT);
    end
    for (int unsigned r = 0; r < RACERS; r++) begin
      make_pair(RACER_A + r, RACER_B + r, 3'd1, racer_psn(r), TIMEOUT);
    end
    h.commit_on_answers();

    // B answers the fillers late, so their READs keep them from release
    for (int unsigned f = 0; f < FILLERS; f++) begin
      h.link.b_to_a.delay_match(-1, FILLER_A + f, -1, FILLER_HOLD, 0, 0);
      h.post_transfer(0, FILLER_A + f, FILLER_B + f, WOP_READ, 64, 1);
      for (int unsigned w = 0; w < 3; w++) begin
        h.post_transfer(0, FILLER_A + f, FILLER_B + f, WOP_WRITE, 256, 1);
      end
      h.a.ring_sq(FILLER_A + f);
    end
    repeat (FILL_CYCLES) @(posedge h.clk);

    // each racer's answers held for its own delay, every fourth one NAKed
    for (int unsigned r = 0; r < RACERS; r++) begin
      h.link.b_to_a.delay_match(-1, RACER_A + r, -1, HOLD_FIRST + HOLD_STEP * r, 0, 0);
      if (r % NAK_EVERY == 0) begin
        h.link.a_to_b.drop_match(-1, RACER_B + r, int'(racer_psn(r) + 24'd1), 0);
      end
      h.post_transfer(0, RACER_A + r, RACER_B + r, WOP_SEND, h.random.range(1100, 3000),
                      h.random.range(1, 3));
      h.post_transfer(0, RACER_A + r, RACER_B + r, WOP_WRITE, h.random.range(1, 2500), 1);
      h.post_transfer(0, RACER_A + r, RACER_B + r, WOP_SEND_IMM, h.random.range(1, 900), 1);
      post_spares(r);
    end
    h.meter_log = 1'b1;
    for (int unsigned r = 0; r < RACERS; r++) begin
      h.a.ring_sq(RACER_A + r);
      if (r % GROUP == GROUP - 1) begin
        repeat (GROUP_CYCLES) @(posedge h.clk);
      end
    end

    h.wait_quiet(1_500_000);
    h.meter_log = 1'b0;

    // figures of the sweep
    released = 0;
    resent   = 0;
    restarts = 0;
    by_hold  = '{0, 0, 0, 0};
    for (int unsigned r = 0; r < RACERS; r++) begin
      qp        = h.a.model.qps[RACER_A + r];
      resent   += qp.resent_frames;
      restarts += qp.restarts;
      if (h.refetched_slots(RACER_A + r) > 0) begin
        released++;
        by_hold[r * 4 / RACERS]++;
      end
    end
    h.a.read_counter(CNT_RETRANSMIT, rewinds);
    h.a.read_counter(CNT_TIMEOUT, timeouts);
    $display("top_release_race: %0d of %0d racers had WQEs fetched again (by quarter of the hold sweep: %0d %0d %0d %0d), %0d frames resent in %0d rewinds, A counts %0d rewinds and %0d timeouts",
             released, RACERS, by_hold[0], by_hold[1], by_hold[2], by_hold[3], resent, restarts,
             rewinds, timeouts);
    if (released == 0) begin
      h.fail("no racer was released, so the race did not run");
    end

    h.finish();
  end

endmodule
