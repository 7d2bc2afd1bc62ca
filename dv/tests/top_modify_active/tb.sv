// ----------------------------------------------------------------------------
// tb.sv
// Path change by QP_MODIFY under eviction pressure
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned PAIRS   = 12;
  localparam int unsigned SETS    = 256;
  localparam int unsigned ROUNDS  = 6;
  localparam int unsigned QPN_A   = 3 + SETS * PAIRS;
  localparam int unsigned QPN_B   = 3000;

  dn_harness h ();

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    dn_qp_config moved;

    h.test_name      = "top_modify_active";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_modify_active");
    h.a.mem.set_latency(40, 500, 100);
    h.a.mem.set_backpressure(40, 40, 100, 100, 60);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    // eviction pressure: A's QPs share set 3 with the modified QP
    for (int unsigned i = 0; i < PAIRS; i++) begin
      cfg_a = h.pair_config(PMTU_2048, 1'b0, 24'(i * 11), 24'(i * 13), 1);
      cfg_b = h.pair_config(PMTU_2048, 1'b0, 24'(i * 13), 24'(i * 11), 1);
      h.connect(3 + SETS * i, 1100 + i, cfg_a, cfg_b);
    end

    // the modified QP stops in RTR on A
    cfg_a = h.pair_config(PMTU_1024, 1'b1, 24'h00_4000, 24'h00_7000, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b1, 24'h00_7000, 24'h00_4000, 1);
    h.connect(QPN_A, QPN_B, cfg_a, cfg_b, QPS_RTR);
    h.b.modify_qp(QPN_B, QPS_RTS, 1'b1, cfg_b.sq_psn, 1'b0, 0);

    for (int unsigned r = 0; r < ROUNDS; r++) begin
      for (int unsigned i = 0; i < PAIRS; i++) begin
        h.post_random(0, 3 + SETS * i, 1100 + i, 1'b0, 4000);
        h.a.ring_sq(3 + SETS * i);
      end

      // mid-traffic: new path in host memory, then RTR to RTS
      if (r == 1) begin
        moved            = cfg_a.copy();
        moved.dqpn       = QPN_B;
        moved.dmac       = h.b.model.cfg.mac;
        moved.dip        = h.b.model.cfg.ipv6;
        moved.hop_limit  = 8'd17;
        moved.tclass     = 8'h2e;
        moved.udp_sport  = 16'hd00d;
        h.a.change_connection(QPN_A, moved, QPS_RTS);
      end
      if (r >= 1) begin
        h.post_random(0, QPN_A, QPN_B, 1'b0, 5000);
        h.post_random(1, QPN_B, QPN_A, 1'b0, 5000);
        h.a.ring_sq(QPN_A);
        h.b.ring_sq(QPN_B);
      end
      repeat (h.random.range(200, 3000)) @(posedge h.clk);
    end

    h.wait_quiet(2_500_000);
    h.check_counters();
    h.finish();
  end

endmodule
