// ----------------------------------------------------------------------------
// tb.sv
// Other QPs' READ placement beside a cold-lkey burst
// ----------------------------------------------------------------------------
// Fifteen QPs on A keep two 16 KB READs each from B in flight. A sixteenth
// QP sends bursts of two 64 KB READs whose 1 KB responses land through four
// SGEs that start just before a page boundary, so a burst makes about 160
// placement pieces over 80 pages. Its lkey is dropped once the burst's
// requests have left, so the responses find the key and its translations
// cold on a slow host and their pieces wait in the placement pool. The other QPs' placement rate is measured
// before, during and after the bursts. The specification states no rate for
// this case, so the rates are reported, and the test fails only when a
// response of another QP, whose lkey and translation are cached, waits longer
// than the 108 cycles of the specification, section 10.4.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     WARM_QPS        = 15;
  localparam longint unsigned WARM_BYTES      = 16384;
  localparam bit [3:0]        WARM_DEPTH      = 4'd2;
  localparam int unsigned     BURST_READS     = 2;
  localparam longint unsigned SGE_BYTES       = 16384;
  localparam longint unsigned SGE_SPLIT       = 512;
  localparam int unsigned     SGE_PAGES       = 5;
  localparam int unsigned     COLD_SGES       = 4;
  localparam int unsigned     BACKLOG_LOW     = 4;
  localparam int unsigned     BACKLOG_HIGH    = 8;
  localparam int unsigned     SLOW_READ       = 1200;
  localparam int unsigned     HOST_LATENCY    = 400;
  localparam int unsigned     HOST_JITTER     = 40;
  localparam int unsigned     LINE_MILLIBYTES = 78125;
  localparam int unsigned     WARM_CYCLES     = 15_000;
  localparam int unsigned     WINDOW_CYCLES   = 40_000;
  localparam int unsigned     STEP_LIMIT      = 100_000;
  localparam longint unsigned WAIT_BOUND      = 108;
  localparam int unsigned     QPN_A           = 3100;
  localparam int unsigned     QPN_B           = 3600;
  localparam int unsigned     COLD_A          = QPN_A + WARM_QPS;
  localparam int unsigned     COLD_B          = QPN_B + WARM_QPS;
  localparam bit [3:0]        KEY_INVALIDATE  = 4'd4;

  dn_harness h ();

  dn_model_region  cold_source;
  dn_model_region  cold_landing;
  bit              cold_run    = 1'b0;
  bit              cold_busy   = 1'b0;
  int unsigned     cold_posted = 0;
  int unsigned     bursts      = 0;
  longint unsigned burst_spans[$];

  // waits of the warm QPs' responses, by phase
  bit              tracking    = 1'b0;
  int unsigned     phase       = 0;
  longint unsigned longest[3]  = '{0, 0, 0};
  int unsigned     over[3]     = '{0, 0, 0};
  bit              counted[int unsigned];
  string           phase_names[3] = '{"before", "during", "after"};

  // Bytes the warm QPs placed on A so far
  function automatic longint unsigned warm_placed();
    longint unsigned bytes;
    bytes = 0;
    for (int unsigned q = 0; q < WARM_QPS; q++) begin
      if (h.placed_bytes[0].exists(QPN_A + q)) begin
        bytes += h.placed_bytes[0][QPN_A + q];
      end
    end
    return bytes;
  endfunction

  // Every cycle, the age of each warm response still waiting on A, once
  // the warm QPs' keys are loaded
  always @(posedge h.clk) begin
    longint unsigned age;
    if (tracking) begin
      foreach (h.place_waiting[id]) begin
        if (h.place_waiting[id].side == 0 && h.place_waiting[id].qpn != COLD_A) begin
          age = h.cycle - h.place_waiting[id].arrival;
          if (age > longest[phase]) begin
            longest[phase] = age;
          end
          if (age > WAIT_BOUND && !counted.exists(id)) begin
            counted[id] = 1'b1;
            over[phase]++;
          end
        end
      end
    end
  end

  // Placement rate of the warm QPs over one window, in bytes a cycle
  task automatic measure(output real rate);
    longint unsigned bytes;
    longint unsigned start;
    bytes = warm_placed();
    start = h.cycle;
    repeat (WINDOW_CYCLES) @(posedge h.clk);
    rate = real'(warm_placed() - bytes) / real'(h.cycle - start);
  endtask

  // Responses of the cold QP not yet placed
  function automatic int unsigned cold_unplaced();
    int unsigned count;
    count = 0;
    foreach (h.place_waiting[id]) begin
      if (h.place_waiting[id].side == 0 && h.place_waiting[id].qpn == COLD_A) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit step_over(int unsigned waited, string what);
    if (waited > STEP_LIMIT) begin
      h.fail($sformatf("cold burst %0d: %s not seen within %0d cycles", bursts, what,
                       STEP_LIMIT));
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // One READ of the cold QP, its SGEs each split across a page boundary
  function automatic dn_send_wqe_t cold_read(int unsigned n);
    dn_send_wqe_t wqe;
    dn_sge_t      sges[COLD_SGES];
    for (int unsigned s = 0; s < COLD_SGES; s++) begin
      sges[s] = h.sge_of(cold_landing,
                         ((COLD_SGES * n + s) * SGE_PAGES + 1) * PAGE_4K - SGE_SPLIT, SGE_BYTES);
    end
    wqe         = '{default: 0};
    wqe.op      = WOP_READ;
    wqe.flags   = 8'h01;
    wqe.num_sge = 8'(COLD_SGES);
    wqe.sge0    = sges[0];
    wqe.sge1    = sges[1];
    wqe.sge2    = sges[2];
    wqe.sge3    = sges[3];
    wqe.raddr   = cold_source.base_va + SGE_BYTES * COLD_SGES * n;
    wqe.rkey    = cold_source.key();
    return wqe;
  endfunction

  // Bursts of READs, the lkey dropped once each burst's requests have left
  task automatic cold_loop();
    dn_send_wqe_t    wqe;
    int unsigned     waited;
    longint unsigned sent;
    while (cold_run) begin
      cold_busy = 1'b1;
      for (int unsigned n = 0; n < BURST_READS; n++) begin
        wqe = cold_read(n);
        h.a.post_send(COLD_A, wqe);
        h.note_read(0, COLD_A, wqe);
      end
      cold_posted += BURST_READS;
      h.a.ring_sq(COLD_A);
      $display("top_placement_pool_cap: cycle %0d, burst %0d rung", h.cycle, bursts);

      waited = 0;
      while (h.read_cursor[0][COLD_A] < cold_posted) begin
        @(posedge h.clk);
        waited++;
        if (step_over(waited, "its requests")) begin
          cold_run  = 1'b0;
          cold_busy = 1'b0;
          return;
        end
      end
      sent = h.cycle;
      h.a.command_ok(KEY_INVALIDATE, cold_landing.key() >> 8, 0, 0, 0, 0);
      $display("top_placement_pool_cap: cycle %0d, burst %0d sent at %0d and its lkey dropped",
               h.cycle, bursts, sent);

      waited = 0;
      while (h.a.model.qps[COLD_A].send_completions < cold_posted || cold_unplaced() != 0) begin
        @(posedge h.clk);
        waited++;
        if (step_over(waited, "its placement")) begin
          cold_run  = 1'b0;
          cold_busy = 1'b0;
          return;
        end
      end
      $display("top_placement_pool_cap: cycle %0d, burst %0d placed and complete", h.cycle,
               bursts);
      burst_spans.push_back(h.cycle - sent);
      bursts++;
      cold_busy = 1'b0;
    end
  endtask

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  source[WARM_QPS];
    dn_model_region  landing[WARM_QPS];
    dn_send_wqe_t    wqe;
    int unsigned     qpns[$];
    dn_send_wqe_t    wqes[$];
    real             rates[3];
    longint unsigned dropped[2];
    int unsigned     waited;

    h.test_name      = "top_placement_pool_cap";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.a.mem.set_latency(SLOW_READ, HOST_LATENCY, 0);
    h.b.mem.set_latency(HOST_LATENCY, HOST_LATENCY, HOST_JITTER);
    h.link.a_to_b.sink.set_backpressure_rate(LINE_MILLIBYTES);
    h.link.b_to_a.sink.set_backpressure_rate(LINE_MILLIBYTES);
    h.set_lossy();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    for (int unsigned q = 0; q <= WARM_QPS; q++) begin
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(q * 6007 + 3), 24'(q * 11), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(q * 11), 24'(q * 6007 + 3), 1);
      cfg_a.class_id    = 3'(q % 8);
      cfg_a.max_rd_atom = (q < WARM_QPS) ? WARM_DEPTH : 4'(BURST_READS);
      cfg_a.slot_budget = 8'd16;
      cfg_a.prefetch    = 4'd15;
      h.connect(QPN_A + q, QPN_B + q, cfg_a, cfg_b);
    end
    h.commit_on_answers();

    // each warm QP reads its own source into its own landing buffer
    for (int unsigned q = 0; q < WARM_QPS; q++) begin
      source[q]  = h.b.create_region(WARM_BYTES);
      landing[q] = h.a.create_region(WARM_BYTES);
      h.fill_region(1, source[q]);
      wqe         = '{default: 0};
      wqe.op      = WOP_READ;
      wqe.flags   = 8'h01;
      wqe.num_sge = 1;
      wqe.sge0    = h.sge_of(landing[q], 0, WARM_BYTES);
      wqe.raddr   = source[q].base_va;
      wqe.rkey    = source[q].key();
      qpns.push_back(QPN_A + q);
      wqes.push_back(wqe);
    end
    cold_source  = h.b.create_region(SGE_BYTES * COLD_SGES * BURST_READS);
    cold_landing = h.a.create_region(COLD_SGES * BURST_READS * SGE_PAGES * PAGE_4K);
    h.fill_region(1, cold_source);

    // before, during and after the cold bursts
    h.place_meter = 1'b1;
    h.backlog_run = 1'b1;
    fork
      h.keep_backlog(qpns, wqes, BACKLOG_LOW, BACKLOG_HIGH);
    join_none
    h.link.b_to_a.sink.wait_frames(64);
    repeat (WARM_CYCLES) @(posedge h.clk);
    phase    = 0;
    tracking = 1'b1;
    measure(rates[0]);

    phase    = 1;
    cold_run = 1'b1;
    fork
      cold_loop();
    join_none
    measure(rates[1]);
    cold_run = 1'b0;
    waited   = 0;
    while (cold_busy && waited < STEP_LIMIT) begin
      @(posedge h.clk);
      waited++;
    end

    phase = 2;
    measure(rates[2]);

    for (int p = 0; p < 3; p++) begin
      $display("top_placement_pool_cap: %s the bursts, 15 QPs place %0.2f bytes a cycle, longest wait %0d cycles, %0d responses over %0d",
               phase_names[p], rates[p], longest[p], over[p], WAIT_BOUND);
    end
    $display("top_placement_pool_cap: %0d bursts of %0d READs, from the last request to the last placed byte max %0d median %0d cycles",
             bursts, BURST_READS, h.percentile_of(burst_spans, 100),
             h.percentile_of(burst_spans, 50));
    if (bursts == 0) begin
      h.fail("the cold QP completed no burst inside the window");
    end
    for (int p = 0; p < 3; p++) begin
      if (longest[p] > WAIT_BOUND) begin
        h.fail($sformatf("%s the bursts a response of another QP waited %0d cycles, against the bound of %0d",
                         phase_names[p], longest[p], WAIT_BOUND));
      end
    end

    // everything posted completes and lands as the model says
    h.backlog_run = 1'b0;
    h.wait_quiet(400_000);
    h.place_report();
    h.report_drops(dropped);
    h.finish();
  end

endmodule
