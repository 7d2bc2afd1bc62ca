// ----------------------------------------------------------------------------
// tb.sv
// Sixteen READs outstanding on each of 64 QPs
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned QPS   = 64;
  localparam int unsigned READS = 16;

  dn_harness h ();

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;

    h.test_name      = "top_read_depth";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_read_depth");
    h.a.mem.set_latency(100, 100, 30);
    h.b.mem.set_latency(400, 100, 30);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    for (int unsigned q = 0; q < QPS; q++) begin
      cfg_a = h.pair_config(3'(PMTU_1024 + q % 3), 1'b0, 24'(q * 64), 24'(q), 1);
      cfg_b = h.pair_config(3'(PMTU_1024 + q % 3), 1'b0, 24'(q), 24'(q * 64), 1);
      h.connect(200 + q, 900 + q, cfg_a, cfg_b);
    end

    // every READ posted before any doorbell, so all are outstanding at once
    for (int unsigned k = 0; k < READS; k++) begin
      for (int unsigned q = 0; q < QPS; q++) begin
        h.post_transfer(0, 200 + q, 900 + q, WOP_READ, 256 + 97 * k + q, 1);
      end
    end
    for (int unsigned q = 0; q < QPS; q++) begin
      h.a.ring_sq(200 + q);
    end

    h.wait_quiet(2_500_000);
    h.check_counters();
    h.finish();
  end

endmodule
