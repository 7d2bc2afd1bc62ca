// ----------------------------------------------------------------------------
// tb.sv
// Atomics in the build without atomics
// ----------------------------------------------------------------------------
// Both engines are the build without atomics. A's first WQE on two QPs is a
// FETCH_ADD and a compare-and-swap, which must complete with status 2 and
// take the QP to ERROR, flushing the WRITE behind. A FETCH_ADD request that
// the testbench puts on B's receive port must be answered with a NAK invalid
// request at its PSN, move B's QP to ERROR and leave the counter as it was.
// That NAK is dropped on the link, because A's QP never sent the request,
// and its MSN, which the specification leaves open, is not compared. A
// third pair runs ordinary traffic throughout. The frame and error counters
// are not compared, since the link does not see the frame put on B's port.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned LOCAL_QP_A      = 120;
  localparam int unsigned LOCAL_QP_B      = 720;
  localparam int unsigned TRAFFIC_QP_A    = 122;
  localparam int unsigned TRAFFIC_QP_B    = 722;
  localparam int unsigned REMOTE_QP_A     = 123;
  localparam int unsigned REMOTE_QP_B     = 723;
  localparam bit [7:0]    LOCAL_QP_ERROR  = 8'd2;
  localparam bit [7:0]    NAK_INVALID     = 8'h61;
  localparam bit [7:0]    EVENT_QP_ERROR  = 8'd2;
  localparam int unsigned NAK_CYCLES      = 20_000;

  dn_harness h ();

  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    dn_qp_config    remote_cfg_b;
    dn_model_region counter;
    dn_model_region buffer;
    dn_recv_wqe_t   rwqe;
    dn_roce_packet  request;
    dn_roce_packet  expected;
    dn_bytes_t      data;
    bit [127:0]     entry;
    bit [63:0]      original;
    int unsigned    a_events;
    int unsigned    b_events;
    int unsigned    waited;

    h.test_name      = "top_no_atomic";
    h.watchdog_limit = 1_000_000;
    h.seed_from_simulator();
    h.open_captures("top_no_atomic");
    h.a.mem.set_latency(100, 100, 20);
    h.b.mem.set_latency(100, 100, 20);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    for (int unsigned q = 0; q < 4; q++) begin
      cfg_a = h.pair_config(PMTU_2048, 1'b0, 24'(q * 6000 + 9), 24'(q * 70), 1);
      cfg_b = h.pair_config(PMTU_2048, 1'b0, 24'(q * 70), 24'(q * 6000 + 9), 1);
      h.connect(LOCAL_QP_A + q, LOCAL_QP_B + q, cfg_a, cfg_b);
      if (q == 3) begin
        remote_cfg_b = cfg_b;
      end
    end

    // ordinary traffic beside the errors
    for (int unsigned w = 0; w < 12; w++) begin
      h.post_random(0, TRAFFIC_QP_A, TRAFFIC_QP_B, 1'b0, 5000);
      h.post_random(1, TRAFFIC_QP_B, TRAFFIC_QP_A, 1'b0, 5000);
    end
    h.a.ring_sq(TRAFFIC_QP_A);
    h.b.ring_sq(TRAFFIC_QP_B);

    // an atomic WQE at the head of two QPs, each with a WRITE behind it
    for (int unsigned q = 0; q < 2; q++) begin
      h.post_transfer(0, LOCAL_QP_A + q, LOCAL_QP_B + q, q ? WOP_CMP_SWAP : WOP_FETCH_ADD, 8, 1);
      h.post_transfer(0, LOCAL_QP_A + q, LOCAL_QP_B + q, WOP_WRITE, 1500, 2);
      h.a.model.doorbell_sq(LOCAL_QP_A + q, h.a.rings[LOCAL_QP_A + q].sq_producer);
      h.a.model.fail_next_send(LOCAL_QP_A + q, LOCAL_QP_ERROR);
      h.a.ring_sq(LOCAL_QP_A + q);
    end

    // a FETCH_ADD request at B's expected PSN, as A's QP would send it
    counter = h.b.create_region(64);
    h.fill_region(1, counter);
    original = h.b.mem.read64(counter.pages[0] + 8);
    buffer = h.b.create_region(256);
    rwqe      = '{default: 0};
    rwqe.sge0 = h.sge_of(buffer, 0, 256);
    h.b.post_recv(REMOTE_QP_B, rwqe);
    h.b.ring_rq(REMOTE_QP_B);
    h.board.set_aside(1, REMOTE_QP_B);
    h.link.b_to_a.drop_match(OP_ACKNOWLEDGE, REMOTE_QP_A, -1);
    request                 = h.a.model.skeleton(h.a.model.qps[REMOTE_QP_A]);
    request.opcode          = OP_FETCH_ADD;
    request.psn             = remote_cfg_b.epsn;
    request.ackreq          = 1'b1;
    request.atomic_va       = counter.base_va + 8;
    request.atomic_rkey     = counter.key();
    request.atomic_swap_add = 64'd1;
    h.link.a_to_b.source.send(request.pack());

    // B's answer
    waited = 0;
    while (h.board.aside_frames[1].size() == 0 && waited < NAK_CYCLES) begin
      @(posedge h.clk);
      waited++;
    end
    if (h.board.aside_frames[1].size() == 0) begin
      h.board.mismatch($sformatf("B did not answer the FETCH_ADD within %0d cycles", NAK_CYCLES));
    end else begin
      data     = h.board.aside_frames[1].pop_front();
      expected = h.b.model.make_ack(h.b.model.qps[REMOTE_QP_B], remote_cfg_b.epsn, 24'd0);
      expected.aeth_syndrome = NAK_INVALID;
      expected.msn_free      = 1'b1;
      $display("top_no_atomic: B answered the FETCH_ADD after %0d cycles", waited);
      void'(h.board.same_frame(1, expected, data));
    end
    h.b.model.set_state(REMOTE_QP_B, QPS_ERROR);

    h.wait_quiet(400_000);
    if (h.board.aside_frames[1].size() != 0) begin
      h.board.mismatch($sformatf("B sent %0d more frames from QP %0d",
                                 h.board.aside_frames[1].size(), REMOTE_QP_B));
    end
    if (h.b.mem.read64(counter.pages[0] + 8) != original) begin
      h.board.mismatch("the refused FETCH_ADD changed the counter on B");
    end

    // QP error events: two on A with status 2, one on B
    a_events = 0;
    while (h.a.take_event(entry)) begin
      $display("top_no_atomic: A event type %0d syndrome %0d QP %0d", entry[7:0], entry[15:8],
               entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR || entry[15:8] != LOCAL_QP_ERROR ||
          !(entry[55:32] inside {LOCAL_QP_A, LOCAL_QP_A + 1})) begin
        h.board.mismatch("A wrote an event other than a QP error of status 2 for an atomic QP");
      end
      a_events++;
    end
    b_events = 0;
    while (h.b.take_event(entry)) begin
      $display("top_no_atomic: B event type %0d syndrome %0d QP %0d", entry[7:0], entry[15:8],
               entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR || entry[55:32] != REMOTE_QP_B) begin
        h.board.mismatch("B wrote an event other than a QP error for the refused QP");
      end
      b_events++;
    end
    if (a_events != 2 || b_events != 1) begin
      h.board.mismatch($sformatf("%0d events on A and %0d on B, expected 2 and 1", a_events,
                                 b_events));
    end

    h.finish();
  end

endmodule
