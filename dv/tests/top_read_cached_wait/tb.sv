// ----------------------------------------------------------------------------
// tb.sv
// Cached READ responses placed within the bound
// ----------------------------------------------------------------------------
// One to four QPs of A each warm their lkey and pages with ten 8 KB READs
// into one buffer, then read into it again in six READs of up to three PMTUs. With the
// context, lkey and translation cached, every response must be placed within
// 108 cycles of its first beat at A's receive port (specification, section
// 10.4), at a host read latency of 400 cycles and write responses after 20.
`include "dn_defs.vh"

module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     QPN_A           = 300;
  localparam int unsigned     QPN_B           = 800;
  localparam int unsigned     SEND_QP         = 8;
  localparam int unsigned     SENDS           = 4;
  localparam int unsigned     WARM_READS      = 10;
  localparam int unsigned     MEASURED_READS  = 6;
  localparam longint unsigned WARM_BYTES      = 8192;
  localparam longint unsigned BUFFER_BYTES    = MEASURED_READS * 3 * 4096;
  localparam longint unsigned WARM_STEP       = (BUFFER_BYTES - WARM_BYTES) / (WARM_READS - 1);
  localparam longint unsigned WAIT_BOUND      = 108;
  localparam int unsigned     LINE_MILLIBYTES = 78125;

  dn_harness h ();

  // Each response's take by the event stage and the release of its packet
  // by placement, by packet id, for the split of the wait
  longint unsigned taken_at[int unsigned];
  longint unsigned to_release[$];
  bit              metering = 1'b0;

  always @(posedge h.clk) begin
    int unsigned pid;
    if (metering && h.a.rnic.u_rel.u_event.s_rxrsp_valid === 1'b1 &&
        h.a.rnic.u_rel.u_event.s_rxrsp_ready === 1'b1) begin
      pid = int'(h.a.rnic.u_rel.u_event.s_rxrsp_data[`DN_RXPKT_PID]);
      taken_at[pid] = h.cycle;
    end
    if (h.a.rnic.u_rel.u_place.rxdone_valid === 1'b1) begin
      pid = int'(h.a.rnic.u_rel.u_place.rxdone_pid);
      if (taken_at.exists(pid)) begin
        to_release.push_back(h.cycle - taken_at[pid]);
        taken_at.delete(pid);
      end
    end
  end

  task automatic post_read(int unsigned q, dn_model_region source, dn_model_region landing,
                           longint unsigned offset, longint unsigned length);
    dn_send_wqe_t wqe;
    wqe         = '{default: 0};
    wqe.op      = WOP_READ;
    wqe.flags   = 8'h01;
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(landing, offset, length);
    wqe.raddr   = source.base_va + offset;
    wqe.rkey    = source.key();
    h.a.post_send(QPN_A + q, wqe);
    h.note_read(0, QPN_A + q, wqe);
  endtask

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  source[4];
    dn_model_region  landing[4];
    int unsigned     qps;
    bit [2:0]        pmtu;
    longint unsigned mtu;
    longint unsigned worst;
    int unsigned     over;

    h.test_name      = "top_read_cached_wait";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.open_captures("top_read_cached_wait");
    h.a.mem.set_latency(400, 20);
    h.b.mem.set_latency(40, 20);
    h.link.b_to_a.sink.set_backpressure_rate(LINE_MILLIBYTES);

    qps  = h.random.range(1, 4);
    pmtu = 3'(PMTU_1024 + h.random.range(0, 2));
    mtu  = pmtu_bytes(pmtu);
    $display("top_read_cached_wait: %0d QPs, PMTU %0d", qps, mtu);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    for (int unsigned q = 0; q < qps; q++) begin
      cfg_a = h.pair_config(pmtu, 1'b0, 24'(q * 5000 + 7), 24'(q * 13), 1);
      cfg_b = h.pair_config(pmtu, 1'b0, 24'(q * 13), 24'(q * 5000 + 7), 1);
      h.connect(QPN_A + q, QPN_B + q, cfg_a, cfg_b);
      source[q]  = h.b.create_region(BUFFER_BYTES);
      landing[q] = h.a.create_region(BUFFER_BYTES);
      h.fill_region(1, source[q]);
    end

    cfg_a = h.pair_config(pmtu, 1'b0, 24'd90_000, 24'd70_000, 1);
    cfg_b = h.pair_config(pmtu, 1'b0, 24'd70_000, 24'd90_000, 1);
    h.connect(QPN_A + SEND_QP, QPN_B + SEND_QP, cfg_a, cfg_b);

    // warm the lkey and the translations of every page of each landing buffer
    h.place_meter = 1'b1;
    for (int unsigned r = 0; r < WARM_READS; r++) begin
      for (int unsigned q = 0; q < qps; q++) begin
        post_read(q, source[q], landing[q], r * WARM_STEP, WARM_BYTES);
        h.a.ring_sq(QPN_A + q);
      end
    end
    h.wait_quiet(600_000);

    // measured READs of up to three PMTUs, each into bytes of its own, beside
    // B's SENDs
    h.place_waits[0] = {};
    metering         = 1'b1;
    for (int unsigned n = 0; n < SENDS; n++) begin
      h.post_transfer(1, QPN_B + SEND_QP, QPN_A + SEND_QP, WOP_SEND,
                      longint'(h.random.range(16_384, 65_536)), 1);
    end
    h.b.ring_sq(QPN_B + SEND_QP);
    for (int unsigned r = 0; r < MEASURED_READS; r++) begin
      for (int unsigned q = 0; q < qps; q++) begin
        post_read(q, source[q], landing[q], r * 3 * mtu,
                  longint'(h.random.range(1, 3 * int'(mtu))));
        h.a.ring_sq(QPN_A + q);
      end
    end
    h.wait_quiet(600_000);
    h.place_report();

    worst = 0;
    over  = 0;
    foreach (h.place_waits[0][i]) begin
      if (h.place_waits[0][i] > worst) begin
        worst = h.place_waits[0][i];
      end
      if (h.place_waits[0][i] > WAIT_BOUND) begin
        over++;
      end
    end
    $display("top_read_cached_wait: %0d responses placed, longest wait %0d cycles, %0d over %0d",
             h.place_waits[0].size(), worst, over, WAIT_BOUND);
    $display("top_read_cached_wait: from the event stage to the release, max %0d median %0d cycles",
             h.percentile_of(to_release, 100), h.percentile_of(to_release, 50));
    if (h.place_waits[0].size() == 0) begin
      h.fail("no READ response was measured");
    end
    if (worst > WAIT_BOUND) begin
      h.fail($sformatf("a cached READ response waited %0d cycles, against the bound of %0d",
                       worst, WAIT_BOUND));
    end
    h.check_counters();
    h.finish();
  end

endmodule
