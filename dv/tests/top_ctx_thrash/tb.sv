// ----------------------------------------------------------------------------
// tb.sv
// Many QPs in one context set with slow host writes
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned PAIRS  = 24;
  localparam int unsigned ROUNDS = 8;
  localparam int unsigned SETS   = 256;

  dn_harness h ();

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;

    h.test_name      = "top_ctx_thrash";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_ctx_thrash");

    // write-backs land late on both sides
    h.a.mem.set_latency(40, 700, 200);
    h.b.mem.set_latency(40, 700, 200);
    h.a.mem.set_backpressure(30, 30, 100, 100, 50);
    h.b.mem.set_backpressure(30, 30, 100, 100, 50);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    // QPN modulo 256 is the set: A's QPs all in set 5, B's all in set 9
    for (int unsigned i = 0; i < PAIRS; i++) begin
      cfg_a = h.pair_config(3'(PMTU_1024 + i % 3), i % 2, 24'(h.random.next64()), 24'(i), 1);
      cfg_b = h.pair_config(3'(PMTU_1024 + i % 3), i % 2, 24'(i), cfg_a.sq_psn, 1);
      h.connect(5 + SETS * i, 9 + SETS * (i + 1), cfg_a, cfg_b);
    end

    // rounds of small work on every QP, so lines are evicted and refilled
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      for (int unsigned i = 0; i < PAIRS; i++) begin
        h.post_random(0, 5 + SETS * i, 9 + SETS * (i + 1), 1'b0, 3000);
        h.post_random(1, 9 + SETS * (i + 1), 5 + SETS * i, 1'b0, 3000);
      end
      for (int unsigned i = 0; i < PAIRS; i++) begin
        h.a.ring_sq(5 + SETS * i);
        h.b.ring_sq(9 + SETS * (i + 1));
      end
      repeat (h.random.range(500, 4000)) @(posedge h.clk);
    end

    h.wait_quiet(2_500_000);
    h.check_counters();
    h.finish();
  end

endmodule
