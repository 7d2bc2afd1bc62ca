// ----------------------------------------------------------------------------
// tb.sv
// READs both ways on QPs colliding in one set
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned PAIRS = 8;
  localparam int unsigned READS = 8;
  localparam int unsigned SETS  = 256;

  dn_harness h ();

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;

    h.test_name      = "top_set_collide";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.open_captures("top_set_collide");
    h.a.mem.set_latency(200, 100, 50);
    h.b.mem.set_latency(200, 100, 50);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    // every QP on both sides is in set 7
    for (int unsigned i = 0; i < PAIRS; i++) begin
      cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'(i * 100), 24'(i * 200), 1);
      cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'(i * 200), 24'(i * 100), 1);
      h.connect(7 + SETS * i, 7 + SETS * (i + PAIRS), cfg_a, cfg_b);
    end
    for (int unsigned k = 0; k < READS; k++) begin
      for (int unsigned i = 0; i < PAIRS; i++) begin
        h.post_transfer(0, 7 + SETS * i, 7 + SETS * (i + PAIRS), WOP_READ, 6000 + 512 * k, 2);
        h.post_transfer(1, 7 + SETS * (i + PAIRS), 7 + SETS * i, WOP_READ, 9000 - 512 * k, 3);
      end
    end
    for (int unsigned i = 0; i < PAIRS; i++) begin
      h.a.ring_sq(7 + SETS * i);
      h.b.ring_sq(7 + SETS * (i + PAIRS));
    end

    h.wait_quiet(1_500_000);
    h.check_counters();
    h.finish();
  end

endmodule
