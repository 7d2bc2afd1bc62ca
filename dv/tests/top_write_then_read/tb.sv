// ----------------------------------------------------------------------------
// tb.sv
// WRITE then READ of one buffer with slow host writes
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned ROUNDS = 12;

  dn_harness h ();

  function automatic dn_send_wqe_t work(bit [7:0] op, dn_model_region local_region,
                                       longint unsigned length, dn_model_region remote_region,
                                       longint unsigned remote_offset);
    dn_send_wqe_t wqe;
    wqe         = '{default: 0};
    wqe.op      = op;
    wqe.flags   = 8'h01;
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(local_region, 0, length);
    wqe.raddr   = remote_region.base_va + remote_offset;
    wqe.rkey    = remote_region.key();
    return wqe;
  endfunction

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  source;
    dn_model_region  landing;
    dn_model_region  buffer;
    dn_model_region  counter;
    dn_model_region  result;
    dn_send_wqe_t    wqe;
    longint unsigned lengths[ROUNDS];

    h.test_name      = "top_write_then_read";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.open_captures("top_write_then_read");

    // B's slow host writes hold its RX cells, so its per-QP cap may drop
    // requests that A then resends (specification, section 10.4).
    h.set_lossy();

    // B's host writes are slow and its reads fast, so a READ could overtake
    h.b.mem.set_latency(10, 900, 200);
    h.b.mem.set_backpressure(20, 25, 100, 100, 60);
    h.a.mem.set_latency(30, 30, 10);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    for (int unsigned p = 0; p < 2; p++) begin
      cfg_a = h.pair_config(PMTU_2048, p, 24'(1000 + p), 24'(50 + p), 1);
      cfg_b = h.pair_config(PMTU_2048, p, 24'(50 + p), 24'(1000 + p), 1);
      h.connect(20 + p, 520 + p, cfg_a, cfg_b);
    end

    // WRITE then READ of the same bytes, back to back on one QP
    lengths = '{1, 64, 129, 2048, 2049, 4096, 7000, 12000, 300, 8192, 16, 5000};
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      source  = h.a.create_region(lengths[r], (r % 2) ? PAGE_4K - 3 : 0);
      landing = h.a.create_region(lengths[r]);
      buffer  = h.b.create_region(lengths[r] + 256, (r % 3) ? PAGE_4K - 100 : 0);
      h.fill_region(0, source);
      h.fill_region(1, buffer);
      h.a.post_send(20, work(WOP_WRITE, source, lengths[r], buffer, 0));
      h.a.post_send(20, work(WOP_READ, landing, lengths[r], buffer, 0));
    end

    // FETCH_ADDs to one address from one QP, then from both
    counter = h.b.create_region(64);
    h.fill_region(1, counter);
    for (int unsigned k = 0; k < 8; k++) begin
      result           = h.a.create_region(8);
      wqe              = work(WOP_FETCH_ADD, result, 8, counter, 8);
      wqe.swap_add     = 64'(k * 3 + 1);
      h.a.post_send((k < 4 || k % 2 == 0) ? 20 : 21, wqe);
    end

    h.a.ring_sq(20);
    h.a.ring_sq(21);
    h.wait_quiet(1_500_000);
    h.check_counters();
    h.finish();
  end

endmodule
