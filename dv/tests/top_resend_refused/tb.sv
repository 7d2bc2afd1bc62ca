// ----------------------------------------------------------------------------
// tb.sv
// Resends of requests refused for RX room
// ----------------------------------------------------------------------------
// Forty QPs of A send bulk WRITEs to B, each to a region whose rkey B has
// never loaded, on a slow host, so committed WRITEs hold B's RX cells while
// their keys and translations are filled and later requests are refused for
// room (rule R22). The RNR delay is two short ticks, so a refused request is
// often sent again while the buffer is still full and refused once more, and
// each refusal draws an RNR NAK of its own. The test runs the lossy model,
// reports the timer expiries, RNR NAKs and refusals, and fails when a QP
// reaches ERROR or its work does not complete.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     TICK_CYCLES    = 64;
  localparam int unsigned     SENDERS        = 40;
  localparam int unsigned     QPN_A          = 4200;
  localparam int unsigned     QPN_B          = 4700;
  localparam int unsigned     WRITES         = 3;
  localparam int unsigned     WRITE_MIN      = 16384;
  localparam int unsigned     WRITE_MAX      = 32768;
  localparam int unsigned     SLOW_READ      = 1000;
  localparam int unsigned     HOST_LATENCY   = 300;
  localparam bit [4:0]        TIMEOUT        = 5'd8;
  localparam bit [4:0]        MIN_RNR        = 5'd1;
  localparam longint unsigned QUIET_CYCLES   = 1_500_000;
  localparam int unsigned     EVENT_QP       = 2;

  localparam int unsigned     CNT_PARK_DROP  = 6;
  localparam int unsigned     CNT_RX_DUP     = 7;
  localparam int unsigned     CNT_SEQ_NAK    = 8;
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

  task automatic read_both(int unsigned index, output bit [31:0] value[2]);
    h.a.read_counter(index, value[0]);
    h.b.read_counter(index, value[1]);
  endtask

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_qp      qp;
    bit [31:0]       refusals[2];
    bit [31:0]       rnr_naks[2];
    bit [31:0]       seq_naks[2];
    bit [31:0]       duplicates[2];
    bit [31:0]       rewinds[2];
    bit [31:0]       timeouts[2];
    longint unsigned counted_naks;
    longint unsigned restarts;
    int unsigned     errors;
    longint unsigned start;

    h.test_name      = "top_resend_refused";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.a.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 50);
    h.b.mem.set_latency(SLOW_READ, HOST_LATENCY, 50);
    h.a.model.cfg.timer_tick = TICK_CYCLES;
    h.b.model.cfg.timer_tick = TICK_CYCLES;
    h.set_lossy();
    h.count_rnr_naks = 1'b1;

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    for (int unsigned q = 0; q < SENDERS; q++) begin
      cfg_a = h.pair_config(PMTU_4096, q[0], 24'(q * 7919 + 11), 24'(q * 13), 1);
      cfg_b = h.pair_config(PMTU_4096, q[0], 24'(q * 13), 24'(q * 7919 + 11), 1);
      cfg_a.class_id = 3'(q % 8);
      cfg_a.timeout  = TIMEOUT;
      cfg_a.min_rnr  = MIN_RNR;
      cfg_b.min_rnr  = MIN_RNR;
      h.connect(QPN_A + q, QPN_B + q, cfg_a, cfg_b);
    end
    h.commit_on_answers();

    // every WRITE lands in a fresh region of B
    for (int unsigned w = 0; w < WRITES; w++) begin
      for (int unsigned q = 0; q < SENDERS; q++) begin
        h.post_transfer(0, QPN_A + q, QPN_B + q, WOP_WRITE,
                        h.random.range(int'(WRITE_MIN), int'(WRITE_MAX)), h.random.range(1, 2));
      end
    end
    start = h.cycle;
    for (int unsigned q = 0; q < SENDERS; q++) begin
      h.a.ring_sq(QPN_A + q);
    end

    h.wait_quiet(QUIET_CYCLES);
    $display("top_resend_refused: the WRITEs were done %0d cycles after the first doorbell",
             h.cycle - start);

    // figures
    read_both(CNT_PARK_DROP, refusals);
    read_both(CNT_RNR_NAK, rnr_naks);
    read_both(CNT_SEQ_NAK, seq_naks);
    read_both(CNT_RX_DUP, duplicates);
    read_both(CNT_RETRANSMIT, rewinds);
    read_both(CNT_TIMEOUT, timeouts);
    counted_naks = 0;
    foreach (h.b_rnr_naks[q]) begin
      counted_naks += h.b_rnr_naks[q];
    end
    restarts = 0;
    for (int unsigned q = 0; q < SENDERS; q++) begin
      qp        = h.a.model.qps[QPN_A + q];
      restarts += qp.restarts;
    end
    $display("top_resend_refused: B refused %0d requests (RX_PARK_DROP) and sent %0d RNR NAKs (%0d seen on the link), %0d sequence NAKs, %0d duplicates answered",
             refusals[1], rnr_naks[1], counted_naks, seq_naks[1], duplicates[1]);
    $display("top_resend_refused: A counts %0d timer expiries (TIMEOUT) and %0d rewinds, the model saw %0d restarts",
             timeouts[0], rewinds[0], restarts);
    if (refusals[1] == 0) begin
      h.fail("B refused no request for room, so the case did not run");
    end

    // no QP reached ERROR
    errors = error_events(0) + error_events(1);
    for (int unsigned q = 0; q < SENDERS; q++) begin
      if (h.a.model.qps[QPN_A + q].state == QPS_ERROR) begin
        h.fail($sformatf("the model moved A's QP %0d to ERROR", QPN_A + q));
      end
    end
    $display("top_resend_refused: %0d QP error events", errors);
    h.finish();
  end

endmodule
