// ----------------------------------------------------------------------------
// tb.sv
// Atomics to one counter with key checks finishing out of order
// ----------------------------------------------------------------------------
// Four QPs on A post FETCH_ADDs to one 8-byte counter on B, each through its
// own rkey for the counter's page. The keys of QPs 0 and 2 are fresh for
// every atomic, so B's key checks of those miss to the host, while QPs 1
// and 3 keep one key each, which misses only on its first use. The checks
// therefore finish in another order than the requests arrive. Every atomic
// adds its own bit, so each original value names exactly the atomics that
// ran before it. QP_CREATE loads every context, so B's commit order is the
// order in which the requests reach it, and the model executes them in that
// order.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned QPS          = 4;
  localparam int unsigned PER_QP       = 6;
  localparam int unsigned QP_A         = 150;
  localparam int unsigned QP_B         = 750;
  localparam int unsigned HOST_LATENCY = 300;
  localparam int unsigned MPT_PER_LINE = 4;
  localparam int unsigned MTT_PER_LINE = 16;

  dn_harness h ();

  dn_model_region counter;

  // Another key of the counter's region, with its MPT entry and translation
  // on lines of their own, so its first check misses in both caches.
  function automatic dn_model_region alias_key();
    dn_model_region region;
    h.b.mpt_next    = (h.b.mpt_next + MPT_PER_LINE - 1) / MPT_PER_LINE * MPT_PER_LINE;
    h.b.mtt_next    = (h.b.mtt_next + MTT_PER_LINE - 1) / MTT_PER_LINE * MTT_PER_LINE;
    region          = new();
    region.index    = h.b.mpt_next;
    region.tag      = 8'(region.index * 37 + 5);
    region.base_va  = counter.base_va;
    region.length   = counter.length;
    region.access   = counter.access;
    region.page_2m  = counter.page_2m;
    region.pd       = counter.pd;
    region.mtt_base = h.b.mtt_next;
    region.pages    = counter.pages;
    foreach (region.pages[i]) begin
      h.b.mem.write64(h.b.MTT_BASE + MTT_BYTES * (region.mtt_base + i), region.pages[i] | 64'h1);
    end
    h.b.mem.write_bytes(h.b.MPT_BASE + MPT_BYTES * region.index, region.mpt_bytes());
    h.b.model.add_region(region);
    h.b.mpt_next += MPT_PER_LINE;
    h.b.mtt_next += MTT_PER_LINE;
    return region;
  endfunction

  function automatic dn_send_wqe_t fetch_add(dn_model_region result, int unsigned slot,
                                             dn_model_region key, bit [63:0] add);
    return h.fetch_add_wqe(result, slot, counter.base_va + 8, key.key(), add);
  endfunction

  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    dn_model_region reused_key[QPS];
    dn_model_region results[QPS];
    dn_bytes_t      zeros;
    bit [63:0]      value;
    bit [63:0]      total;

    h.test_name      = "top_atomic_commit_order";
    h.watchdog_limit = 1_000_000;
    h.seed_from_simulator();
    h.open_captures("top_atomic_commit_order");
    h.a.mem.set_latency(100, 100, 0);
    h.b.mem.set_latency(HOST_LATENCY, 100, 0);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    for (int unsigned q = 0; q < QPS; q++) begin
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(q * 9000 + 7), 24'(q * 17), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(q * 17), 24'(q * 9000 + 7), 1);
      h.connect(QP_A + q, QP_B + q, cfg_a, cfg_b);
    end

    // the counter starts at zero
    counter = h.b.create_region(64);
    for (int i = 0; i < 64; i++) begin
      zeros.push_back(8'h00);
    end
    h.b.write_virtual(counter.key(), counter.base_va, zeros);
    for (int unsigned q = 0; q < QPS; q++) begin
      reused_key[q] = alias_key();
      results[q]  = h.a.create_region(8 * PER_QP);
      h.fill_region(0, results[q]);
    end

    // atomic k of QP q adds bit q + QPS k
    total = 0;
    for (int unsigned k = 0; k < PER_QP; k++) begin
      for (int unsigned q = 0; q < QPS; q++) begin
        value  = 64'h1 << (q + QPS * k);
        total |= value;
        h.a.post_send(QP_A + q, fetch_add(results[q], k, (q % 2 == 0) ? alias_key() : reused_key[q],
                                          value));
      end
    end
    for (int unsigned q = 0; q < QPS; q++) begin
      h.a.ring_sq(QP_A + q);
    end
    h.wait_quiet(400_000);

    // every atomic ran once
    value = h.b.mem.read64(counter.pages[0] + 8);
    $display("top_atomic_commit_order: counter reads %016x, expected %016x", value, total);
    if (value != total) begin
      h.board.mismatch($sformatf("counter on B reads %016x, expected %016x", value, total));
    end
    for (int unsigned q = 0; q < QPS; q++) begin
      for (int unsigned k = 0; k < PER_QP; k++) begin
        $display("top_atomic_commit_order: QP %0d atomic %0d saw %016x", QP_A + q, k,
                 h.a.mem.read64(results[q].pages[0] + 8 * k));
      end
    end

    h.check_counters();
    h.finish();
  end

endmodule
