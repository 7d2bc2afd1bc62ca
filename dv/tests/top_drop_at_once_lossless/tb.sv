// ----------------------------------------------------------------------------
// tb.sv
// Requests dropped at once at a full receive buffer, lossless link
// ----------------------------------------------------------------------------
// Forty QPs of A send bulk WRITEs to B over a link that loses nothing, each
// to a region whose rkey B has never loaded, on a slow host. B's forty QPs
// share one context set, so most of their packets wait for a context load.
// Committed WRITEs hold B's RX cells, later requests are refused for room,
// and refused requests hold the refusal cells while they wait for their
// contexts, so further refused requests are dropped at once. The next
// request of such a QP draws a sequence NAK at the dropped PSN, which the
// scoreboard follows with the resend, and the counters must agree with it.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     TICK_CYCLES    = 64;
  localparam int unsigned     SENDERS        = 40;
  localparam int unsigned     QPN_A          = 4200;
  localparam int unsigned     QPN_B          = 4700;
  localparam int unsigned     SET_STRIDE     = 256;
  localparam int unsigned     WRITES         = 3;
  localparam int unsigned     WRITE_MIN      = 16384;
  localparam int unsigned     WRITE_MAX      = 32768;
  localparam int unsigned     SLOW_READ      = 1000;
  localparam int unsigned     HOST_LATENCY   = 300;
  localparam bit [4:0]        MIN_RNR        = 5'd1;
  localparam longint unsigned QUIET_CYCLES   = 1_500_000;
  localparam int unsigned     EVENT_QP       = 2;

  localparam int unsigned     CNT_PARK_DROP  = 6;
  localparam int unsigned     CNT_RNR_NAK    = 9;
  localparam int unsigned     CNT_RETRANSMIT = 10;
  localparam int unsigned     CNT_TIMEOUT    = 11;

  dn_harness h ();

  // QP error events of one side; every one is a failure here
  function automatic int unsigned error_events(int side);
    bit [127:0]  entry;
    int unsigned count;
    count = 0;
    forever begin
      if (side ? !h.b.take_event(entry) : !h.a.take_event(entry)) begin
        break;
      end
      if (entry[7:0] == 8'(EVENT_QP)) begin
        h.fail($sformatf("%s wrote a QP error event for QP %0d", side ? "B" : "A",
                         entry[55:32]));
        count++;
      end
    end
    return count;
  endfunction

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    bit [31:0]       refusals;
    bit [31:0]       rnr_naks;
    bit [31:0]       rewinds;
    bit [31:0]       timeouts;
    int unsigned     errors;
    longint unsigned start;

    h.test_name      = "top_drop_at_once_lossless";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.a.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 50);
    h.b.mem.set_latency(SLOW_READ, HOST_LATENCY, 50);
    h.a.model.cfg.timer_tick = TICK_CYCLES;
    h.b.model.cfg.timer_tick = TICK_CYCLES;

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    for (int unsigned q = 0; q < SENDERS; q++) begin
      cfg_a = h.pair_config(PMTU_4096, q[0], 24'(q * 7919 + 11), 24'(q * 13), 1);
      cfg_b = h.pair_config(PMTU_4096, q[0], 24'(q * 13), 24'(q * 7919 + 11), 1);
      cfg_a.class_id = 3'(q % 8);
      cfg_a.min_rnr  = MIN_RNR;
      cfg_b.min_rnr  = MIN_RNR;
      h.connect(QPN_A + q, QPN_B + q * SET_STRIDE, cfg_a, cfg_b);
    end

    // every WRITE lands in a fresh region of B
    for (int unsigned w = 0; w < WRITES; w++) begin
      for (int unsigned q = 0; q < SENDERS; q++) begin
        h.post_transfer(0, QPN_A + q, QPN_B + q * SET_STRIDE, WOP_WRITE,
                        h.random.range(int'(WRITE_MIN), int'(WRITE_MAX)), h.random.range(1, 2));
      end
    end
    start = h.cycle;
    for (int unsigned q = 0; q < SENDERS; q++) begin
      h.a.ring_sq(QPN_A + q);
    end

    h.wait_quiet(QUIET_CYCLES);
    $display("top_drop_at_once_lossless: the WRITEs were done %0d cycles after the first doorbell",
             h.cycle - start);

    // figures
    h.b.read_counter(CNT_PARK_DROP, refusals);
    h.b.read_counter(CNT_RNR_NAK, rnr_naks);
    h.a.read_counter(CNT_RETRANSMIT, rewinds);
    h.a.read_counter(CNT_TIMEOUT, timeouts);
    $display("top_drop_at_once_lossless: B refused %0d requests (RX_PARK_DROP), sent %0d RNR NAKs and %0d sequence NAKs after drops at once",
             refusals, rnr_naks, h.b.model.drops_at_once());
    $display("top_drop_at_once_lossless: A counts %0d rewinds and %0d timer expiries, and ignored %0d RNR NAKs in a pause",
             rewinds, timeouts, h.a.model.rnr_naks_ignored());

    // the case ran
    if (refusals == 0) begin
      h.fail("B refused no request for room, so the case did not run");
    end else if (h.b.model.drops_at_once() == 0) begin
      h.fail("B dropped no request at once, so the case did not run");
    end

    // no QP reached ERROR
    errors = error_events(0) + error_events(1);
    for (int unsigned q = 0; q < SENDERS; q++) begin
      if (h.a.model.qps[QPN_A + q].state == QPS_ERROR) begin
        h.fail($sformatf("the model moved A's QP %0d to ERROR", QPN_A + q));
      end
    end
    $display("top_drop_at_once_lossless: %0d QP error events", errors);
    h.check_counters();
    h.finish();
  end

endmodule
