// ----------------------------------------------------------------------------
// tb.sv
// SEND, WRITE and READ over every MTU and address family
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned PAIRS          = 18;
  localparam int unsigned RANDOM_PER_QP  = 12;

  dn_harness h ();

  int unsigned qpn_a[PAIRS];
  int unsigned qpn_b[PAIRS];

  // Every opcode at the lengths around the path MTU, with one to four SGEs
  // and buffers crossing 4 KB and 2 MB pages.
  task automatic directed(int unsigned pair, int unsigned mtu);
    longint unsigned lengths[$];
    bit [7:0]        ops[$];
    int unsigned     n;
    lengths = '{0, 1, 3, mtu - 1, mtu, mtu + 1, 3 * mtu + 5};
    ops     = '{WOP_SEND, WOP_SEND_IMM, WOP_WRITE, WOP_WRITE_IMM, WOP_READ};
    n       = 0;
    foreach (ops[o]) begin
      foreach (lengths[l]) begin
        h.post_transfer(0, qpn_a[pair], qpn_b[pair], ops[o], lengths[l], 1 + n % 4,
                        (n % 3 == 0) ? PAGE_4K - 5 - n : 0, 1'b0, 1'b1, n % 5 == 0);
        n++;
      end
    end
    h.post_transfer(0, qpn_a[pair], qpn_b[pair], WOP_WRITE, 2 * mtu + 300, 2, PAGE_2M - 700,
                    1'b1);
    h.post_transfer(0, qpn_a[pair], qpn_b[pair], WOP_READ, 2 * mtu + 300, 3, PAGE_2M - 900,
                    1'b1);
    h.post_transfer(1, qpn_b[pair], qpn_a[pair], WOP_SEND, 2 * mtu + 300, 4, PAGE_2M - 100,
                    1'b1);
  endtask

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    int unsigned order[$];
    bit [23:0]   psn_a;
    bit [23:0]   psn_b;

    h.test_name      = "top_send_write_read";
    h.watchdog_limit = 4_000_000;
    h.seed_from_simulator();
    h.open_captures("top_send_write_read");

    // host and MAC backpressure, reordering and latency
    h.a.mem.set_latency(60, 40, 40);
    h.b.mem.set_latency(90, 30, 60);
    h.a.mem.set_ordering(1'b1, 1'b1);
    h.b.mem.set_ordering(1'b1, 1'b1);
    h.a.mem.set_backpressure(85, 80, 85, 85, 90);
    h.b.mem.set_backpressure(80, 85, 80, 90, 85);
    h.link.set_latency(24);
    h.link.a_to_b.sink.set_backpressure_random(85);
    h.link.b_to_a.sink.set_backpressure_burst(4, 40, 1, 12);
    h.link.a_to_b.source.set_bubbles(5);
    h.link.b_to_a.source.set_gap(0, 3);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    h.a.create_cq(2, 12);
    h.b.create_cq(2, 12);

    // pairs spread over context sets, every MTU and both IP versions, PSNs
    // near the wrap on some
    for (int unsigned i = 0; i < PAIRS; i++) begin
      qpn_a[i] = 10 + 97 * i;
      qpn_b[i] = 2000 + 131 * i;
      psn_a    = (i % 5 == 2) ? 24'hff_ffe0 : 24'(h.random.next64());
      psn_b    = (i % 5 == 4) ? 24'hff_fff8 : 24'(h.random.next64());
      cfg_a    = h.pair_config(3'(PMTU_1024 + i % 3), (i / 3) % 2, psn_a, psn_b, 1 + i % 2);
      cfg_b    = h.pair_config(3'(PMTU_1024 + i % 3), (i / 3) % 2, psn_b, psn_a, 1 + i % 2);
      h.connect(qpn_a[i], qpn_b[i], cfg_a, cfg_b);
    end

    for (int unsigned i = 0; i < 6; i++) begin
      directed(i, pmtu_bytes(3'(PMTU_1024 + i % 3)));
    end
    for (int unsigned w = 0; w < RANDOM_PER_QP; w++) begin
      for (int unsigned i = 0; i < PAIRS; i++) begin
        h.post_random(0, qpn_a[i], qpn_b[i]);
        h.post_random(1, qpn_b[i], qpn_a[i]);
      end
    end

    // doorbells in a random order, all QPs at once
    for (int unsigned i = 0; i < 2 * PAIRS; i++) begin
      order.push_back(i);
    end
    order.shuffle();
    foreach (order[k]) begin
      if (order[k] < PAIRS) begin
        h.a.ring_sq(qpn_a[order[k]]);
      end else begin
        h.b.ring_sq(qpn_b[order[k] - PAIRS]);
      end
    end

    h.wait_quiet(3_000_000);
    h.check_counters();
    h.finish();
  end

endmodule
