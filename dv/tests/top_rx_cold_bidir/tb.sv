// ----------------------------------------------------------------------------
// tb.sv
// Bulk traffic both ways through cold keys and receive WQEs
// ----------------------------------------------------------------------------
// Both engines send WRITEs, SENDs and READs to each other on many QPs. The
// first round uses keys that neither engine has touched, and the second
// round uses the same buffers again after KEY_INVALIDATE of every one of
// their keys on both engines. Every receive WQE is posted and rung just
// before its round, so none is cached. A receiver may drop a request for
// RX room, so both models commit requests only as the answers show them
// committed.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     PAIRS           = 16;
  localparam int unsigned     ROUNDS          = 2;
  localparam int unsigned     WRITES          = 2;
  localparam int unsigned     SENDS           = 2;
  localparam int unsigned     READS           = 1;
  localparam longint unsigned WRITE_BYTES     = 32768;
  localparam longint unsigned SEND_BYTES      = 8192;
  localparam longint unsigned READ_BYTES      = 16384;
  localparam int unsigned     HOST_LATENCY    = 400;
  localparam int unsigned     LINE_MILLIBYTES = 78125;
  localparam int unsigned     TICK_CYCLES     = 64;
  localparam bit [4:0]        TIMEOUT_CODE    = 5'd8;
  localparam int unsigned     QUIET_CYCLES    = 1_500_000;
  localparam int unsigned     QPN_A           = 160;
  localparam int unsigned     QPN_B           = 760;
  localparam bit [3:0]        KEY_INVALIDATE  = 4'd4;

  // one WQE with its buffers on both engines
  typedef struct {
    int             side;
    int unsigned    qpn;
    int unsigned    peer_qpn;
    bit [7:0]       op;
    dn_model_region local_region;
    dn_model_region remote_region;
  } work_t;

  dn_harness h ();

  work_t       works[$];
  int unsigned posted[2][int unsigned];

  function automatic int unsigned local_qpn(int side, int unsigned pair);
    return side ? QPN_B + pair : QPN_A + pair;
  endfunction

  // Buffers for one WQE. The remote one holds 64 bytes past the data, which
  // the transfer must leave alone.
  function automatic work_t new_work(int side, int unsigned pair, bit [7:0] op,
                                     longint unsigned length);
    work_t work;
    work.side          = side;
    work.qpn           = local_qpn(side, pair);
    work.peer_qpn      = local_qpn(1 - side, pair);
    work.op            = op;
    work.local_region  = h.region_on(side, length, 0, 1'b0);
    work.remote_region = h.region_on(1 - side, length + 64, 0, 1'b0);
    return work;
  endfunction

  // Fresh data on both buffers, then the WQE and, for a SEND or a WRITE
  // with immediate, the receive WQE on the peer. Doorbells are left to the
  // caller.
  function automatic void post_work(work_t work);
    dn_send_wqe_t    wqe;
    dn_recv_wqe_t    rwqe;
    longint unsigned length;
    longint unsigned half;
    length = work.local_region.length;
    half   = length / 2 + 40;
    h.fill_region(work.side, work.local_region);
    h.fill_region(1 - work.side, work.remote_region);

    wqe         = '{default: 0};
    wqe.op      = work.op;
    wqe.flags   = 8'h01;
    wqe.num_sge = 2;
    wqe.imm     = 32'(h.random.next64());
    wqe.sge0    = h.sge_of(work.local_region, 0, half);
    wqe.sge1    = h.sge_of(work.local_region, half, length - half);
    wqe.raddr   = work.remote_region.base_va;
    wqe.rkey    = work.remote_region.key();

    if (work.op inside {WOP_SEND, WOP_SEND_IMM, WOP_WRITE_IMM}) begin
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(work.remote_region, 0, length - 1000);
      rwqe.sge1 = h.sge_of(work.remote_region, length - 1000, 1064);
      h.post_recv_on(1 - work.side, work.peer_qpn, rwqe);
    end
    h.post_send_on(work.side, work.qpn, wqe);
    if (work.op == WOP_READ) begin
      h.note_read(work.side, work.qpn, wqe);
    end
    posted[work.side][work.qpn]++;
  endfunction

  // KEY_INVALIDATE on side of every key that lives there
  task automatic invalidate_on(int side);
    foreach (works[w]) begin
      if (side == 0) begin
        if (works[w].side == 0) begin
          h.a.command_ok(KEY_INVALIDATE, works[w].local_region.key() >> 8, 0, 0, 0, 0);
        end else begin
          h.a.command_ok(KEY_INVALIDATE, works[w].remote_region.key() >> 8, 0, 0, 0, 0);
        end
      end else begin
        if (works[w].side == 1) begin
          h.b.command_ok(KEY_INVALIDATE, works[w].local_region.key() >> 8, 0, 0, 0, 0);
        end else begin
          h.b.command_ok(KEY_INVALIDATE, works[w].remote_region.key() >> 8, 0, 0, 0, 0);
        end
      end
    end
  endtask

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_qp      qp;
    longint unsigned round_start;
    longint unsigned dropped[2];
    bit [2:0]        pmtu;

    h.test_name      = "top_rx_cold_bidir";
    h.watchdog_limit = 4_000_000;
    h.seed_from_simulator();
    h.a.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 0);
    h.b.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 0);
    h.link.a_to_b.sink.set_backpressure_rate(LINE_MILLIBYTES);
    h.link.b_to_a.sink.set_backpressure_rate(LINE_MILLIBYTES);
    h.set_lossy();
    h.a.model.cfg.timer_tick = TICK_CYCLES;
    h.b.model.cfg.timer_tick = TICK_CYCLES;

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    // every MTU, both IP versions, PSNs near the wrap on some
    for (int unsigned i = 0; i < PAIRS; i++) begin
      pmtu  = (i % 4 == 3) ? PMTU_1024 : ((i % 4 == 2) ? PMTU_2048 : PMTU_4096);
      cfg_a = h.pair_config(pmtu, i % 5 == 4, (i % 3 == 1) ? 24'hff_fff0 : 24'(i * 9001),
                            24'(i * 77 + 5), 1);
      cfg_b = h.pair_config(pmtu, i % 5 == 4, 24'(i * 77 + 5),
                            (i % 3 == 1) ? 24'hff_fff0 : 24'(i * 9001), 1);
      cfg_a.timeout  = TIMEOUT_CODE;
      cfg_b.timeout  = TIMEOUT_CODE;
      cfg_a.class_id = 3'(i % 4);
      cfg_b.class_id = 3'(i % 4);
      h.connect(QPN_A + i, QPN_B + i, cfg_a, cfg_b);
      posted[0][QPN_A + i] = 0;
      posted[1][QPN_B + i] = 0;
    end
    h.commit_on_answers();

    // buffers, never used by either engine before the first round
    for (int side = 0; side < 2; side++) begin
      for (int unsigned i = 0; i < PAIRS; i++) begin
        for (int unsigned n = 0; n < WRITES; n++) begin
          works.push_back(new_work(side, i, (n == 0) ? WOP_WRITE_IMM : WOP_WRITE, WRITE_BYTES));
        end
        for (int unsigned n = 0; n < SENDS; n++) begin
          works.push_back(new_work(side, i, (n == 0) ? WOP_SEND : WOP_SEND_IMM, SEND_BYTES));
        end
        for (int unsigned n = 0; n < READS; n++) begin
          works.push_back(new_work(side, i, WOP_READ, READ_BYTES));
        end
      end
    end

    h.place_meter = 1'b1;
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      if (round > 0) begin
        fork
          invalidate_on(0);
          invalidate_on(1);
        join
      end

      // interleave the kinds on each QP
      for (int unsigned slot = 0; slot < WRITES + SENDS + READS; slot++) begin
        foreach (works[w]) begin
          if ((w % (WRITES + SENDS + READS)) == slot) begin
            post_work(works[w]);
          end
        end
      end
      for (int unsigned i = 0; i < PAIRS; i++) begin
        h.ring_rq_on(0, QPN_A + i);
        h.ring_rq_on(1, QPN_B + i);
      end
      round_start = h.cycle;
      for (int unsigned i = 0; i < PAIRS; i++) begin
        h.ring_sq_on(0, QPN_A + i);
        h.ring_sq_on(1, QPN_B + i);
      end
      h.wait_quiet(QUIET_CYCLES);
      $display("top_rx_cold_bidir: round %0d done in %0d cycles", round, h.cycle - round_start);
      h.drain_cqs();
    end

    // no QP went to ERROR, and every WQE completed once
    for (int unsigned i = 0; i < PAIRS; i++) begin
      qp = h.a.model.qps[QPN_A + i];
      if (qp.send_completions != posted[0][QPN_A + i] || qp.state != QPS_RTS) begin
        h.fail($sformatf("A QP %0d completed %0d of %0d WQEs, state %0d", QPN_A + i,
                         qp.send_completions, posted[0][QPN_A + i], qp.state));
      end
      qp = h.b.model.qps[QPN_B + i];
      if (qp.send_completions != posted[1][QPN_B + i] || qp.state != QPS_RTS) begin
        h.fail($sformatf("B QP %0d completed %0d of %0d WQEs, state %0d", QPN_B + i,
                         qp.send_completions, posted[1][QPN_B + i], qp.state));
      end
    end
    if (h.a.events_written() != 0 || h.b.events_written() != 0) begin
      h.fail($sformatf("A wrote %0d and B %0d event queue entries", h.a.events_written(),
                       h.b.events_written()));
    end

    h.place_report();
    if (h.place_waiting.size() != 0 || h.place_unmatched != 0) begin
      h.fail($sformatf("%0d READ responses never placed, %0d frames matched no READ",
                       h.place_waiting.size(), h.place_unmatched));
    end
    h.report_drops(dropped);
    h.finish();
  end

endmodule
