// ----------------------------------------------------------------------------
// tb.sv
// SENDs to an empty receive queue, then RNR retry exhaustion
// ----------------------------------------------------------------------------
// A SEND reaches a responder with no receive WQE and is refused twice with an
// RNR NAK before software posts one. It must then be delivered exactly once,
// and the WQEs behind it must follow in order. A second QP, allowed one RNR
// retry, is refused until it gives up: its SEND completes with status 11, the
// WQEs behind it are flushed, and the neighbouring QPs run on.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     WAIT_QP_A      = 100;
  localparam int unsigned     WAIT_QP_B      = 700;
  localparam int unsigned     GIVE_UP_QP_A   = 101;
  localparam int unsigned     GIVE_UP_QP_B   = 701;
  localparam int unsigned     NEIGHBOURS     = 3;
  localparam int unsigned     NEIGHBOUR_WQES = 40;
  localparam int unsigned     REFUSALS       = 2;
  localparam bit [4:0]        RNR_CODE       = 5'd3;
  localparam int unsigned     CNT_RNR_NAK    = 9;

  dn_harness h ();

  // A SEND of length bytes with no receive WQE posted for it; returns the
  // buffer a receive WQE for it would use
  function automatic dn_model_region post_bare_send(int unsigned qpn, longint unsigned length);
    dn_model_region source;
    dn_model_region target;
    dn_send_wqe_t   wqe;
    source = h.a.create_region(length);
    target = h.b.create_region(length + 64);
    h.fill_region(0, source);
    h.fill_region(1, target);
    wqe         = '{default: 0};
    wqe.op      = WOP_SEND;
    wqe.flags   = 8'h01;
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(source, 0, length);
    h.a.post_send(qpn, wqe);
    return target;
  endfunction

  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    dn_model_region targets[2];
    dn_recv_wqe_t   rwqe;
    dn_bytes_t      event_bytes;
    bit [127:0]     entry;
    bit [31:0]      value;
    int unsigned    waited;
    int unsigned    rnr_naks;

    h.test_name      = "top_rnr_retry";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_rnr_retry");
    h.a.mem.set_latency(100, 100, 20);
    h.b.mem.set_latency(100, 100, 20);
    h.set_lossy();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'hff_fffe, 24'd40, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd40, 24'hff_fffe, 1);
    cfg_b.min_rnr = RNR_CODE;
    h.connect(WAIT_QP_A, WAIT_QP_B, cfg_a, cfg_b);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'd9000, 24'd50, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd50, 24'd9000, 1);
    cfg_a.rnr_retry = 3'd1;
    cfg_b.min_rnr   = 5'd1;
    h.connect(GIVE_UP_QP_A, GIVE_UP_QP_B, cfg_a, cfg_b);
    for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
      cfg_a = h.pair_config(PMTU_2048, q % 2, 24'(q * 100), 24'(q * 9), 1);
      cfg_b = h.pair_config(PMTU_2048, q % 2, 24'(q * 9), 24'(q * 100), 1);
      h.connect(102 + q, 702 + q, cfg_a, cfg_b);
    end

    // the neighbours may meet the receive cap, which also refuses with an
    // RNR NAK (rule R22)
    h.commit_on_answers();

    // a three-packet SEND, a WRITE and a one-packet SEND behind it
    targets[0] = post_bare_send(WAIT_QP_A, 3000);
    h.post_transfer(0, WAIT_QP_A, WAIT_QP_B, WOP_WRITE, 2000, 1);
    targets[1] = post_bare_send(WAIT_QP_A, 100);

    // the QP that gives up: a SEND, then a WRITE, a READ and a SEND
    void'(post_bare_send(GIVE_UP_QP_A, 500));
    h.post_transfer(0, GIVE_UP_QP_A, GIVE_UP_QP_B, WOP_WRITE, 700, 1);
    h.post_transfer(0, GIVE_UP_QP_A, GIVE_UP_QP_B, WOP_READ, 1500, 1);
    void'(post_bare_send(GIVE_UP_QP_A, 60));

    for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
      for (int unsigned w = 0; w < NEIGHBOUR_WQES; w++) begin
        h.post_random(0, 102 + q, 702 + q, 1'b0, 6000);
      end
    end
    h.a.ring_sq(WAIT_QP_A);
    h.a.ring_sq(GIVE_UP_QP_A);
    for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
      h.a.ring_sq(102 + q);
    end

    // post the receive WQEs once B has refused the SEND twice; the RNR
    // delay of 8 ticks leaves thousands of cycles before the next try
    waited = 0;
    while (h.b.model.qps[WAIT_QP_B].rnr_naks_sent < REFUSALS ||
           h.b.model.qps[WAIT_QP_B].naks_allowed.size() != 0) begin
      @(posedge h.clk);
      waited++;
      if (waited > 200_000) begin
        $fatal(1, "top_rnr_retry: B refused the SEND %0d times in %0d cycles",
               h.b.model.qps[WAIT_QP_B].rnr_naks_sent, waited);
      end
    end
    for (int unsigned n = 0; n < 2; n++) begin
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(targets[n], 0, targets[n].length);
      h.b.post_recv(WAIT_QP_B, rwqe);
    end
    h.b.ring_rq(WAIT_QP_B);
    h.wait_quiet(1_500_000);

    // counters and the error event of the QP that gave up
    h.b.read_counter(CNT_RNR_NAK, value);
    $display("top_rnr_retry: B sent %0d RNR NAKs, the model allowed %0d and %0d", value,
             h.b.model.qps[WAIT_QP_B].rnr_naks_sent, h.b.model.qps[GIVE_UP_QP_B].rnr_naks_sent);
    if (h.b.model.qps[WAIT_QP_B].rnr_naks_sent != REFUSALS) begin
      $error("top_rnr_retry: the waiting SEND was refused %0d times, the test needs %0d",
             h.b.model.qps[WAIT_QP_B].rnr_naks_sent, REFUSALS);
    end
    rnr_naks = 0;
    foreach (h.b.model.qps[q]) begin
      rnr_naks += h.b.model.qps[q].rnr_naks_sent;
    end
    if (value != rnr_naks) begin
      $error("top_rnr_retry: B counts %0d RNR NAKs but sent %0d", value, rnr_naks);
    end
    if (h.a.model.qps[GIVE_UP_QP_A].state != QPS_ERROR) begin
      $error("top_rnr_retry: QP %0d did not give up", GIVE_UP_QP_A);
    end
    event_bytes = h.a.mem.read_bytes(h.a.EQ_BASE, 32);
    for (int i = 0; i < 16; i++) begin
      entry[8*i+:8] = event_bytes[i];
    end
    if (entry[7:0] != 8'd2 || entry[15:8] != 8'd11 || entry[55:32] != 24'(GIVE_UP_QP_A) ||
        !entry[127]) begin
      $error("top_rnr_retry: event queue entry 0 is %032x, expected a QP error event with syndrome 11 for QP %0d",
             entry, GIVE_UP_QP_A);
    end
    if (event_bytes[31][7]) begin
      $error("top_rnr_retry: a second event was written");
    end

    h.finish();
  end

endmodule
