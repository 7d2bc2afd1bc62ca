// ----------------------------------------------------------------------------
// tb.sv
// Responses inside the windows of a WQE slot release
// ----------------------------------------------------------------------------
// Filler QPs hold class 1 at its slot limit behind READs whose responses the
// link holds, so reliability releases the slots of every QP that only waits
// on its peer. A READ response placed with a slow host write then holds the
// retirement queue, so each release reaches the scheduler only when that
// write returns. Inside that window each victim is answered as soon as it is
// released, which starts its refetch. The first victim then stages a new
// SEND, whose range reaches reliability after the refetch began. The others'
// new WQEs are fetched while host read data is held, and each victim's data
// is let in one cycle later than the one before, counted from the refetch
// command ahead of its drop, so some are announced before the park and
// taken after the refetch. Every WQE must still be sent in order and
// completed exactly once, which the models check.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     FILL_QPS       = 24;
  localparam int unsigned     FILL_WQES      = 16;
  localparam int unsigned     FILL_A         = 200;
  localparam int unsigned     FILL_B         = 800;
  localparam int unsigned     STALL_A        = 300;
  localparam int unsigned     STALL_B        = 900;
  localparam int unsigned     VICTIMS        = 9;
  localparam int unsigned     VICTIM_A       = 100;
  localparam int unsigned     VICTIM_B       = 700;
  localparam int unsigned     LATE_WQES      = 12;
  localparam int unsigned     TICK_CYCLES    = 64;
  localparam int unsigned     READ_CYCLES    = 200;
  localparam int unsigned     WRITE_CYCLES   = 100;
  localparam int unsigned     STALL_CYCLES   = 16_000;
  localparam int unsigned     HOLD_CYCLES    = 100_000_000;
  localparam int unsigned     RELEASE_GAP    = 400;
  localparam int unsigned     STAGGER_CYCLES = 300;
  localparam int unsigned     FETCH_LEAD     = 1500;
  localparam longint unsigned SMALL_BYTES    = 64;

  dn_harness h ();

  // Reliability's decisions are counted from inside engine A, only to know
  // that the releases and refetches this test aims at have happened, and to
  // answer each victim as soon as it is released.
  int unsigned releases = 0;
  int unsigned refetches = 0;
  int          victim_of_slot[int];
  bit          answer_on_release = 1'b0;
  bit          released_victim[int unsigned];
  bit          refetched_victim[int unsigned];
  bit          refetch_sent[int unsigned];
  bit          refetch_decided[int unsigned];
  bit          drop_sent[int unsigned];
  bit          announced[int unsigned][int unsigned];
  longint unsigned unparked_at[int unsigned];
  int unsigned late_ranges = 0;
  int unsigned late_announcements = 0;

  always @(posedge h.clk) begin
    int slot;
    int unsigned qpn;
    int unsigned index;

    // A range that reaches reliability after the victim's refetch began and
    // before its release reached the scheduler was staged before the park.
    if (h.a.rnic.wpsn_valid === 1'b1 && h.a.rnic.wpsn_ready === 1'b1) begin
      qpn = int'(h.a.rnic.wpsn_data[`DN_WPSN_QPN]);
      if (refetch_decided.exists(qpn) && !drop_sent.exists(qpn)) begin
        late_ranges++;
      end
    end

    // A WQE announced for the first time, not stale, after the refetch
    // command left reliability and sooner after the unpark than a host read
    // takes was announced before the park.
    if (h.a.rnic.wqev_valid === 1'b1 && h.a.rnic.wqev_ready === 1'b1) begin
      qpn   = int'(h.a.rnic.wqev_data[`DN_WQEV_QPN]);
      index = int'(h.a.rnic.wqev_data[`DN_WQEV_INDEX]);
      if (refetch_sent.exists(qpn) && !announced[qpn].exists(index) &&
          !h.a.rnic.wqev_data[`DN_WQEV_STALE] &&
          (!unparked_at.exists(qpn) || h.cycle < unparked_at[qpn] + READ_CYCLES)) begin
        late_announcements++;
      end
      announced[qpn][index] = 1'b1;
    end

    if (h.a.rnic.wfree_valid === 1'b1 && h.a.rnic.wfree_ready === 1'b1 &&
        h.a.rnic.wfree_data[`DN_WFREE_KIND] == `DN_WFREEK_UNPARK &&
        !unparked_at.exists(int'(h.a.rnic.wfree_data[`DN_WFREE_QPN]))) begin
      unparked_at[int'(h.a.rnic.wfree_data[`DN_WFREE_QPN])] = h.cycle;
    end

    if (h.a.rnic.rcmd_valid === 1'b1 && h.a.rnic.rcmd_ready === 1'b1) begin
      qpn = int'(h.a.rnic.rcmd_data[`DN_RCMD_QPN]);
      if (h.a.rnic.rcmd_data[`DN_RCMD_KIND] == `DN_RCMDK_REFETCH) begin
        refetch_sent[qpn] = 1'b1;
      end
      if (h.a.rnic.rcmd_data[`DN_RCMD_KIND] == `DN_RCMDK_RETIRE && h.a.rnic.rcmd_data[`DN_RCMD_DROP]) begin
        drop_sent[qpn] = 1'b1;
      end
    end
    if (h.a.rnic.wqev_valid === 1'b1 && h.a.rnic.wqev_data[13:0] >= 14'(VICTIM_A) &&
        h.a.rnic.wqev_data[13:0] < 14'(VICTIM_A + VICTIMS)) begin
      victim_of_slot[int'(h.a.rnic.wqev_data[24:14])] = int'(h.a.rnic.wqev_data[13:0]) - VICTIM_A;
    end
    if (h.a.rnic.u_rel.u_event.p1_fire === 1'b1) begin
      slot = int'(h.a.rnic.u_rel.u_event.ev_cslot_reg);
      if (h.a.rnic.u_rel.u_event.u_rule.release_due === 1'b1) begin
        releases++;
        if (victim_of_slot.exists(slot)) begin
          released_victim[victim_of_slot[slot]] = 1'b1;
          if (answer_on_release) begin
            void'(let_through(VICTIM_A + victim_of_slot[slot]));
          end
        end
      end
      if (h.a.rnic.u_rel.u_event.u_rule.refetch === 1'b1) begin
        refetches++;
        if (victim_of_slot.exists(slot)) begin
          refetched_victim[victim_of_slot[slot]] = 1'b1;
          refetch_decided[VICTIM_A + victim_of_slot[slot]] = 1'b1;
        end
      end
    end
  end

  // Frames that B sent to qpn_a and the link holds are let through at the
  // next edge.
  function automatic int unsigned let_through(int unsigned qpn_a);
    int unsigned bth;
    int unsigned count;
    bit [23:0]   dqpn;
    count = 0;
    foreach (h.link.b_to_a.late_queue[i]) begin
      dn_frame frame;
      frame = h.link.b_to_a.late_queue[i].frame;
      bth   = ({frame.data[12], frame.data[13]} == 16'h86dd) ? 62 : 42;
      dqpn  = {frame.data[bth+5], frame.data[bth+6], frame.data[bth+7]};
      if (dqpn == 24'(qpn_a)) begin
        h.link.b_to_a.late_queue[i].due = h.link.b_to_a.cycle;
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit sent_to(int unsigned qpn_b, int unsigned frames);
    int unsigned count;
    count = 0;
    foreach (h.a_frame_starts[i]) begin
      if (h.a_frame_starts[i].dqpn == 24'(qpn_b)) begin
        count++;
      end
    end
    return count >= frames;
  endfunction

  task automatic wait_until_sent(int unsigned qpn_b, int unsigned frames, string what);
    for (int unsigned waited = 0; !sent_to(qpn_b, frames); waited += 16) begin
      if (waited > 20_000) begin
        int unsigned count;
        count = 0;
        foreach (h.a_frame_starts[i]) if (h.a_frame_starts[i].dqpn == 24'(qpn_b)) count++;
        $display("DEBUG %0d frames to %0d, class use %0d %0d %0d, short %b", count, qpn_b,
                 h.a.rnic.u_wqe.class_use_reg[0], h.a.rnic.u_wqe.class_use_reg[1], h.a.rnic.u_wqe.class_use_reg[2], h.a.rnic.u_wqe.slot_short);
        h.fail($sformatf("%s never left engine A", what));
        return;
      end
      repeat (16) @(posedge h.clk);
    end
  endtask

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    longint unsigned drain_at;
    longint unsigned beats_before;

    h.test_name      = "top_release_window";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_release_window");
    h.a.mem.set_latency(READ_CYCLES, WRITE_CYCLES, 0);
    h.a.mem.set_ordering(1'b0, 1'b0);
    h.b.mem.set_latency(READ_CYCLES, WRITE_CYCLES, 0);
    h.a.model.cfg.timer_tick = TICK_CYCLES;
    h.b.model.cfg.timer_tick = TICK_CYCLES;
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
    end
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'd50_000, 24'd60_000, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd60_000, 24'd50_000, 1);
    cfg_a.class_id = 3'd2;
    cfg_a.timeout  = 5'd22;
    h.connect(STALL_A, STALL_B, cfg_a, cfg_b);
    for (int unsigned v = 0; v < VICTIMS; v++) begin
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(v * 7000 + 3), 24'(v * 17), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(v * 17), 24'(v * 7000 + 3), 1);
      cfg_a.class_id    = 3'd0;
      cfg_a.prefetch    = 4'd15;
      cfg_a.slot_budget = 8'(LATE_WQES + 2);
      cfg_a.timeout     = 5'd14;
      h.connect(VICTIM_A + v, VICTIM_B + v, cfg_a, cfg_b);
    end
    h.commit_on_answers();

    // every frame B sends to these QPs waits on the link
    for (int unsigned q = 0; q < FILL_QPS; q++) begin
      h.link.b_to_a.delay_match(-1, FILL_A + q, -1, HOLD_CYCLES, 0, 0);
    end
    h.link.b_to_a.delay_match(-1, STALL_A, -1, HOLD_CYCLES, 0, 0);
    for (int unsigned v = 0; v < VICTIMS; v++) begin
      h.link.b_to_a.delay_match(-1, VICTIM_A + v, -1, HOLD_CYCLES, 0, 0);
    end

    // fill class 1 and send the READ that will hold the retirement queue
    h.meter_log = 1'b1;
    for (int unsigned q = 0; q < FILL_QPS; q++) begin
      h.post_transfer(0, FILL_A + q, FILL_B + q, WOP_READ, SMALL_BYTES, 1);
      for (int unsigned w = 1; w < FILL_WQES; w++) begin
        h.post_transfer(0, FILL_A + q, FILL_B + q, WOP_WRITE, SMALL_BYTES, 1, 0, 1'b0,
                        w == FILL_WQES - 1);
      end
      h.a.ring_sq(FILL_A + q);
    end
    h.post_transfer(0, STALL_A, STALL_B, WOP_READ, SMALL_BYTES, 1);
    h.a.ring_sq(STALL_A);
    for (int unsigned q = 0; q < FILL_QPS; q++) begin
      wait_until_sent(FILL_B + q, FILL_WQES, $sformatf("filler QP %0d", FILL_A + q));
    end
    wait_until_sent(STALL_B, 1, "the READ of the stalling QP");

    // hold the retirement queue behind a READ placed with a slow write
    h.a.mem.set_latency(READ_CYCLES, STALL_CYCLES, 0);
    void'(let_through(STALL_A));
    drain_at = 0;
    while (drain_at == 0) begin
      @(posedge h.clk);
      foreach (h.a.mem.b_queue[i]) begin
        if (h.a.mem.b_queue[i].due > h.cycle + STALL_CYCLES / 2) begin
          drain_at = h.a.mem.b_queue[i].due;
        end
      end
    end
    h.a.mem.set_latency(READ_CYCLES, WRITE_CYCLES, 0);
    $display("top_release_window: retirements held from cycle %0d to %0d", h.cycle, drain_at);

    // One SEND a victim, unacknowledged, a few ticks apart. Each victim is
    // answered as soon as it is released, so its refetch follows its drops.
    answer_on_release = 1'b1;
    for (int unsigned v = 0; v < VICTIMS; v++) begin
      h.post_transfer(0, VICTIM_A + v, VICTIM_B + v, WOP_SEND, SMALL_BYTES, 1);
      h.a.ring_sq(VICTIM_A + v);
      repeat (STAGGER_CYCLES) @(posedge h.clk);
    end
    while ((released_victim.size() < VICTIMS || refetched_victim.size() < VICTIMS) &&
           h.cycle + 3000 < drain_at) begin
      repeat (16) @(posedge h.clk);
    end
    answer_on_release = 1'b0;
    $display("top_release_window: %0d victims released and %0d refetching by cycle %0d",
             released_victim.size(), refetched_victim.size(), h.cycle);
    if (released_victim.size() < VICTIMS || refetched_victim.size() < VICTIMS) begin
      h.fail($sformatf("%0d of %0d victims released and %0d refetching before the queue drained",
                       released_victim.size(), VICTIMS, refetched_victim.size()));
    end

    // a range staged before the park reaches reliability after the refetch
    h.post_transfer(0, VICTIM_A, VICTIM_B, WOP_SEND, SMALL_BYTES, 1);
    h.a.ring_sq(VICTIM_A);
    wait_until_sent(VICTIM_B, 2, "the second SEND of the first victim");

    // WQEs fetched while read data is held, which land as the queue drains
    for (int unsigned v = 1; v < VICTIMS; v++) begin
      for (int unsigned w = 0; w < LATE_WQES; w++) begin
        h.post_transfer(0, VICTIM_A + v, VICTIM_B + v, (w % 2) ? WOP_WRITE : WOP_SEND,
                        SMALL_BYTES, 1);
      end
    end
    while (h.cycle + FETCH_LEAD > drain_at) begin
      @(posedge h.clk);
    end
    h.a.mem.set_backpressure(100, 100, 100, 0, 100);
    for (int unsigned v = 1; v < VICTIMS; v++) begin
      h.a.ring_sq(VICTIM_A + v);
    end
    // Each victim's WQEs land from the host a few cycles later than the
    // one before, counted from the refetch command that precedes its drop.
    for (int unsigned v = 1; v < VICTIMS; v++) begin
      while (!refetch_sent.exists(VICTIM_A + v - 1) && h.cycle < drain_at + 20_000) begin
        @(posedge h.clk);
      end
      repeat (v - 1) @(posedge h.clk);
      beats_before = h.a.mem.read_beats;
      h.a.mem.set_backpressure(100, 100, 100, 100, 100);
      while (h.a.mem.read_beats < beats_before + LATE_WQES && h.cycle < drain_at + 20_000) begin
        @(posedge h.clk);
      end
      h.a.mem.set_backpressure(100, 100, 100, 0, 100);
    end
    h.a.mem.set_backpressure(100, 100, 100, 100, 100);

    // everything answered from here on
    repeat (4000) @(posedge h.clk);
    // held frames go a QP at a time, so the receive path is not flooded
    h.link.b_to_a.set_lossless();
    for (int unsigned v = 0; v < VICTIMS; v++) begin
      void'(let_through(VICTIM_A + v));
      repeat (RELEASE_GAP) @(posedge h.clk);
    end
    void'(let_through(STALL_A));
    for (int unsigned q = 0; q < FILL_QPS; q++) begin
      void'(let_through(FILL_A + q));
      repeat (RELEASE_GAP) @(posedge h.clk);
    end
    h.wait_quiet(1_000_000);
    $display("top_release_window: %0d releases and %0d refetches in all", releases, refetches);
    $display("top_release_window: %0d ranges reached reliability inside the refetch window, %0d WQEs were announced before a park and taken after the refetch",
             late_ranges, late_announcements);
    if (late_ranges == 0) begin
      h.fail("no range reached reliability between a refetch and the release's drop");
    end
    if (late_announcements == 0) begin
      h.fail("no WQE announced before a park reached the scheduler after the refetch");
    end

    h.finish();
  end

endmodule
