// ----------------------------------------------------------------------------
// tb.sv
// Line rate beside a QP whose every lkey check fails
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     QPS             = 64;
  localparam int unsigned     FAILING         = 17;
  localparam int unsigned     WQES_PER_QP     = 6;
  localparam int unsigned     LATE_WQES       = 4;
  localparam longint unsigned MESSAGE_BYTES   = 32768;
  localparam int unsigned     HOST_LATENCY    = 400;
  localparam int unsigned     WARM_CYCLES     = 4000;
  localparam int unsigned     WINDOW_CYCLES   = 100000;
  localparam real             TARGET          = 78.0;
  localparam int unsigned     LINE_MILLIBYTES = 78125;
  localparam bit [7:0]        LOCAL_PROTECTION = 8'd3;
  localparam bit [7:0]        EVENT_QP_ERROR  = 8'd2;

  dn_harness h ();

  dn_model_region source[QPS];
  dn_model_region target[QPS];

  // A WRITE whose lkey carries the wrong tag, so its check fails on the
  // tag alone while the PD, range and rights are all good.
  function automatic dn_send_wqe_t write_of(int unsigned q, bit signaled, bit bad_key);
    dn_send_wqe_t wqe;
    wqe         = '{default: 0};
    wqe.op      = WOP_WRITE;
    wqe.flags   = signaled ? 8'h01 : 8'h00;
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(source[q], 0, MESSAGE_BYTES);
    wqe.raddr   = target[q].base_va;
    wqe.rkey    = target[q].key();
    if (bad_key) begin
      wqe.sge0.lkey[7:0] = ~wqe.sge0.lkey[7:0];
    end
    return wqe;
  endfunction

  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    bit [127:0]     entry;
    int unsigned    events;
    int unsigned    failing_qpn;
    real            rate;

    h.test_name      = "top_line_rate_key_fail";
    h.watchdog_limit = 1_500_000;
    h.seed_from_simulator();
    failing_qpn = 100 + FAILING;

    // 400-cycle host on both sides, the MAC at 200 Gb/s
    h.a.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 0);
    h.b.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 0);
    h.link.a_to_b.sink.set_backpressure_rate(LINE_MILLIBYTES);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    for (int unsigned q = 0; q < QPS; q++) begin
      cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'(q * 5000), 24'(q * 3), 1);
      cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'(q * 3), 24'(q * 5000), 1);
      h.connect(100 + q, 700 + q, cfg_a, cfg_b);
      source[q] = h.a.create_region(MESSAGE_BYTES);
      target[q] = h.b.create_region(MESSAGE_BYTES);
      h.fill_region(0, source[q]);
    end

    // 63 QPs of good WRITEs, and the failing QP's WRITEs, all signaled
    for (int unsigned w = 0; w < WQES_PER_QP; w++) begin
      for (int unsigned q = 0; q < QPS; q++) begin
        if (q == FAILING) begin
          h.a.post_send(100 + q, write_of(q, 1'b1, 1'b1));
        end else begin
          h.a.post_send(100 + q, write_of(q, w == WQES_PER_QP - 1, 1'b0));
        end
      end
    end

    // The first WRITE completes with a local protection error, then the
    // others are flushed in post order.
    h.a.model.doorbell_sq(failing_qpn, h.a.rings[failing_qpn].sq_producer);
    h.a.model.fail_next_send(failing_qpn, LOCAL_PROTECTION);
    for (int unsigned q = 0; q < QPS; q++) begin
      h.a.ring_sq(100 + q);
    end

    // measure at A's transmit port, posting more to the failing QP midway
    h.link.a_to_b.sink.wait_frames(1);
    repeat (WARM_CYCLES) @(posedge h.clk);
    h.link.a_to_b.sink.window_begin();
    repeat (WINDOW_CYCLES / 2) @(posedge h.clk);
    for (int unsigned w = 0; w < LATE_WQES; w++) begin
      h.a.post_send(failing_qpn, write_of(FAILING, 1'b1, 1'b1));
    end
    h.a.ring_sq(failing_qpn);
    h.drain_cqs();
    repeat (WINDOW_CYCLES - WINDOW_CYCLES / 2) @(posedge h.clk);
    rate = h.link.a_to_b.sink.window_rate();
    $display("line_rate_key_fail_bytes_per_cycle = %0.2f", rate);
    $display("top_line_rate_key_fail: %0d frames in %0d cycles",
             h.link.a_to_b.sink.window_frames, h.link.a_to_b.sink.window_cycles());
    if (rate < TARGET) begin
      $error("top_line_rate_key_fail: %0.2f frame bytes per cycle is below the target of %0.1f",
             rate, TARGET);
    end

    h.wait_quiet(600_000);

    // one QP error event on A naming the failing QP with the CQE status
    events = 0;
    while (h.a.take_event(entry)) begin
      events++;
      $display("top_line_rate_key_fail: A event type %0d syndrome %0d QP %0d", entry[7:0],
               entry[15:8], entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR || entry[15:8] != LOCAL_PROTECTION ||
          entry[55:32] != 24'(failing_qpn)) begin
        h.board.mismatch($sformatf("A event type %0d syndrome %0d QP %0d, expected type %0d syndrome %0d QP %0d",
                                   entry[7:0], entry[15:8], entry[55:32], EVENT_QP_ERROR,
                                   LOCAL_PROTECTION, failing_qpn));
      end
    end
    if (events != 1) begin
      h.board.mismatch($sformatf("A wrote %0d events, expected one QP error event", events));
    end
    if (h.b.take_event(entry)) begin
      h.board.mismatch($sformatf("B wrote event type %0d for QP %0d", entry[7:0], entry[55:32]));
    end

    h.check_counters();
    h.finish();
  end

endmodule
