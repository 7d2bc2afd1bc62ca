// ----------------------------------------------------------------------------
// tb.sv
// QP moved to ERROR with deep queues and posts after the error
// ----------------------------------------------------------------------------
// The link holds every frame of the failing QP, so nothing of it is
// acknowledged when QP_MODIFY moves it to ERROR. Every posted send and receive
// WQE, and every one posted after the error, must then complete once with
// status 4 in post order, and A must write one QP error event, while the
// neighbouring QPs keep running.
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned ERROR_QP_A    = 70;
  localparam int unsigned ERROR_QP_B    = 670;
  localparam int unsigned NEIGHBOURS    = 3;
  localparam int unsigned SEND_DEPTH    = 48;
  localparam int unsigned RECV_DEPTH    = 40;
  localparam int unsigned LATE_POSTS    = 12;
  localparam int unsigned HOLD_CYCLES   = 60_000;
  localparam int unsigned NEIGHBOUR_WQES = 60;

  dn_harness h ();

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  buffer;
    dn_recv_wqe_t    rwqe;
    dn_bytes_t       event_bytes;
    bit [127:0]      entry;
    longint unsigned frames_before;
    longint unsigned neighbour_frames;
    int unsigned     waited;

    h.test_name      = "top_error_flush";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_error_flush");
    h.a.mem.set_latency(100, 150, 50);
    h.b.mem.set_latency(100, 150, 50);

    // The models take frames as the link delivers them, since it holds the
    // failing QP's frames.
    h.set_lossy();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    // The failing QP never times out, so the held frames cause no rewind.
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'hff_ffe0, 24'd300, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd300, 24'hff_ffe0, 1);
    cfg_a.timeout     = 5'd0;
    cfg_a.sq_log      = 7;
    cfg_a.rq_log      = 7;
    cfg_a.slot_budget = 8'(SEND_DEPTH + LATE_POSTS);
    cfg_a.prefetch    = 4'd15;
    h.connect(ERROR_QP_A, ERROR_QP_B, cfg_a, cfg_b);
    for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
      cfg_a = h.pair_config(PMTU_2048, q % 2, 24'(q * 4000), 24'(q * 11), 1);
      cfg_b = h.pair_config(PMTU_2048, q % 2, 24'(q * 11), 24'(q * 4000), 1);
      h.connect(71 + q, 671 + q, cfg_a, cfg_b);
    end

    // the neighbours may meet the receive cap (rule R22)
    h.commit_on_answers();
    h.link.a_to_b.delay_match(-1, ERROR_QP_B, -1, HOLD_CYCLES, 0, 0);

    // deep send and receive queues on the failing QP; every sixth WQE is a
    // READ, so the READ credit never holds the queue back
    for (int unsigned w = 0; w < SEND_DEPTH; w++) begin
      h.post_transfer(0, ERROR_QP_A, ERROR_QP_B,
                      (w % 6 == 5) ? WOP_READ : (w % 2) ? WOP_SEND : WOP_WRITE,
                      h.random.range(0, 3000), h.random.range(1, 4), 0, 1'b0,
                      h.random.percent(70));
    end
    buffer = h.a.create_region(4096);
    for (int unsigned w = 0; w < RECV_DEPTH; w++) begin
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(buffer, 0, 4096);
      h.a.post_recv(ERROR_QP_A, rwqe);
    end
    h.a.ring_rq(ERROR_QP_A);
    for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
      for (int unsigned w = 0; w < NEIGHBOUR_WQES; w++) begin
        h.post_random(0, 71 + q, 671 + q, 1'b0, 6000);
      end
    end
    h.a.ring_sq(ERROR_QP_A);
    for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
      h.a.ring_sq(71 + q);
    end

    // every request of the failing QP has left A and is held on the link
    waited = 0;
    while (h.a.model.qps[ERROR_QP_A].sq_built != h.a.model.qps[ERROR_QP_A].sq_doorbell ||
           h.a.model.qps[ERROR_QP_A].expected_requests.size() != 0) begin
      @(posedge h.clk);
      waited++;
      if (waited > HOLD_CYCLES / 2) begin
        $fatal(1, "top_error_flush: the failing QP had not sent its work after %0d cycles",
               waited);
      end
    end

    // error, then posts after it
    frames_before = h.link.a_to_b.sink.frame_count;
    h.a.modify_qp(ERROR_QP_A, QPS_ERROR, 1'b0, 0, 1'b0, 0);
    for (int unsigned w = 0; w < LATE_POSTS; w++) begin
      h.post_transfer(0, ERROR_QP_A, ERROR_QP_B, (w % 2) ? WOP_WRITE : WOP_READ, 100 + w, 1,
                      0, 1'b0, w % 3 != 0);
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(buffer, 0, 4096);
      h.a.post_recv(ERROR_QP_A, rwqe);
    end
    h.a.ring_sq(ERROR_QP_A);
    h.a.ring_rq(ERROR_QP_A);
    h.wait_quiet(2_000_000);

    // the neighbours kept sending after the error
    neighbour_frames = h.link.a_to_b.sink.frame_count - frames_before;
    $display("top_error_flush: %0d frames left A after the error", neighbour_frames);
    if (h.a.model.qps[ERROR_QP_A].send_completions != SEND_DEPTH + LATE_POSTS ||
        h.a.model.qps[ERROR_QP_A].recv_completions != RECV_DEPTH + LATE_POSTS) begin
      $error("top_error_flush: the model expected %0d send and %0d receive completions",
             h.a.model.qps[ERROR_QP_A].send_completions,
             h.a.model.qps[ERROR_QP_A].recv_completions);
    end

    // one QP error event for the failing QP
    event_bytes = h.a.mem.read_bytes(h.a.EQ_BASE, 32);
    for (int i = 0; i < 16; i++) begin
      entry[8*i+:8] = event_bytes[i];
    end
    if (entry[7:0] != 8'd2 || entry[55:32] != 24'(ERROR_QP_A) || !entry[127]) begin
      $error("top_error_flush: event queue entry 0 is %032x, expected a QP error event for QP %0d",
             entry, ERROR_QP_A);
    end
    if (event_bytes[31][7]) begin
      $error("top_error_flush: a second event was written");
    end

    h.finish();
  end

endmodule
