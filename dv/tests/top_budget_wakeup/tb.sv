// ----------------------------------------------------------------------------
// tb.sv
// Deep send queues held to one to three WQE slots
// ----------------------------------------------------------------------------
// Each QP is rung once for its whole backlog and fetches more than its slot
// budget allows, so it is parked on its budget again and again. Only slot
// frees can wake it, and every WQE must still complete.
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned QPS          = 8;
  localparam int unsigned WQES_PER_QP  = 40;
  localparam int unsigned ROUNDS       = 2;

  dn_harness h ();

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;

    h.test_name      = "top_budget_wakeup";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_budget_wakeup");

    // jittery hosts, so slots retire at varying times against the fetches
    h.a.mem.set_latency(120, 200, 150);
    h.a.mem.set_ordering(1'b1, 1'b1);
    h.b.mem.set_latency(60, 300, 100);
    h.link.a_to_b.sink.set_backpressure_random(70);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    // budgets 1 to 3 under prefetch depths of 4 to 15
    for (int unsigned q = 0; q < QPS; q++) begin
      cfg_a = h.pair_config(3'(PMTU_1024 + q % 3), q % 2, 24'(q * 911), 24'(q * 37), 1);
      cfg_b = h.pair_config(3'(PMTU_1024 + q % 3), q % 2, 24'(q * 37), 24'(q * 911), 1);
      cfg_a.slot_budget = 8'(1 + q % 3);
      cfg_a.prefetch    = 4'(4 + (q * 5) % 12);
      cfg_a.class_id    = 3'(q % 2);
      cfg_b.slot_budget = 8'd1;
      h.connect(40 + q, 640 + q, cfg_a, cfg_b);
    end

    // one doorbell per QP per round, covering the whole backlog
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      for (int unsigned w = 0; w < WQES_PER_QP; w++) begin
        for (int unsigned q = 0; q < QPS; q++) begin
          h.post_random(0, 40 + q, 640 + q, 1'b0, 2500);
        end
      end
      for (int unsigned q = 0; q < QPS; q++) begin
        h.a.ring_sq(40 + q);
      end
      h.wait_quiet(1_000_000);
    end

    h.check_counters();
    h.finish();
  end

endmodule
