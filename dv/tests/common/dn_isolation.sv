// ----------------------------------------------------------------------------
// dn_isolation.sv
// Small-SEND latency beside 1 MiB WRITE streams
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_isolation
  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;
#(
  parameter string     NAME         = "top_isolation",
  parameter string     FIGURE       = "isolation",
  parameter bit [2:0]  SMALL_CLASS  = 3'd1,
  parameter real       RATIO_LIMIT  = 1.5,
  parameter bit        CHECK_RATE   = 1'b1,
  parameter int        QPN_STEP     = 1,
  parameter bit        COLD_KEY     = 1'b0,

  // Load from the first WRITE: the window opens LOAD_DELAY cycles after the
  // bulk QPs are first rung, without the wait for a warm translation cache.
  parameter bit        FROM_START   = 1'b0,
  parameter int        LOAD_DELAY   = 8000,
  parameter int        MAC_PERCENT  = 0,
  parameter int        PEER_CYCLES  = 0,
  parameter int        WQE_SPAN     = 4,
  parameter int        WQE_SLIP     = 0,
  parameter longint    SMALL_REGION = 64,
  parameter int        GAP_MIN      = 1,
  parameter int        GAP_MAX      = 127,
  parameter bit        CHECK_EVERY  = 1'b0
) ();

  // ==========================================================================
  // Load and measurement
  // ==========================================================================
  localparam int unsigned     BIG_QPS         = 15;
  localparam int unsigned     BIG_POSTED      = 2;
  localparam longint unsigned BIG_BYTES       = 1 << 20;
  localparam longint unsigned BIG_REGION      = 4 << 20;
  localparam longint unsigned PAGE_BYTES      = 4096;
  localparam int unsigned     PAGE_HEAD_BYTES = 256;
  localparam int unsigned     POST_INTERVAL   = 64;
  localparam longint unsigned SMALL_BYTES     = 64;
  localparam int unsigned     IDLE_SAMPLES    = 40;
  localparam int unsigned     LOADED_SAMPLES  = 100;
  localparam int unsigned     SAMPLE_LIMIT    = 50_000;
  localparam int unsigned     HOST_LATENCY    = 400;
  localparam int unsigned     WARM_FRAMES     = 64;
  localparam int unsigned     WARM_CYCLES     = 4000;
  localparam longint unsigned WARM_BYTES      = longint'(`DN_MTT_ENTRIES) * PAGE_BYTES;
  localparam int unsigned     LINE_MILLIBYTES = 78125;
  localparam real             LINE_RATE       = 78.125;
  localparam real             RATE_FRACTION   = 0.95;

  localparam int unsigned     BIG_QPN_A       = 200;
  localparam int unsigned     BIG_QPN_B       = 800;
  localparam int unsigned     SMALL_QPN_A     = (QPN_STEP == 1) ? 300 : BIG_QPN_A + QPN_STEP * BIG_QPS;
  localparam int unsigned     SMALL_QPN_B     = (QPN_STEP == 1) ? 900 : BIG_QPN_B + QPN_STEP * BIG_QPS;
  localparam bit [3:0]        KEY_INVALIDATE  = 4'd4;

  dn_harness h ();

  dn_model_region  small_source;
  dn_model_region  small_target;
  dn_model_region  big_source[BIG_QPS];
  dn_model_region  big_target[BIG_QPS];
  int unsigned     big_posted[BIG_QPS];
  bit              big_run;
  longint unsigned idle_latency[$];
  longint unsigned loaded_latency[$];

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Nearest-rank percentile of a sample set.
  function automatic longint unsigned percentile(longint unsigned samples[$], int unsigned pct);
    longint unsigned sorted[$];
    int unsigned     rank;
    sorted = samples;
    sorted.sort();
    rank = (sorted.size() * pct + 99) / 100;
    if (rank == 0) begin
      rank = 1;
    end
    return sorted[rank - 1];
  endfunction

  // One signaled 64-byte SEND from the small QP, timed from the cycle its
  // doorbell is accepted to the cycle the first beat of its frame is taken.
  task automatic take_sample(output longint unsigned latency);
    dn_send_wqe_t    wqe;
    longint unsigned rung;
    longint unsigned started;
    bit              found;
    int unsigned     waited;

    wqe         = '{default: 0};
    wqe.op      = WOP_SEND;
    wqe.flags   = 8'h01;
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(small_source, 0, SMALL_BYTES);
    h.a.post_send(SMALL_QPN_A, wqe);

    // The key and its translation are dropped before the doorbell, so the
    // SEND's lkey check must go to the host. Idle SENDs are made cold too,
    // because the idle figure is the same QP doing the same work unloaded.
    if (COLD_KEY) begin
      h.a.command_ok(KEY_INVALIDATE, small_source.key() >> 8, 0, 0, 0, 0);
    end

    h.a_doorbells    = {};
    h.a_frame_starts = {};
    h.a.ring_sq(SMALL_QPN_A);

    // doorbell record
    found = 1'b0;
    foreach (h.a_doorbells[i]) begin
      if (h.a_doorbells[i].queue == SMALL_QPN_A) begin
        rung  = h.a_doorbells[i].cycle;
        found = 1'b1;
      end
    end
    if (!found) begin
      $error("%s: the SQ doorbell of QP %0d was not seen on the register port", NAME,
             SMALL_QPN_A);
      latency = 0;
      return;
    end

    // first beat of the SEND
    found  = 1'b0;
    waited = 0;
    while (!found) begin
      foreach (h.a_frame_starts[i]) begin
        if (h.a_frame_starts[i].dqpn == SMALL_QPN_B) begin
          started = h.a_frame_starts[i].cycle;
          found   = 1'b1;
          break;
        end
      end
      if (!found) begin
        @(posedge h.clk);
        waited++;
        if (waited > SAMPLE_LIMIT) begin
          $error("%s: the SEND of QP %0d was not sent within %0d cycles of its doorbell",
                 NAME, SMALL_QPN_A, SAMPLE_LIMIT);
          latency = 0;
          return;
        end
      end
    end
    latency = started - rung;
  endtask

  // Random bytes at the head of every page of a bulk source, so a WRITE
  // read through a wrong translation carries data the model does not expect.
  // Filling whole 4 MB regions would take most of the run.
  function automatic void mark_pages(dn_model_region region);
    for (longint unsigned page = 0; page < region.length / PAGE_BYTES; page++) begin
      h.a.write_virtual(region.key(), region.base_va + page * PAGE_BYTES,
                        h.a.random_bytes(PAGE_HEAD_BYTES));
    end
  endfunction

  // Keeps BIG_POSTED WRITEs of every bulk QP unsent, each from the next MiB
  // of its own region, until big_run is cleared.
  task automatic keep_bulk_posted();
    dn_send_wqe_t    wqe;
    longint unsigned offset;
    int unsigned     qpn;
    int unsigned     added;
    while (big_run) begin
      for (int unsigned q = 0; q < BIG_QPS; q++) begin
        qpn   = BIG_QPN_A + QPN_STEP * q;
        added = 0;
        while (h.unsent_wqes(qpn) + added < BIG_POSTED && h.a.sq_free(qpn) > 0) begin
          offset      = longint'(big_posted[q] % WQE_SPAN) * BIG_BYTES;
          if (WQE_SLIP != 0) begin
            offset += longint'(h.random.range(0, WQE_SLIP));
          end
          wqe         = '{default: 0};
          wqe.op      = WOP_WRITE;
          wqe.flags   = 8'h01;
          wqe.num_sge = 1;
          wqe.sge0    = h.sge_of(big_source[q], offset, BIG_BYTES);
          wqe.raddr   = big_target[q].base_va + offset;
          wqe.rkey    = big_target[q].key();
          h.a.post_send(qpn, wqe);
          big_posted[q]++;
          added++;
        end
        if (added != 0) begin
          h.a.ring_sq(qpn);
        end
      end
      repeat (POST_INTERVAL) @(posedge h.clk);
    end
  endtask

  task automatic take_samples(int unsigned count, ref longint unsigned samples[$]);
    longint unsigned latency;
    for (int unsigned n = 0; n < count; n++) begin
      take_sample(latency);
      samples.push_back(latency);
      repeat (h.random.range(GAP_MIN, GAP_MAX)) @(posedge h.clk);
      if (n % 16 == 15) begin
        h.drain_cqs();
      end
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_recv_wqe_t    rwqe;
    longint unsigned idle_p99;
    longint unsigned idle_median;
    longint unsigned loaded_p99;
    longint unsigned loaded_median;
    real             ratio;
    real             rate;
    real             fraction;
    bit              failed;
    longint unsigned dropped[2];
    int unsigned     sending;
    int unsigned     peer_qpn;
    longint unsigned qp_bytes;
    string           silent;

    h.test_name      = NAME;
    h.watchdog_limit = FROM_START ? 6_000_000 : 1_500_000;
    h.seed_from_simulator();

    // 400-cycle host on both sides, the MAC at 200 Gb/s
    h.a.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 0);
    h.b.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 0);
    if (MAC_PERCENT != 0) begin
      h.link.a_to_b.sink.set_backpressure_random(MAC_PERCENT);
    end else begin
      h.link.a_to_b.sink.set_backpressure_rate(LINE_MILLIBYTES);
    end
    h.link.b_to_a.set_latency(PEER_CYCLES);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    // 15 bulk QPs in class 0 and the small QP in its own class
    for (int unsigned q = 0; q < BIG_QPS; q++) begin
      cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'(q * 7001), 24'(q * 13), 1);
      cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'(q * 13), 24'(q * 7001), 1);
      cfg_a.class_id = 3'd0;
      h.connect(BIG_QPN_A + QPN_STEP * q, BIG_QPN_B + QPN_STEP * q, cfg_a, cfg_b);
    end
    cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'hff_ff00, 24'd5, 1);
    cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'd5, 24'hff_ff00, 1);
    cfg_a.class_id = SMALL_CLASS;
    h.connect(SMALL_QPN_A, SMALL_QPN_B, cfg_a, cfg_b);

    // buffers; the small SENDs all carry the same bytes into one buffer
    small_source = h.a.create_region(SMALL_REGION);
    small_target = h.b.create_region(SMALL_BYTES);
    h.fill_region(0, small_source);
    for (int unsigned n = 0; n < IDLE_SAMPLES + LOADED_SAMPLES; n++) begin
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(small_target, 0, SMALL_BYTES);
      h.b.post_recv(SMALL_QPN_B, rwqe);
    end
    h.b.ring_rq(SMALL_QPN_B);
    // every bulk QP streams from its own 4 MB of 4 KB pages into its own
    for (int unsigned q = 0; q < BIG_QPS; q++) begin
      big_source[q] = h.a.create_region(BIG_REGION);
      big_target[q] = h.b.create_region(BIG_REGION);
      mark_pages(big_source[q]);
      big_posted[q] = 0;
    end

    // idle latency, alone on the engine
    h.meter_log = 1'b1;
    take_samples(IDLE_SAMPLES, idle_latency);
    idle_p99    = percentile(idle_latency, 99);
    idle_median = percentile(idle_latency, 50);
    $display("%s: idle latency median %0d p99 %0d cycles over %0d SENDs", NAME, idle_median,
             idle_p99, IDLE_SAMPLES);

    // Bulk load, measured once the streams have sent as many pages as the
    // translation cache holds, so that the cache is in its steady state, or
    // from a fixed delay after the first doorbells with a cold cache.
    big_run = 1'b1;
    fork
      keep_bulk_posted();
    join_none
    if (FROM_START) begin
      repeat (LOAD_DELAY) @(posedge h.clk);
      $display("%s: window opens %0d cycles after the load starts", NAME, LOAD_DELAY);
    end else begin
      h.link.a_to_b.sink.wait_frames(h.link.a_to_b.sink.frame_count + WARM_FRAMES);
      h.meter_begin();
      while (h.a_tx_bytes < WARM_BYTES) begin
        repeat (WARM_CYCLES) @(posedge h.clk);
        h.drain_cqs();
      end
      $display("%s: bulk streams warmed for %0d cycles", NAME, h.meter_cycles());
    end
    h.meter_begin();
    take_samples(LOADED_SAMPLES, loaded_latency);
    rate          = real'(h.a_tx_bytes) / real'(h.meter_cycles());
    fraction      = rate / LINE_RATE;
    loaded_p99    = percentile(loaded_latency, 99);
    loaded_median = percentile(loaded_latency, 50);
    big_run       = 1'b0;

    // The load counts only while every bulk QP still has a WRITE unsent.
    failed = 1'b0;
    for (int unsigned q = 0; q < BIG_QPS; q++) begin
      if (h.unsent_wqes(BIG_QPN_A + QPN_STEP * q) == 0) begin
        $error("%s: bulk QP %0d ran out of WRITEs inside the window", NAME,
               BIG_QPN_A + QPN_STEP * q);
        failed = 1'b1;
      end
    end

    // The idle figure is the idle median, the stricter of the two readings
    // of "idle latency".
    ratio = real'(loaded_p99) / real'(idle_median);
    $display("%s: loaded latency median %0d p99 %0d cycles over %0d SENDs", NAME,
             loaded_median, loaded_p99, LOADED_SAMPLES);
    $display("%s: %0d frame bytes in %0d cycles, %0.2f bytes per cycle", NAME, h.a_tx_bytes,
             h.meter_cycles(), rate);
    $display("%s_p99_ratio = %0.2f", FIGURE, ratio);
    if (CHECK_RATE) begin
      $display("%s_throughput = %0.2f", FIGURE, fraction);
    end

    if (ratio > RATIO_LIMIT) begin
      $error("%s: 99th-percentile latency is %0.2f times idle, above the limit of %0.1f", NAME,
             ratio, RATIO_LIMIT);
      failed = 1'b1;
    end
    if (CHECK_RATE && fraction < RATE_FRACTION) begin
      $error("%s: throughput is %0.2f of line rate, below %0.2f", NAME, fraction,
             RATE_FRACTION);
      failed = 1'b1;
    end

    // frame bytes of every bulk QP in the window
    if (CHECK_EVERY) begin
      silent = "";
      sending = 0;
      for (int unsigned q = 0; q < BIG_QPS; q++) begin
        peer_qpn = BIG_QPN_B + QPN_STEP * q;
        qp_bytes = h.a_bytes_by_dqpn.exists(peer_qpn) ? h.a_bytes_by_dqpn[peer_qpn] : 0;
        $display("%s: bulk QP %0d sent %0d frame bytes in the window", NAME,
                 BIG_QPN_A + QPN_STEP * q, qp_bytes);
        if (qp_bytes == 0) begin
          silent = $sformatf("%s %0d", silent, BIG_QPN_A + QPN_STEP * q);
        end else begin
          sending++;
        end
      end
      $display("%s: %0d of %0d bulk QPs sent frames in the window", NAME, sending, BIG_QPS);
      if (sending != BIG_QPS) begin
        $error("%s: %0d bulk QPs sent no frame inside the window (QP%s)", NAME,
               BIG_QPS - sending, silent);
        failed = 1'b1;
      end
    end

    // The bulk WRITEs are left running; what was sent is checked.
    h.report_drops(dropped);
    h.drain_cqs();
    h.board.report();
    if (failed || h.board.mismatches != 0 || h.a.model.errors != 0 || h.b.model.errors != 0 ||
        h.failures != 0)
    begin
      $error("%s: %0d mismatches", NAME, h.board.mismatches);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
