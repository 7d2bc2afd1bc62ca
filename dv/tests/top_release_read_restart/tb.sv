// ----------------------------------------------------------------------------
// tb.sv
// READs and atomics linked around a WQE slot release
// ----------------------------------------------------------------------------
// Class 0 is kept short of WQE slots by QPs whose READ responses B holds
// back, so a QP of class 1 that has sent everything and waits for its
// answers is released (microarchitecture, section 17.1). Each of 160 such
// QPs sends two WRITEs, and B's answers to it are held on the link, which
// runs at line rate and loses nothing. Once
// its last request has left, the QP is given a READ (an atomic on every
// fourth QP) after its own delay, swept in steps of 12 cycles across the
// moment of its release, and a further READ and WRITE later. Each QP may
// have one READ or atomic outstanding, so a READ credit that is not given
// back stops its next READ. Every WQE must complete once as the model says,
// within the time limit, and no rewind or timer expiry may be counted.
// With +fast_timer the racers' retransmit timeout is 2^7 ticks, which B's
// held answers outlast, so timer expiries and resends are allowed and the
// ACKs of a restart's first PSNs reach A while it resends.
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

  // swept QPs of class 1
  localparam int unsigned     RACERS         = 160;
  localparam int unsigned     RACER_A        = 2000;
  localparam int unsigned     RACER_B        = 6000;
  localparam int unsigned     ANSWER_HOLD    = 2500;
  localparam int unsigned     DELAY_FIRST    = 200;
  localparam int unsigned     DELAY_STEP     = 12;
  localparam int unsigned     FOLLOW_CYCLES  = 4000;
  localparam int unsigned     ATOMIC_EVERY   = 4;
  localparam int unsigned     GROUP          = 8;
  localparam int unsigned     GROUP_CYCLES   = 150;
  // far past B's slowest answer, so no timer expiry is due
  localparam bit [4:0]        TIMEOUT        = 5'd10;
  localparam bit [4:0]        FAST_TIMEOUT   = 5'd7;
  localparam int unsigned     CNT_RETRANSMIT = 10;
  localparam int unsigned     CNT_TIMEOUT    = 11;

  localparam int unsigned     LINE_MILLIBYTES = 78125;

  localparam int unsigned     POSTED         = 0;
  localparam int unsigned     RUNG           = 1;
  localparam int unsigned     SENT           = 2;
  localparam int unsigned     SWEPT          = 3;
  localparam int unsigned     DONE           = 4;

  dn_harness h ();

  int unsigned     step[RACERS];
  longint unsigned since[RACERS];
  bit              fast_timer;

  // ==========================================================================
  // Set-up
  // ==========================================================================
  task automatic make_pair(int unsigned qpn_a, int unsigned qpn_b, bit [2:0] class_id,
                           bit [23:0] psn, bit [4:0] timeout);
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    cfg_a = h.pair_config(PMTU_1024, 1'b0, psn, psn ^ 24'h33_3333, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, psn ^ 24'h33_3333, psn, 1);
    cfg_a.class_id    = class_id;
    cfg_a.timeout     = timeout;
    cfg_a.sq_log      = 4;
    cfg_b.sq_log      = 4;
    cfg_a.max_rd_atom = 4'd1;
    h.connect(qpn_a, qpn_b, cfg_a, cfg_b);
  endtask

  function automatic bit [23:0] racer_psn(int unsigned r);
    return 24'(r * 4001 + 16'hff00);
  endfunction

  function automatic int unsigned sweep_delay(int unsigned r);
    return DELAY_FIRST + DELAY_STEP * r;
  endfunction

  // Every rung WQE of the racer has left A
  function automatic bit all_sent(int unsigned r);
    dn_model_qp qp;
    qp = h.a.model.qps[RACER_A + r];
    return qp.sq_built == qp.sq_doorbell && qp.expected_requests.size() == 0;
  endfunction

  task automatic ring_later(int unsigned qpn);
    fork
      h.a.ring_sq(qpn);
    join_none
  endtask

  // The swept READ or atomic, and the follow-up READ and WRITE, each rung
  // in the cycle its racer's delay ends
  task automatic sweep();
    int unsigned left;
    left = RACERS;
    while (left > 0) begin
      @(posedge h.clk);
      for (int unsigned r = 0; r < RACERS; r++) begin
        case (step[r])
          RUNG: begin
            if (all_sent(r)) begin
              step[r]  = SENT;
              since[r] = h.cycle;
            end
          end
          SENT: begin
            if (h.cycle - since[r] >= sweep_delay(r)) begin
              h.post_transfer(0, RACER_A + r, RACER_B + r,
                              (r % ATOMIC_EVERY == ATOMIC_EVERY - 1) ? WOP_FETCH_ADD : WOP_READ,
                              h.random.range(1, 3000), h.random.range(1, 3));
              ring_later(RACER_A + r);
              step[r]  = SWEPT;
              since[r] = h.cycle;
            end
          end
          SWEPT: begin
            if (h.cycle - since[r] >= FOLLOW_CYCLES) begin
              h.post_transfer(0, RACER_A + r, RACER_B + r, WOP_READ, h.random.range(1, 3000), 1);
              h.post_transfer(0, RACER_A + r, RACER_B + r, WOP_WRITE, h.random.range(1, 2000), 1);
              ring_later(RACER_A + r);
              step[r] = DONE;
              left--;
            end
          end
          default: begin
          end
        endcase
      end
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    int unsigned     released;
    int unsigned     stalled;
    int unsigned     by_delay[4];
    longint unsigned resent;
    longint unsigned restarts;
    bit [31:0]       rewinds[2];
    bit [31:0]       timeouts[2];
    dn_model_qp      qp;

    fast_timer       = $test$plusargs("fast_timer");
    h.test_name      = fast_timer ? "top_release_read_restart_fast_timer" : "top_release_read_restart";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.link.a_to_b.sink.set_backpressure_rate(LINE_MILLIBYTES);
    h.link.b_to_a.sink.set_backpressure_rate(LINE_MILLIBYTES);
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
      make_pair(RACER_A + r, RACER_B + r, 3'd1, racer_psn(r), fast_timer ? FAST_TIMEOUT : TIMEOUT);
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

    // each racer's answers held, two WRITEs each, rung in groups
    for (int unsigned r = 0; r < RACERS; r++) begin
      h.link.b_to_a.delay_match(-1, RACER_A + r, -1, ANSWER_HOLD, 0, 0);
      h.post_transfer(0, RACER_A + r, RACER_B + r, WOP_WRITE, h.random.range(1100, 2000),
                      h.random.range(1, 3));
      h.post_transfer(0, RACER_A + r, RACER_B + r, WOP_WRITE, h.random.range(1, 1000), 1);
      step[r] = POSTED;
    end
    h.meter_log = 1'b1;
    fork
      sweep();
    join_none
    for (int unsigned r = 0; r < RACERS; r++) begin
      h.a.ring_sq(RACER_A + r);
      step[r] = RUNG;
      if (r % GROUP == GROUP - 1) begin
        repeat (GROUP_CYCLES) @(posedge h.clk);
      end
    end
    wait (step[RACERS - 1] == DONE);

    h.wait_quiet(1_500_000);
    h.meter_log = 1'b0;

    // figures of the sweep
    released = 0;
    stalled  = 0;
    resent   = 0;
    restarts = 0;
    by_delay = '{0, 0, 0, 0};
    for (int unsigned r = 0; r < RACERS; r++) begin
      qp        = h.a.model.qps[RACER_A + r];
      resent   += qp.resent_frames;
      restarts += qp.restarts;
      if (h.refetched_slots(RACER_A + r) > 0) begin
        released++;
        by_delay[r * 4 / RACERS]++;
      end
      if (qp.sq_built != qp.sq_doorbell || qp.pending.size() != 0) begin
        stalled++;
        $display("top_release_read_restart: QP %0d, delay %0d cycles, has %0d WQEs unsent and %0d sent but not complete",
                 RACER_A + r, sweep_delay(r), (qp.sq_doorbell + 65536 - qp.sq_built) % 65536,
                 qp.pending.size());
      end
      if (qp.restarts != 0 || qp.resent_frames != 0) begin
        $display("top_release_read_restart: QP %0d, delay %0d cycles, %0d restarts, %0d frames resent, %0d WQEs fetched again",
                 RACER_A + r, sweep_delay(r), qp.restarts, qp.resent_frames, h.refetched_slots(RACER_A + r));
      end
    end
    h.a.read_counter(CNT_RETRANSMIT, rewinds[0]);
    h.a.read_counter(CNT_TIMEOUT, timeouts[0]);
    h.b.read_counter(CNT_RETRANSMIT, rewinds[1]);
    h.b.read_counter(CNT_TIMEOUT, timeouts[1]);
    $display("top_release_read_restart: %0d of %0d racers had WQEs fetched again (by quarter of the delay sweep: %0d %0d %0d %0d)",
             released, RACERS, by_delay[0], by_delay[1], by_delay[2], by_delay[3]);
    $display("top_release_read_restart: the model saw %0d frames resent in %0d restarts; A counts %0d rewinds and %0d timeouts, B %0d and %0d",
             resent, restarts, rewinds[0], timeouts[0], rewinds[1], timeouts[1]);
    if (released == 0) begin
      h.fail("no racer was released, so the sweep did not meet a release");
    end
    if (stalled != 0) begin
      h.fail($sformatf("%0d racers did not finish their work", stalled));
    end
    for (int side = 0; side < 2; side++) begin
      if (!fast_timer && (rewinds[side] != 0 || timeouts[side] != 0)) begin
        h.fail($sformatf("%s counts %0d rewinds and %0d timer expiries on a link that loses nothing",
                         side ? "B" : "A", rewinds[side], timeouts[side]));
      end
    end

    h.finish();
  end

endmodule
