// ----------------------------------------------------------------------------
// tb.sv
// Atomics to one counter held behind cold-key WRITEs
// ----------------------------------------------------------------------------
// Six QPs on A post FETCH_ADDs to one 8-byte counter on B. Every other QP
// puts a WRITE through a fresh rkey of B ahead of each atomic, so the atomic
// waits for that WRITE's key and translation misses while the atomics of
// the other QPs arrive. Every atomic adds its own bit, so each original
// value names the atomics that ran before it. In the first phase the
// contexts stay loaded from QP_CREATE, so B commits the requests in arrival
// order, and the model executes the atomics in that order (specification,
// section 10.3). In the second phase, on six other QPs and a second
// counter, the QPs with WRITEs share a context set with eight QPs whose
// traffic pushes them out before every round, so their packets also wait
// for their contexts. The commit order is then not known at the ports, and
// the values must only show one atomic at a time, in PSN order per QP.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     QPS          = 6;
  localparam int unsigned     PER_QP       = 8;
  localparam int unsigned     QP_A         = 170;
  localparam int unsigned     QP_B         = 770;
  localparam int unsigned     HOST_LATENCY = 300;
  localparam int unsigned     MPT_PER_LINE = 4;
  localparam int unsigned     MTT_PER_LINE = 16;
  localparam longint unsigned WRITE_BYTES  = 2048;
  localparam int unsigned     ROUND_CYCLES = 1200;
  localparam int unsigned     LATER_CYCLES = 150;
  localparam int unsigned     PHASES       = 2;
  localparam int unsigned     SETS         = 256;
  localparam int unsigned     COLD_SET     = 77;
  localparam int unsigned     THRASH       = 8;
  localparam int unsigned     THRASH_A     = 400;
  localparam int unsigned     THRASH_CYCLES = 800;

  dn_harness h ();

  dn_model_region counter;
  int unsigned    qpn_a[PHASES][QPS];
  int unsigned    qpn_b[PHASES][QPS];

  function automatic int unsigned thrash_b(int unsigned t);
    return COLD_SET + SETS * (10 + t);
  endfunction

  // A region of B whose MPT entry and translations sit on lines of their
  // own, so its first check misses in both caches.
  function automatic dn_model_region cold_region(longint unsigned length);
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
    return h.fetch_add_wqe(result, slot, counter.base_va + 8, counter.key(), add);
  endfunction

  function automatic dn_send_wqe_t cold_write(dn_model_region source, int unsigned slot);
    dn_send_wqe_t   wqe;
    dn_model_region target;
    target       = cold_region(WRITE_BYTES);
    wqe          = '{default: 0};
    wqe.op       = WOP_WRITE;
    wqe.flags    = 8'h00;
    wqe.num_sge  = 1;
    wqe.sge0     = h.sge_of(source, WRITE_BYTES * slot, WRITE_BYTES);
    wqe.raddr    = target.base_va;
    wqe.rkey     = target.key();
    return wqe;
  endfunction

  // Each original value must hold exactly the bits of the atomics that ran
  // before it, so the values ordered by their bit count form one chain.
  function automatic void check_chain(dn_model_region results[QPS]);
    bit [63:0]   seen[$];
    bit [63:0]   added[$];
    bit [63:0]   value;
    int unsigned broken;
    for (int unsigned q = 0; q < QPS; q++) begin
      for (int unsigned k = 0; k < PER_QP; k++) begin
        seen.push_back(h.a.mem.read64(results[q].pages[0] + 8 * k));
        added.push_back(64'h1 << (q + QPS * k));
      end
    end
    broken = 0;
    for (int unsigned n = 0; n < seen.size(); n++) begin
      value = 0;
      for (int unsigned m = 0; m < seen.size(); m++) begin
        if ($countones(seen[m]) < $countones(seen[n])) begin
          value |= added[m];
        end
      end
      if (value != seen[n]) begin
        broken++;
      end
    end
    $display("top_atomic_parked_order: %0d of %0d original values break the chain of one-at-a-time atomics",
             broken, seen.size());
    if (broken != 0) begin
      h.fail("the atomics did not run one at a time, each on the previous result");
    end

    // each QP's atomics in PSN order
    broken = 0;
    for (int unsigned q = 0; q < QPS; q++) begin
      for (int unsigned k = 1; k < PER_QP; k++) begin
        if ((seen[q * PER_QP + k] & added[q * PER_QP + k - 1]) == 0) begin
          broken++;
        end
      end
    end
    $display("top_atomic_parked_order: %0d atomics ran ahead of the previous atomic of their QP",
             broken);
    if (broken != 0) begin
      h.fail("atomics of one QP did not run in PSN order");
    end
  endfunction

  // Reads of B's context lines of the second phase's QPs with WRITEs
  function automatic int unsigned context_loads();
    longint unsigned line;
    int unsigned     count;
    count = 0;
    for (int unsigned q = 0; q < QPS; q += 2) begin
      line = h.b.QPC_BASE + QPC_BYTES * qpn_b[1][q];
      foreach (h.b_host_reads[i]) begin
        if (line >= h.b_host_reads[i].address &&
            line < h.b_host_reads[i].address + 128 * h.b_host_reads[i].lines) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  // Small WRITEs on the QPs that share the cold set, so they take its ways
  task automatic thrash_set(dn_model_region source);
    dn_send_wqe_t   wqe;
    dn_model_region target;
    for (int unsigned t = 0; t < THRASH; t++) begin
      target      = h.b.create_region(256);
      wqe         = '{default: 0};
      wqe.op      = WOP_WRITE;
      wqe.num_sge = 1;
      wqe.flags   = 8'h01;
      wqe.sge0    = h.sge_of(source, 0, 256);
      wqe.raddr   = target.base_va;
      wqe.rkey    = target.key();
      h.a.post_send(THRASH_A + t, wqe);
      h.a.ring_sq(THRASH_A + t);
    end
    repeat (THRASH_CYCLES) @(posedge h.clk);
  endtask

  task automatic run_phase(int unsigned phase, dn_model_region thrash_source);
    dn_model_region results[QPS];
    dn_model_region sources[QPS];
    dn_bytes_t      zeros;
    bit [63:0]      value;
    bit [63:0]      total;

    // the counter starts at zero
    counter = h.b.create_region(64);
    for (int i = 0; i < 64; i++) begin
      zeros.push_back(8'h00);
    end
    h.b.write_virtual(counter.key(), counter.base_va, zeros);
    for (int unsigned q = 0; q < QPS; q++) begin
      results[q] = h.a.create_region(8 * PER_QP);
      sources[q] = h.a.create_region(WRITE_BYTES * PER_QP);
      h.fill_region(0, results[q]);
      h.fill_region(0, sources[q]);
    end

    // atomic k of QP q adds bit q + QPS k, behind a cold WRITE on even QPs
    // One round at a time, so the WRITEs waiting for their keys stay within
    // B's RX buffer and no request is dropped. The QPs without WRITEs are
    // rung later, so their atomics arrive while the others wait for keys.
    total = 0;
    for (int unsigned k = 0; k < PER_QP; k++) begin
      for (int unsigned q = 0; q < QPS; q++) begin
        value  = 64'h1 << (q + QPS * k);
        total |= value;
        if (q % 2 == 0) begin
          h.a.post_send(qpn_a[phase][q], cold_write(sources[q], k));
        end
        h.a.post_send(qpn_a[phase][q], fetch_add(results[q], k, value));
      end
      if (phase > 0) begin
        thrash_set(thrash_source);
      end
      for (int unsigned q = 0; q < QPS; q += 2) begin
        h.a.ring_sq(qpn_a[phase][q]);
      end
      repeat (LATER_CYCLES) @(posedge h.clk);
      for (int unsigned q = 1; q < QPS; q += 2) begin
        h.a.ring_sq(qpn_a[phase][q]);
      end
      repeat (ROUND_CYCLES) @(posedge h.clk);
    end
    h.wait_quiet(600_000);

    // every atomic ran once, one at a time
    value = h.b.mem.read64(counter.pages[0] + 8);
    $display("top_atomic_parked_order: phase %0d counter reads %016x, expected %016x", phase,
             value, total);
    if (value != total) begin
      h.fail($sformatf("counter on B reads %016x, expected %016x", value, total));
    end
    check_chain(results);
  endtask

  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    dn_model_region thrash_source;
    int unsigned    loads;

    h.test_name      = "top_atomic_parked_order";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.open_captures("top_atomic_parked_order");
    h.a.mem.set_latency(100, 100, 0);
    h.b.mem.set_latency(HOST_LATENCY, 100, 40);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);

    // QPs of both phases, the second with its WRITE QPs in the cold set
    for (int unsigned q = 0; q < QPS; q++) begin
      qpn_a[0][q] = QP_A + q;
      qpn_b[0][q] = QP_B + q;
      qpn_a[1][q] = QP_A + QPS + q;
      qpn_b[1][q] = (q % 2 == 0) ? COLD_SET + SETS * (q / 2 + 1) : QP_B + QPS + q;
    end
    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      for (int unsigned q = 0; q < QPS; q++) begin
        cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(q * 7000 + phase * 50 + 3), 24'(q * 23), 1);
        cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(q * 23), 24'(q * 7000 + phase * 50 + 3), 1);
        h.connect(qpn_a[phase][q], qpn_b[phase][q], cfg_a, cfg_b);
      end
    end
    for (int unsigned t = 0; t < THRASH; t++) begin
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(t * 300), 24'(t * 301), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(t * 301), 24'(t * 300), 1);
      h.connect(THRASH_A + t, thrash_b(t), cfg_a, cfg_b);
    end
    thrash_source = h.a.create_region(256);
    h.fill_region(0, thrash_source);

    run_phase(0, thrash_source);

    // B's commit order is not known once contexts are fetched
    h.b.model.atomic_order_free = 1'b1;
    h.meter_log                 = 1'b1;
    run_phase(1, thrash_source);
    h.meter_log                 = 1'b0;
    loads = context_loads();
    $display("top_atomic_parked_order: %0d context loads of the second phase's QPs with WRITEs",
             loads);
    if (loads == 0) begin
      h.fail("the QPs with WRITEs never lost their contexts, so the second phase did not run");
    end

    h.check_counters();
    h.finish();
  end

endmodule
