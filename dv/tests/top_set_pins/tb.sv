// ----------------------------------------------------------------------------
// tb.sv
// Small QP sharing a context set with long transfers
// ----------------------------------------------------------------------------
// Four QPs of one context cache set on A hold their lines for long WRITEs
// while a fifth QP of the same set sends 64-byte SENDs. The small QP must
// get its own pin, so every small SEND leaves and completes while the long
// WRITEs are still being sent. B's QPs share one set in the same way.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     SETS        = 256;
  localparam int unsigned     BIG_QPS     = 4;
  localparam int unsigned     BIG_A       = 37;
  localparam int unsigned     BIG_B       = 91;
  localparam longint unsigned BIG_BYTES   = 196608;
  localparam int unsigned     SMALL_SENDS = 16;
  localparam int unsigned     GAP_CYCLES  = 400;

  dn_harness h ();

  function automatic int unsigned set_qpn_a(int unsigned n);
    return BIG_A + SETS * n;
  endfunction

  function automatic int unsigned set_qpn_b(int unsigned n);
    return BIG_B + SETS * n;
  endfunction

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    int unsigned     small_a;
    int unsigned     small_b;
    int unsigned     small_frames;
    longint unsigned last_small;
    longint unsigned last_big;

    h.test_name      = "top_set_pins";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.open_captures("top_set_pins");
    h.a.mem.set_latency(300, 200, 60);
    h.b.mem.set_latency(200, 300, 60);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    for (int unsigned n = 0; n <= BIG_QPS; n++) begin
      cfg_a = h.pair_config(PMTU_4096, n % 2, 24'(n * 1111), 24'(n * 29), 1);
      cfg_b = h.pair_config(PMTU_4096, n % 2, 24'(n * 29), 24'(n * 1111), 1);
      cfg_a.class_id = 3'(n % 2);
      h.connect(set_qpn_a(n), set_qpn_b(n), cfg_a, cfg_b);
    end
    small_a = set_qpn_a(BIG_QPS);
    small_b = set_qpn_b(BIG_QPS);

    // long WRITEs on four QPs of the set
    for (int unsigned n = 0; n < BIG_QPS; n++) begin
      h.post_transfer(0, set_qpn_a(n), set_qpn_b(n), WOP_WRITE, BIG_BYTES, 2);
      h.a.ring_sq(set_qpn_a(n));
    end
    h.meter_log = 1'b1;
    repeat (2000) @(posedge h.clk);

    // small SENDs on the fifth, one at a time
    for (int unsigned s = 0; s < SMALL_SENDS; s++) begin
      h.post_transfer(0, small_a, small_b, WOP_SEND, 64, 1);
      h.a.ring_sq(small_a);
      repeat (GAP_CYCLES) @(posedge h.clk);
      h.drain_cqs();
    end
    h.wait_quiet(1_500_000);

    // every small SEND left before the long WRITEs ended
    small_frames = 0;
    last_small   = 0;
    last_big     = 0;
    foreach (h.a_frame_starts[i]) begin
      if (h.a_frame_starts[i].dqpn == small_b) begin
        small_frames++;
        last_small = h.a_frame_starts[i].cycle;
      end else begin
        last_big = h.a_frame_starts[i].cycle;
      end
    end
    $display("top_set_pins: %0d small SENDs, the last at cycle %0d, long WRITEs until cycle %0d",
             small_frames, last_small, last_big);
    if (small_frames != SMALL_SENDS) begin
      $error("top_set_pins: %0d small SENDs seen, expected %0d", small_frames, SMALL_SENDS);
    end
    if (last_small >= last_big) begin
      $error("top_set_pins: the small QP finished at cycle %0d, after the long WRITEs at %0d",
             last_small, last_big);
    end

    h.check_counters();
    h.finish();
  end

endmodule
