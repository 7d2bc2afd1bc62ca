// ----------------------------------------------------------------------------
// tb.sv
// Atomics to one counter, some parked behind their QP's WRITE
// ----------------------------------------------------------------------------
// QP 0 on A puts a four-packet WRITE through a cold key of B ahead of each
// FETCH_ADD, so the atomic waits in its QP's park list on B while the WRITE's
// key and translation are read. The other QPs send their FETCH_ADDs to the
// same counter a little later, so B commits them after QP 0's atomic and
// their key checks finish first. Every atomic adds its own bit, and the
// model executes the atomics in B's commit order (specification, section
// 10.3).
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     QPS          = 4;
  localparam int unsigned     ROUNDS       = 8;
  localparam int unsigned     QP_A         = 190;
  localparam int unsigned     QP_B         = 790;
  localparam int unsigned     HOST_LATENCY = 300;
  localparam int unsigned     MPT_PER_LINE = 4;
  localparam int unsigned     MTT_PER_LINE = 16;
  localparam longint unsigned WRITE_BYTES  = 4096;
  localparam int unsigned     LATER_CYCLES = 500;
  localparam int unsigned     ROUND_CYCLES = 2500;

  dn_harness h ();

  dn_model_region counter;

  // A region of B whose MPT entry and translations share no line with
  // another region, so its first check misses in both caches.
  function automatic dn_model_region fresh_region(longint unsigned length);
    dn_model_region region;
    h.b.mpt_next = (h.b.mpt_next + MPT_PER_LINE - 1) / MPT_PER_LINE * MPT_PER_LINE;
    h.b.mtt_next = (h.b.mtt_next + MTT_PER_LINE - 1) / MTT_PER_LINE * MTT_PER_LINE;
    region       = h.b.create_region(length);
    h.b.mpt_next = (h.b.mpt_next + MPT_PER_LINE - 1) / MPT_PER_LINE * MPT_PER_LINE;
    h.b.mtt_next = (h.b.mtt_next + MTT_PER_LINE - 1) / MTT_PER_LINE * MTT_PER_LINE;
    h.fill_region(1, region);
    return region;
  endfunction

  function automatic dn_send_wqe_t fetch_add(dn_model_region result, int unsigned slot,
                                             bit [63:0] add);
    return h.fetch_add_wqe(result, slot, counter.base_va + 16, counter.key(), add);
  endfunction

  function automatic dn_send_wqe_t cold_write(dn_model_region source);
    dn_send_wqe_t   wqe;
    dn_model_region target;
    target      = fresh_region(WRITE_BYTES);
    wqe         = '{default: 0};
    wqe.op      = WOP_WRITE;
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(source, 0, WRITE_BYTES);
    wqe.raddr   = target.base_va;
    wqe.rkey    = target.key();
    return wqe;
  endfunction

  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    dn_model_region results[QPS];
    dn_model_region source;
    dn_bytes_t      zeros;
    bit [63:0]      value;
    bit [63:0]      total;

    h.test_name      = "top_atomic_parked_commit";
    h.watchdog_limit = 1_500_000;
    h.seed_from_simulator();
    h.open_captures("top_atomic_parked_commit");
    h.a.mem.set_latency(100, 100, 0);
    h.b.mem.set_latency(HOST_LATENCY, 100, 0);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    for (int unsigned q = 0; q < QPS; q++) begin
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(q * 5000 + 11), 24'(q * 31), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(q * 31), 24'(q * 5000 + 11), 1);
      h.connect(QP_A + q, QP_B + q, cfg_a, cfg_b);
    end

    // the counter starts at zero, and its key is warm after the first atomic
    counter = h.b.create_region(64);
    for (int i = 0; i < 64; i++) begin
      zeros.push_back(8'h00);
    end
    h.b.write_virtual(counter.key(), counter.base_va, zeros);
    for (int unsigned q = 0; q < QPS; q++) begin
      results[q] = h.a.create_region(8 * ROUNDS);
      h.fill_region(0, results[q]);
    end
    source = h.a.create_region(WRITE_BYTES);
    h.fill_region(0, source);

    // atomic of round r on QP q adds bit q + QPS r
    total = 0;
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      value  = 64'h1 << (QPS * r);
      total |= value;
      h.a.post_send(QP_A, cold_write(source));
      h.a.post_send(QP_A, fetch_add(results[0], r, value));
      h.a.ring_sq(QP_A);
      repeat (LATER_CYCLES) @(posedge h.clk);
      for (int unsigned q = 1; q < QPS; q++) begin
        value  = 64'h1 << (q + QPS * r);
        total |= value;
        h.a.post_send(QP_A + q, fetch_add(results[q], r, value));
        h.a.ring_sq(QP_A + q);
      end
      repeat (ROUND_CYCLES) @(posedge h.clk);
    end
    h.wait_quiet(600_000);

    value = h.b.mem.read64(counter.pages[0] + 16);
    $display("top_atomic_parked_commit: counter reads %016x, expected %016x", value, total);
    if (value != total) begin
      h.board.mismatch($sformatf("counter on B reads %016x, expected %016x", value, total));
    end
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      for (int unsigned q = 0; q < QPS; q++) begin
        $display("top_atomic_parked_commit: round %0d QP %0d saw %016x", r, QP_A + q,
                 h.a.mem.read64(results[q].pages[0] + 8 * r));
      end
    end

    h.check_counters();
    h.finish();
  end

endmodule
