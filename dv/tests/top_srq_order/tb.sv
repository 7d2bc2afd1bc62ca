// ----------------------------------------------------------------------------
// tb.sv
// Shared receive queue across an idle, evicted QP
// ----------------------------------------------------------------------------
// Three QPs on B share one SRQ. The third takes SRQ WQEs, goes idle and is
// evicted from the context cache by busy QPs of its set. SENDs then arrive on
// the other two, and at last on the third again. No SRQ WQE may stay held by
// the idle QP, so the SRQ completions on B's receive CQ must name SRQ indices
// 0, 1, 2 and on, in CQ order. SENDs of different QPs are kept apart in time,
// since the SRQ order between QPs is their commit order.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned SRQN         = 3;
  localparam int unsigned SRQ_CQ       = 2;
  localparam int unsigned SRQ_WQES     = 48;
  localparam int unsigned SHARERS      = 3;
  localparam int unsigned SHARER_A     = 130;
  localparam int unsigned SHARER_B     = 730;
  localparam int unsigned IDLE_B       = SHARER_B + 2;
  localparam int unsigned SETS         = 256;
  localparam int unsigned EVICTORS     = 24;
  localparam int unsigned EVICTOR_A    = 2000;
  localparam int unsigned RECV_BYTES   = 4096;

  dn_harness h ();

  // One SEND from sharer s; its receive WQE comes from the SRQ.
  task automatic post_shared_send(int unsigned s, longint unsigned length);
    dn_model_region source;
    dn_send_wqe_t   wqe;
    source = h.a.create_region(length + 8);
    h.fill_region(0, source);
    wqe         = '{default: 0};
    wqe.op      = h.random.percent(50) ? WOP_SEND : WOP_SEND_IMM;
    wqe.flags   = 8'h01;
    wqe.num_sge = 1;
    wqe.imm     = 32'(h.random.next64());
    wqe.sge0    = h.sge_of(source, 0, length);
    h.a.post_send(SHARER_A + s, wqe);
  endtask

  task automatic sends_on(int unsigned s, int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      post_shared_send(s, h.random.range(1, 3000));
    end
    h.a.ring_sq(SHARER_A + s);
    h.wait_quiet(400_000);
  endtask

  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    dn_model_region buffer;
    dn_recv_wqe_t   rwqe;
    int unsigned    next_index;
    int unsigned    srq_cqes;
    dn_cqe_t        cqe;

    h.test_name      = "top_srq_order";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_srq_order");
    h.a.mem.set_latency(100, 100, 20);
    h.b.mem.set_latency(100, 300, 60);

    h.reset_for(8);
    h.bring_up();
    h.board.keep_cqes = 1'b1;
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    h.b.create_cq(SRQ_CQ, 10);
    h.b.create_srq(SRQN, 8);

    // sharers: B's QPs take receive WQEs from the SRQ and complete on SRQ_CQ
    for (int unsigned s = 0; s < SHARERS; s++) begin
      cfg_a = h.pair_config(PMTU_1024, s % 2, 24'(s * 7000 + 1), 24'(s * 3), 1);
      cfg_b = h.pair_config(PMTU_1024, s % 2, 24'(s * 3), cfg_a.sq_psn, 1);
      cfg_b.flags = cfg_b.flags | (8'h1 << QPF_SRQ);
      cfg_b.srqn  = 8'(SRQN);
      cfg_b.rcqn  = 10'(SRQ_CQ);
      h.connect(SHARER_A + s, SHARER_B + s, cfg_a, cfg_b);
    end

    // evictors: B's QPs in the idle sharer's context cache set
    for (int unsigned e = 0; e < EVICTORS; e++) begin
      cfg_a = h.pair_config(PMTU_2048, 1'b0, 24'(e * 100), 24'(e * 9), 1);
      cfg_b = h.pair_config(PMTU_2048, 1'b0, 24'(e * 9), cfg_a.sq_psn, 1);
      h.connect(EVICTOR_A + e, IDLE_B % SETS + SETS * (e + 4), cfg_a, cfg_b);
    end

    for (int unsigned n = 0; n < SRQ_WQES; n++) begin
      buffer    = h.b.create_region(RECV_BYTES);
      h.fill_region(1, buffer);
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(buffer, 0, 1024);
      rwqe.sge1 = h.sge_of(buffer, 1024, RECV_BYTES - 1024);
      h.b.post_srq(SRQN, rwqe);
    end
    h.b.ring_srq(SRQN);

    // the idle sharer takes SRQ WQEs, then the others, one QP at a time
    sends_on(2, 3);
    sends_on(0, 2);
    sends_on(1, 2);

    // the idle sharer's context is evicted
    for (int unsigned r = 0; r < 3; r++) begin
      for (int unsigned e = 0; e < EVICTORS; e++) begin
        h.post_random(0, EVICTOR_A + e, IDLE_B % SETS + SETS * (e + 4), 1'b0, 2000);
        h.a.ring_sq(EVICTOR_A + e);
      end
      repeat (2000) @(posedge h.clk);
    end
    h.wait_quiet(1_000_000);

    // the busy sharers, then the idle one again
    for (int unsigned r = 0; r < 4; r++) begin
      sends_on(r % 2, 1 + r % 3);
    end
    sends_on(2, 2);
    sends_on(0, 1);

    // SRQ completions in SRQ order
    next_index = 0;
    srq_cqes   = 0;
    for (int i = 0; i < h.board.cqe_log[1].size(); i++) begin
      cqe = h.board.cqe_log[1][i];
      if (h.board.cqe_log_cqn[1][i] != SRQ_CQ) begin
        continue;
      end
      srq_cqes++;
      if (!cqe.flags[CQEF_SRQ] || cqe.srqn != 8'(SRQN)) begin
        h.board.mismatch($sformatf("B CQE %s on the SRQ CQ does not name SRQ %0d",
                                   describe_cqe(cqe), SRQN));
      end
      if (cqe.wqe_index != 16'(next_index)) begin
        h.board.mismatch($sformatf("B SRQ completion %0d names SRQ index %0d, expected %0d",
                                   srq_cqes, cqe.wqe_index, next_index));
      end
      next_index = int'(cqe.wqe_index) + 1;
    end
    $display("top_srq_order: %0d SRQ completions checked in order", srq_cqes);
    if (srq_cqes != h.b.model.srqs[SRQN].taken) begin
      h.board.mismatch($sformatf("%0d SRQ completions seen, the model took %0d SRQ WQEs",
                                 srq_cqes, h.b.model.srqs[SRQN].taken));
    end
    h.check_counters();
    h.finish();
  end

endmodule
