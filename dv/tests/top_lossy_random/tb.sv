// ----------------------------------------------------------------------------
// tb.sv
// Random traffic both ways over a link that loses frames
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     PAIRS          = 6;
  localparam int unsigned     PHASES         = 3;
  localparam int unsigned     WQES_PER_PHASE = 8;
  localparam longint unsigned LONGEST        = 5000;
  localparam int unsigned     TICK_CYCLES    = 64;
  localparam bit [4:0]        TIMEOUT_CODE   = 5'd6;
  localparam int unsigned     LINK_CYCLES    = 60;
  localparam int unsigned     CNT_RX_ICRC    = 2;
  localparam int unsigned     CNT_RX_PARK    = 6;
  localparam int unsigned     CNT_SEQ_NAK    = 8;
  localparam int unsigned     CNT_RETRANSMIT = 10;
  localparam int unsigned     CNT_TIMEOUT    = 11;

  // drop, reorder and corrupt rates of each phase, in parts per thousand
  localparam int unsigned     DROP[PHASES]    = '{5, 20, 50};
  localparam int unsigned     REORDER[PHASES] = '{5, 10, 20};
  localparam int unsigned     CORRUPT[PHASES] = '{5, 10, 20};

  dn_harness h ();

  int unsigned qpn_a[PAIRS];
  int unsigned qpn_b[PAIRS];
  int unsigned posted[2][int unsigned];

  // One signaled WQE of a random kind from side's qpn
  task automatic post_one(int side, int unsigned qpn, int unsigned peer_qpn);
    bit [7:0]        op;
    int unsigned     kind;
    longint unsigned length;
    longint unsigned offset;
    kind   = h.random.below(100);
    length = h.random.percent(8) ? 0 : h.random.range(1, int'(LONGEST));
    offset = h.random.percent(30) ? PAGE_4K - h.random.range(1, 200) : 0;
    if (kind < 15) begin
      op = WOP_SEND;
    end else if (kind < 30) begin
      op = WOP_SEND_IMM;
    end else if (kind < 45) begin
      op = WOP_WRITE_IMM;
    end else if (kind < 65) begin
      op = WOP_WRITE;
    end else if (kind < 85) begin
      op = WOP_READ;
    end else begin
      op = h.random.percent(50) ? WOP_FETCH_ADD : WOP_CMP_SWAP;
    end
    h.post_transfer(side, qpn, peer_qpn, op, length, h.random.range(1, 4), offset, 1'b0, 1'b1,
                    h.random.percent(20));
    posted[side][qpn]++;
  endtask

  task automatic report_counters(string when);
    bit [31:0] values[5];
    int unsigned indices[5];
    indices = '{CNT_RX_ICRC, CNT_RX_PARK, CNT_SEQ_NAK, CNT_RETRANSMIT, CNT_TIMEOUT};
    for (int side = 0; side < 2; side++) begin
      for (int n = 0; n < 5; n++) begin
        if (side) begin
          h.b.read_counter(indices[n], values[n]);
        end else begin
          h.a.read_counter(indices[n], values[n]);
        end
      end
      $display("top_lossy_random: %s %s: ICRC drops %0d, RX room drops %0d, sequence NAKs %0d, rewinds %0d, timeouts %0d",
               when, side ? "B" : "A", values[0], values[1], values[2], values[3], values[4]);
    end
  endtask

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    bit [23:0]   psn_a;
    bit [23:0]   psn_b;
    dn_model_qp  qp;

    h.test_name      = "top_lossy_random";
    h.watchdog_limit = 2_500_000;
    h.seed_from_simulator();
    h.open_captures("top_lossy_random");
    h.a.mem.set_latency(80, 60, 40);
    h.b.mem.set_latency(80, 60, 40);
    h.a.mem.set_ordering(1'b1, 1'b1);
    h.b.mem.set_ordering(1'b1, 1'b1);
    h.set_lossy();
    h.link.set_latency(LINK_CYCLES);
    h.a.model.cfg.timer_tick = TICK_CYCLES;
    h.b.model.cfg.timer_tick = TICK_CYCLES;

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    // every MTU and both IP versions, PSNs near the wrap on some
    for (int unsigned i = 0; i < PAIRS; i++) begin
      qpn_a[i] = 130 + 53 * i;
      qpn_b[i] = 1130 + 71 * i;
      psn_a    = (i % 3 == 1) ? 24'hff_ffe0 + 24'(i) : 24'(h.random.next64());
      psn_b    = (i % 3 == 2) ? 24'hff_fff0 - 24'(i) : 24'(h.random.next64());
      cfg_a    = h.pair_config(3'(PMTU_1024 + i % 3), i % 2, psn_a, psn_b, 1);
      cfg_b    = h.pair_config(3'(PMTU_1024 + i % 3), i % 2, psn_b, psn_a, 1);
      cfg_a.timeout = TIMEOUT_CODE;
      cfg_b.timeout = TIMEOUT_CODE;
      h.connect(qpn_a[i], qpn_b[i], cfg_a, cfg_b);
      posted[0][qpn_a[i]] = 0;
      posted[1][qpn_b[i]] = 0;
    end

    h.commit_on_answers();

    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      h.link.a_to_b.set_impairments(DROP[phase], REORDER[phase], 0, CORRUPT[phase]);
      h.link.b_to_a.set_impairments(DROP[phase], REORDER[phase], 0, CORRUPT[phase]);
      for (int unsigned w = 0; w < WQES_PER_PHASE; w++) begin
        for (int unsigned i = 0; i < PAIRS; i++) begin
          post_one(0, qpn_a[i], qpn_b[i]);
          post_one(1, qpn_b[i], qpn_a[i]);
        end
      end
      for (int unsigned i = 0; i < PAIRS; i++) begin
        h.a.ring_sq(qpn_a[i]);
        h.b.ring_sq(qpn_b[i]);
      end
      h.wait_quiet(600_000);
      $display("top_lossy_random: phase %0d at %0d/%0d/%0d per thousand done at cycle %0d",
               phase, DROP[phase], REORDER[phase], CORRUPT[phase], h.cycle);
      report_counters($sformatf("after phase %0d", phase));
    end
    h.link.set_lossless();

    // every WQE completed once, and nothing is left in flight
    for (int unsigned i = 0; i < PAIRS; i++) begin
      qp = h.a.model.qps[qpn_a[i]];
      if (qp.send_completions != posted[0][qpn_a[i]] || qp.state != QPS_RTS) begin
        $error("top_lossy_random: A QP %0d completed %0d of %0d WQEs, state %0d", qpn_a[i],
               qp.send_completions, posted[0][qpn_a[i]], qp.state);
      end
      qp = h.b.model.qps[qpn_b[i]];
      if (qp.send_completions != posted[1][qpn_b[i]] || qp.state != QPS_RTS) begin
        $error("top_lossy_random: B QP %0d completed %0d of %0d WQEs, state %0d", qpn_b[i],
               qp.send_completions, posted[1][qpn_b[i]], qp.state);
      end
    end
    h.finish();
  end

endmodule
