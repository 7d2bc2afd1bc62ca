// ----------------------------------------------------------------------------
// tb.sv
// SRQ SEND cut by a QP error behind the QP's earlier SEND
// ----------------------------------------------------------------------------
// B's QPs take receive WQEs of 48 KB from one SRQ, and B's host answers reads
// of the SRQ ring 5,000 cycles later than other reads. In each case A sends a
// SEND of 200 bytes and then one of 48 KB at PMTU 1,024 to a fresh QP of B,
// and the link gives B one packet about every 190 cycles. Once 1, 2, 4 or 8
// packets of the long SEND have reached B, B's QP goes to ERROR. The QP's two
// SRQ CQEs must be written in the order the QP took the WQEs (specification,
// sections 8.2 and 8.5), and each completes with success only if B
// acknowledged its SEND. A healthy QP of the SRQ then completes a SEND on
// every WQE left.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned CASES          = 4;
  localparam int unsigned FIRST_A        = 200;
  localparam int unsigned FIRST_B        = 700;
  localparam int unsigned HEALTHY_A      = 199;
  localparam int unsigned HEALTHY_B      = 699;
  localparam int unsigned CQ             = 1;
  localparam int unsigned SRQN           = 3;
  localparam int unsigned SRQ_LOG        = 4;
  localparam int unsigned LEFT_OVER      = 4;
  localparam int unsigned SRQ_WQES       = 2 * CASES + LEFT_OVER;
  localparam int unsigned WQE_BYTES      = 48 * 1024;
  localparam int unsigned SHORT_SEND     = 200;
  localparam int unsigned LONG_SEND      = 48 * 1024;
  localparam int unsigned SRQ_DELAY      = 5000;
  localparam int unsigned GAP_LOW        = 170;
  localparam int unsigned GAP_HIGH       = 190;
  localparam int unsigned WAIT_LIMIT     = 100_000;
  localparam bit [7:0]    EVENT_QP_ERROR = 8'd2;

  dn_harness h ();

  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("top_srq_cut_order: %s", message);
  endfunction

  // frames taken by B's receive port
  longint unsigned b_rx_frames = 0;

  always @(posedge h.clk) begin
    if (h.b_rx_tvalid === 1'b1 && h.b_rx_tready === 1'b1 && h.b_rx_tlast === 1'b1) begin
      b_rx_frames++;
    end
  end

  function automatic void post_send_of(int unsigned qpn, int unsigned length);
    dn_model_region source;
    dn_send_wqe_t   wqe;
    source = h.a.create_region(length);
    h.fill_region(0, source);
    wqe         = '{default: 0};
    wqe.op      = WOP_SEND;
    wqe.flags   = 8'h01;
    wqe.num_sge = 8'd1;
    wqe.sge0    = h.sge_of(source, 0, length);
    h.a.post_send(qpn, wqe);
  endfunction

  function automatic dn_qp_config srq_config(dn_qp_config cfg);
    cfg.flags = cfg.flags | (8'h1 << QPF_SRQ);
    cfg.srqn  = 8'(SRQN);
    return cfg;
  endfunction

  task automatic run_case(int unsigned number, int unsigned cut);
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    int unsigned     qa;
    int unsigned     qb;
    longint unsigned frames_before;
    int unsigned     waited;

    qa    = FIRST_A + number;
    qb    = FIRST_B + number;
    cfg_a = h.pair_config(PMTU_1024, number % 2, 24'(5000 * number + 11),
                          24'(700 * number + 3), CQ);
    cfg_b = h.pair_config(PMTU_1024, number % 2, 24'(700 * number + 3),
                          24'(5000 * number + 11), CQ);
    cfg_a.timeout = 5'd0;
    h.connect(qa, qb, cfg_a, srq_config(cfg_b));

    post_send_of(qa, SHORT_SEND);
    post_send_of(qa, LONG_SEND);
    frames_before = b_rx_frames;
    h.a.ring_sq(qa);

    waited = 0;
    while (b_rx_frames < frames_before + 1 + cut) begin
      @(posedge h.clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        $fatal(1, "top_srq_cut_order: case %0d: B took %0d frames", number,
               b_rx_frames - frames_before);
      end
    end
    $display("top_srq_cut_order: case %0d, B's QP %0d to ERROR at cycle %0d after %0d packets of the long SEND",
             number, qb, h.cycle, cut);
    h.b.modify_qp(qb, QPS_ERROR, 1'b0, 0, 1'b0, 0);

    // A's QP never hears of the rest, so it goes to ERROR once the link
    // has delivered every frame
    h.link.a_to_b.wait_idle();
    repeat (2000) @(posedge h.clk);
    h.a.modify_qp(qa, QPS_ERROR, 1'b0, 0, 1'b0, 0);
    h.wait_quiet(200_000);
  endtask

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  buffer;
    dn_recv_wqe_t    rwqe;
    bit [127:0]      entry;
    int unsigned     events[int unsigned];
    int unsigned     qpn;
    int unsigned     cuts[CASES];
    longint unsigned ring_low;

    h.test_name      = "top_srq_cut_order";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(CQ, 8);
    h.b.create_cq(CQ, 8);
    h.b.create_srq(SRQN, SRQ_LOG);

    // The cut QPs' buffers may hold data placed before the error or not.
    for (int unsigned n = 0; n < SRQ_WQES; n++) begin
      buffer    = h.b.create_region(WQE_BYTES, 0, 1'b0, 1'b1, 8'h8f, 16'd1, n >= 2 * CASES);
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(buffer, 0, WQE_BYTES);
      h.b.post_srq(SRQN, rwqe);
    end
    h.b.ring_srq(SRQN);

    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'd90, 24'd40, CQ);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd40, 24'd90, CQ);
    h.connect(HEALTHY_A, HEALTHY_B, cfg_a, srq_config(cfg_b));

    ring_low = h.b.srq_rings[SRQN].base;
    h.b.mem.add_read_delay(ring_low, ring_low + (RECV_WQE_BYTES << SRQ_LOG) - 1, SRQ_DELAY);
    h.link.a_to_b.source.set_gap(GAP_LOW, GAP_HIGH);

    cuts = '{1, 2, 4, 8};
    for (int unsigned number = 0; number < CASES; number++) begin
      run_case(number, cuts[number]);
    end

    // the WQEs left, on the healthy QP
    h.b.mem.clear_read_delays();
    h.link.a_to_b.source.set_gap(0, 0);
    for (int unsigned n = 0; n < LEFT_OVER; n++) begin
      post_send_of(HEALTHY_A, h.random.range(1, 3000));
    end
    h.a.ring_sq(HEALTHY_A);
    h.wait_quiet(200_000);

    // one QP error event for each failed QP on either side
    while (h.b.take_event(entry)) begin
      qpn = int'(entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR || qpn < FIRST_B || qpn >= FIRST_B + CASES) begin
        fail($sformatf("B wrote event type %0d syndrome %0d for QP or CQ %0d", entry[7:0],
                       entry[15:8], qpn));
      end else begin
        events[qpn] = events.exists(qpn) ? events[qpn] + 1 : 1;
      end
    end
    while (h.a.take_event(entry)) begin
      qpn = int'(entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR || qpn < FIRST_A || qpn >= FIRST_A + CASES) begin
        fail($sformatf("A wrote event type %0d syndrome %0d for QP or CQ %0d", entry[7:0],
                       entry[15:8], qpn));
      end else begin
        events[qpn] = events.exists(qpn) ? events[qpn] + 1 : 1;
      end
    end
    for (int unsigned number = 0; number < CASES; number++) begin
      for (int side = 0; side < 2; side++) begin
        qpn = side ? FIRST_B + number : FIRST_A + number;
        if (!events.exists(qpn) || events[qpn] != 1) begin
          fail($sformatf("%s wrote %0d QP error events for QP %0d, expected one",
                         side ? "B" : "A", events.exists(qpn) ? events[qpn] : 0, qpn));
        end
      end
    end
    h.failures += errors;
    h.finish();
  end

endmodule
