// ----------------------------------------------------------------------------
// tb.sv
// RNR retry exhaustion beside neighbours at full rate
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     GIVE_UP_QP_A   = 140;
  localparam int unsigned     GIVE_UP_QP_B   = 740;
  localparam int unsigned     NEIGHBOURS     = 4;
  localparam int unsigned     NEIGHBOUR_WQES = 28;
  localparam longint unsigned NEIGHBOUR_BYTES = 16384;
  localparam int unsigned     BEHIND         = 5;
  localparam int unsigned     TICK_CYCLES    = 64;
  localparam int unsigned     WARM_CYCLES    = 3000;
  localparam int unsigned     WINDOW_CYCLES  = 15000;
  localparam real             KEPT_FRACTION  = 0.95;
  localparam int unsigned     CNT_RNR_NAK    = 9;

  dn_harness h ();

  function automatic real neighbour_rate();
    longint unsigned bytes;
    bytes = 0;
    for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
      if (h.a_bytes_by_dqpn.exists(GIVE_UP_QP_B + 1 + q)) begin
        bytes += h.a_bytes_by_dqpn[GIVE_UP_QP_B + 1 + q];
      end
    end
    return real'(bytes) / real'(h.meter_cycles());
  endfunction

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  source;
    dn_model_region  stream_sources[NEIGHBOURS];
    dn_model_region  stream_targets[NEIGHBOURS];
    dn_send_wqe_t    wqe;
    dn_bytes_t       event_bytes;
    bit [127:0]      entry;
    bit [31:0]       value;
    real             before_rate;
    real             after_rate;
    longint unsigned error_cycle;
    int unsigned     waited;
    int unsigned     rnr_naks;
    int unsigned     neighbour_qpns[$];
    dn_send_wqe_t    neighbour_wqes[$];

    h.test_name      = "top_rnr_exhaust_rate";
    h.watchdog_limit = 1_500_000;
    h.seed_from_simulator();
    h.open_captures("top_rnr_exhaust_rate");
    h.a.mem.set_latency(100, 100, 20);
    h.b.mem.set_latency(100, 100, 20);
    h.set_lossy();
    h.count_rnr_naks = 1'b1;
    h.a.model.cfg.timer_tick = TICK_CYCLES;
    h.b.model.cfg.timer_tick = TICK_CYCLES;

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'hff_fffd, 24'd60, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd60, 24'hff_fffd, 1);
    cfg_a.rnr_retry = 3'd2;
    cfg_b.min_rnr   = 5'd2;
    h.connect(GIVE_UP_QP_A, GIVE_UP_QP_B, cfg_a, cfg_b);
    for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
      cfg_a = h.pair_config(PMTU_4096, q % 2, 24'(q * 5000), 24'(q * 19), 1);
      cfg_b = h.pair_config(PMTU_4096, q % 2, 24'(q * 19), 24'(q * 5000), 1);
      h.connect(GIVE_UP_QP_A + 1 + q, GIVE_UP_QP_B + 1 + q, cfg_a, cfg_b);
    end

    h.commit_on_answers();

    // a SEND that B has no receive WQE for, and work behind it
    source = h.a.create_region(700);
    h.fill_region(0, source);
    wqe         = '{default: 0};
    wqe.op      = WOP_SEND;
    wqe.flags   = 8'h01;
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(source, 0, 700);
    h.a.post_send(GIVE_UP_QP_A, wqe);
    for (int unsigned w = 0; w < BEHIND; w++) begin
      h.post_transfer(0, GIVE_UP_QP_A, GIVE_UP_QP_B, (w % 2) ? WOP_READ : WOP_WRITE,
                      h.random.range(1, 3000), 1, 0, 1'b0, w != 2);
    end

    // neighbours stream WRITEs from one region each, topped up until the
    // second window closes
    for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
      stream_sources[q] = h.a.create_region(NEIGHBOUR_BYTES);
      stream_targets[q] = h.b.create_region(NEIGHBOUR_BYTES);
      h.fill_region(0, stream_sources[q]);
      wqe         = '{default: 0};
      wqe.op      = WOP_WRITE;
      wqe.flags   = 8'h01;
      wqe.num_sge = 1;
      wqe.sge0    = h.sge_of(stream_sources[q], 0, NEIGHBOUR_BYTES);
      wqe.raddr   = stream_targets[q].base_va;
      wqe.rkey    = stream_targets[q].key();
      neighbour_qpns.push_back(GIVE_UP_QP_A + 1 + q);
      neighbour_wqes.push_back(wqe);
    end
    h.backlog_run = 1'b1;
    fork
      h.keep_backlog(neighbour_qpns, neighbour_wqes, NEIGHBOUR_WQES / 2, NEIGHBOUR_WQES);
      begin
        // neighbours' rate before the failing QP starts
        repeat (WARM_CYCLES) @(posedge h.clk);
        h.backlog_watch = 1'b1;
        h.meter_begin();
        repeat (WINDOW_CYCLES) @(posedge h.clk);
        before_rate = neighbour_rate();
        h.drain_cqs();

        // the failing QP runs out of RNR retries
        h.a.ring_sq(GIVE_UP_QP_A);
        waited = 0;
        while (h.a.model.qps[GIVE_UP_QP_A].state != QPS_ERROR) begin
          repeat (8) @(posedge h.clk);
          waited += 8;
          if (waited > 200_000) begin
            $fatal(1, "top_rnr_exhaust_rate: QP %0d not in ERROR after %0d cycles (%0d RNR NAKs)",
                   GIVE_UP_QP_A, waited, h.a.model.qps[GIVE_UP_QP_A].rnr_naks_taken);
          end
        end
        error_cycle = h.cycle;

        // and the neighbours' rate after it
        h.meter_begin();
        repeat (WINDOW_CYCLES) @(posedge h.clk);
        after_rate = neighbour_rate();
        for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
          if (h.ran_dry(GIVE_UP_QP_A + 1 + q)) begin
            h.fail($sformatf("neighbour %0d ran out of work inside the window", q));
          end
        end
        h.backlog_watch = 1'b0;
        h.backlog_run   = 1'b0;
      end
    join
    $display("top_rnr_exhaust_rate: neighbours %.2f bytes a cycle before, %.2f after the error at cycle %0d",
             before_rate, after_rate, error_cycle);
    if (after_rate < KEPT_FRACTION * before_rate) begin
      h.fail($sformatf("the neighbours fell from %.2f to %.2f bytes a cycle",
                       before_rate, after_rate));
    end
    if (h.link.a_to_b.sink.frame_count == 0 || before_rate == 0.0) begin
      h.fail("the neighbours sent nothing");
    end
    h.wait_quiet(600_000);

    // status 11 on the SEND, flushes behind it, one QP error event
    // Neighbours may take RNR NAKs of rule R22 at the receive cap, so the
    // counter is checked against every RNR NAK on the link.
    rnr_naks = 0;
    foreach (h.b_rnr_naks[qpn]) begin
      rnr_naks += h.b_rnr_naks[qpn];
    end
    h.b.read_counter(CNT_RNR_NAK, value);
    $display("top_rnr_exhaust_rate: B sent %0d RNR NAKs, %0d of them to QP %0d", value,
             h.b_rnr_naks.exists(GIVE_UP_QP_A) ? h.b_rnr_naks[GIVE_UP_QP_A] : 0, GIVE_UP_QP_A);
    if (value != rnr_naks) begin
      h.fail($sformatf("B counted %0d RNR NAKs and sent %0d", value, rnr_naks));
    end
    if (!h.b_rnr_naks.exists(GIVE_UP_QP_A) || h.b_rnr_naks[GIVE_UP_QP_A] != 3) begin
      h.fail($sformatf("B sent %0d RNR NAKs to QP %0d, expected 3 for two retries",
                       h.b_rnr_naks.exists(GIVE_UP_QP_A) ? h.b_rnr_naks[GIVE_UP_QP_A] : 0,
                       GIVE_UP_QP_A));
    end
    if (h.a.model.qps[GIVE_UP_QP_A].send_completions != BEHIND + 1) begin
      h.fail($sformatf("the model completed %0d of %0d WQEs",
                       h.a.model.qps[GIVE_UP_QP_A].send_completions, BEHIND + 1));
    end
    event_bytes = h.a.mem.read_bytes(h.a.EQ_BASE, 32);
    for (int i = 0; i < 16; i++) begin
      entry[8*i+:8] = event_bytes[i];
    end
    if (entry[7:0] != 8'd2 || entry[15:8] != 8'd11 || entry[55:32] != 24'(GIVE_UP_QP_A) ||
        !entry[127]) begin
      h.fail($sformatf("event queue entry 0 is %032x, expected a QP error event with syndrome 11 for QP %0d",
                       entry, GIVE_UP_QP_A));
    end
    if (event_bytes[31][7]) begin
      h.fail("a second event was written");
    end

    h.finish();
  end

endmodule
