// ----------------------------------------------------------------------------
// tb.sv
// READ placement of 15 QPs beside one QP with a cold lkey
// ----------------------------------------------------------------------------
// Fifteen QPs on A keep two 16 KB READs each from B in flight, and their
// placement rate on A's host port is measured alone and then while a
// sixteenth QP reads 512 bytes at a time into a buffer whose lkey A drops
// before each of its READs. The send-side lkey check loads the key again, so it is dropped
// once more as soon as the READ request leaves A, before its response can
// arrive. The cold QP's responses take a tiny part of the link, so by the
// isolation rule of the specification the other QPs must keep their rate,
// read here as within 5% of the rate measured without the cold QP.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     WARM_QPS        = 15;
  localparam longint unsigned WARM_BYTES      = 16384;
  localparam bit [3:0]        WARM_DEPTH      = 4'd2;
  localparam longint unsigned COLD_BYTES      = 512;
  localparam int unsigned     COLD_SLOTS      = 64;
  localparam int unsigned     BACKLOG_LOW     = 4;
  localparam int unsigned     BACKLOG_HIGH    = 8;
  localparam int unsigned     HOST_LATENCY    = 400;
  localparam int unsigned     LINE_MILLIBYTES = 78125;
  localparam int unsigned     WARM_CYCLES     = 20_000;
  localparam int unsigned     WINDOW_CYCLES   = 60_000;
  localparam int unsigned     STEP_LIMIT      = 100_000;
  localparam real             KEPT_FRACTION   = 0.95;
  localparam int unsigned     QPN_A           = 2100;
  localparam int unsigned     QPN_B           = 2600;
  localparam int unsigned     COLD_A          = QPN_A + WARM_QPS;
  localparam int unsigned     COLD_B          = QPN_B + WARM_QPS;
  localparam bit [3:0]        KEY_INVALIDATE  = 4'd4;

  dn_harness h ();

  dn_model_region  cold_source;
  dn_model_region  cold_landing;
  bit              cold_run   = 1'b0;
  int unsigned     cold_reads = 0;
  longint unsigned cold_sent[$];
  longint unsigned cold_spans[$];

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

  // Placement rate of the warm QPs over one window, in bytes a cycle
  task automatic measure(output real rate);
    longint unsigned bytes;
    longint unsigned start;
    repeat (WARM_CYCLES) @(posedge h.clk);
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
      if (h.place_waiting[id].qpn == COLD_A) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit step_over(int unsigned waited, string what);
    if (waited > STEP_LIMIT) begin
      h.fail($sformatf("cold READ %0d: %s not seen within %0d cycles", cold_reads, what,
                       STEP_LIMIT));
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // One small READ at a time, its lkey dropped before the doorbell and
  // again once the request has left, the next one after its data is placed
  task automatic cold_loop();
    dn_send_wqe_t    wqe;
    int unsigned     cursor;
    int unsigned     waited;
    longint unsigned rung;
    longint unsigned sent;
    while (cold_run) begin
      h.a.command_ok(KEY_INVALIDATE, cold_landing.key() >> 8, 0, 0, 0, 0);
      wqe         = '{default: 0};
      wqe.op      = WOP_READ;
      wqe.flags   = 8'h01;
      wqe.num_sge = 1;
      wqe.sge0    = h.sge_of(cold_landing, 0, COLD_BYTES);
      wqe.raddr   = cold_source.base_va + COLD_BYTES * (cold_reads % COLD_SLOTS);
      wqe.rkey    = cold_source.key();
      h.a.post_send(COLD_A, wqe);
      h.note_read(0, COLD_A, wqe);
      cursor = h.read_cursor[0][COLD_A];
      h.a.ring_sq(COLD_A);
      rung = h.cycle;

      waited = 0;
      while (h.read_cursor[0][COLD_A] == cursor) begin
        @(posedge h.clk);
        waited++;
        if (step_over(waited, "its request")) begin
          cold_run = 1'b0;
          return;
        end
      end
      sent = h.cycle;
      h.a.command_ok(KEY_INVALIDATE, cold_landing.key() >> 8, 0, 0, 0, 0);

      waited = 0;
      while (h.a.model.qps[COLD_A].send_completions <= cold_reads || cold_unplaced() != 0) begin
        @(posedge h.clk);
        waited++;
        if (step_over(waited, "its placement")) begin
          cold_run = 1'b0;
          return;
        end
      end
      cold_sent.push_back(sent - rung);
      cold_spans.push_back(h.cycle - sent);
      cold_reads++;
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
    real             alone;
    real             beside;
    longint unsigned dropped[2];

    h.test_name      = "top_read_cold_lkey";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.a.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 0);
    h.b.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 0);
    h.link.a_to_b.sink.set_backpressure_rate(LINE_MILLIBYTES);
    h.link.b_to_a.sink.set_backpressure_rate(LINE_MILLIBYTES);
    h.set_lossy();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    for (int unsigned q = 0; q <= WARM_QPS; q++) begin
      cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'(q * 6007 + 3), 24'(q * 11), 1);
      cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'(q * 11), 24'(q * 6007 + 3), 1);
      cfg_a.class_id    = 3'(q % 8);
      cfg_a.max_rd_atom = (q < WARM_QPS) ? WARM_DEPTH : 4'd15;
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
    cold_source  = h.b.create_region(COLD_BYTES * COLD_SLOTS);
    cold_landing = h.a.create_region(COLD_BYTES);
    h.fill_region(1, cold_source);

    // the warm QPs alone, then beside the cold QP
    h.place_meter   = 1'b1;
    h.backlog_run   = 1'b1;
    fork
      h.keep_backlog(qpns, wqes, BACKLOG_LOW, BACKLOG_HIGH);
    join_none
    h.link.b_to_a.sink.wait_frames(64);
    measure(alone);
    $display("top_read_cold_lkey: 15 QPs alone place %0.2f bytes a cycle", alone);

    cold_run = 1'b1;
    fork
      cold_loop();
    join_none
    measure(beside);
    $display("top_read_cold_lkey: 15 QPs beside the cold QP place %0.2f bytes a cycle, %0d cold READs done",
             beside, cold_reads);
    $display("read_cold_lkey_kept = %0.3f", beside / alone);

    // the other QPs keep their rate
    if (cold_reads == 0) begin
      h.fail("the cold QP completed no READ inside the window");
    end
    if (beside < KEPT_FRACTION * alone) begin
      h.fail($sformatf("15 QPs placed %0.2f bytes a cycle beside the cold QP against %0.2f alone, below %0.0f%% of it",
                       beside, alone, 100.0 * KEPT_FRACTION));
    end

    // everything posted completes and lands as the model says
    cold_run      = 1'b0;
    h.backlog_run = 1'b0;
    h.wait_quiet(400_000);
    $display("top_read_cold_lkey: cold READs from doorbell to request max %0d median %0d cycles, from request to placed data max %0d median %0d cycles",
             h.percentile_of(cold_sent, 100), h.percentile_of(cold_sent, 50),
             h.percentile_of(cold_spans, 100), h.percentile_of(cold_spans, 50));
    h.place_report();
    h.report_drops(dropped);
    h.finish();
  end

endmodule
