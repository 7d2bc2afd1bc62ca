// ----------------------------------------------------------------------------
// dn_srq_error_race.sv
// SRQ SENDs in flight as their QPs move to ERROR
// ----------------------------------------------------------------------------
module dn_srq_error_race
  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;
  import dn_board_pkg::*;
#(
  parameter string       NAME         = "top_srq_error_event",
  parameter bit          SLOW         = 1'b1,
  parameter bit          BUSY         = 1'b0,
  parameter int unsigned READ_CYCLES  = 600,
  parameter int unsigned WRITE_CYCLES = 1500
) ();

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned SRQN           = 3;
  localparam int unsigned SRQ_LOG        = 8;
  localparam int unsigned SRQ_WQES       = 240;
  localparam int unsigned WQE_BYTES      = 1024;
  localparam int unsigned SEND_CQ        = 1;
  localparam int unsigned RECV_CQ        = 2;
  localparam int unsigned CQ_LOG         = 10;
  localparam int unsigned FAILING        = 4;
  localparam int unsigned SENDS          = 40;
  localparam int unsigned SEND_LONGEST   = 1000;
  localparam int unsigned FAIL_A         = 300;
  localparam int unsigned FAIL_B         = 900;
  localparam int unsigned HEALTHY_A      = 299;
  localparam int unsigned HEALTHY_B      = 899;
  localparam int unsigned WRITERS        = 6;
  localparam int unsigned WRITER_A       = 400;
  localparam int unsigned WRITER_B       = 1000;
  localparam int unsigned WRITES         = 12;
  localparam int unsigned WRITE_BYTES    = 8192;
  localparam int unsigned MODIFY_FIRST   = SLOW ? 1200 : 900;
  localparam int unsigned MODIFY_STEP    = SLOW ? 400 : 300;
  localparam int unsigned QUIET_CYCLES   = 3000;
  localparam int unsigned QUIET_LIMIT    = 60_000;
  localparam int unsigned REFILL_LIMIT   = 60_000;
  localparam int unsigned REFILL_LONGEST = 900;
  localparam bit [7:0]    EVENT_QP_ERROR = 8'd2;

  dn_harness h ();

  int unsigned errors = 0;

  int unsigned lengths[int unsigned][$];
  int unsigned successes[int unsigned];
  int unsigned flushes[int unsigned];
  int          last_index[int unsigned];
  int unsigned owner[int unsigned];
  int unsigned events[int unsigned];
  int unsigned send_cqes[int unsigned];
  int unsigned send_errors[int unsigned];
  bit [23:0]   first_psn[int unsigned];

  function automatic void fail(string message);
    errors++;
    $error("%s: %s", NAME, message);
  endfunction

  function automatic bit failing_b(int unsigned qpn);
    return qpn >= FAIL_B && qpn < FAIL_B + FAILING;
  endfunction

  // ==========================================================================
  // Order of B's CQE and event writes
  // ==========================================================================
  // The n-th write address on CQ 2's ring carries its n-th CQE, and the n-th
  // on the event queue its n-th entry.
  longint unsigned write_count = 0;
  longint          cqe_writes[$];
  longint          event_writes[$];
  longint unsigned cq_low;
  longint unsigned cq_high;
  bit              watching = 1'b0;

  always @(posedge h.clk) begin
    if (watching && h.b.axi_awvalid === 1'b1 && h.b.axi_awready === 1'b1) begin
      write_count++;
      if (h.b.axi_awaddr >= cq_low && h.b.axi_awaddr < cq_high) begin
        cqe_writes.push_back(longint'(write_count));
      end
      if (h.b.axi_awaddr >= h.b.EQ_BASE &&
          h.b.axi_awaddr < h.b.EQ_BASE + (EQE_BYTES << h.b.EQ_LOG)) begin
        event_writes.push_back(longint'(write_count));
      end
    end
  end

  // ==========================================================================
  // Completions and events
  // ==========================================================================
  int unsigned receive_taken = 0;
  int unsigned event_taken   = 0;

  // Every SRQ WQE once, on CQ 2 with SRQN 3, successes of a QP in post order
  // and then flushes
  function automatic void check_receive(dn_cqe_t cqe);
    int unsigned qpn;
    int unsigned index;
    qpn   = int'(cqe.qpn);
    index = int'(cqe.wqe_index);
    receive_taken++;
    if (!failing_b(qpn) && qpn != HEALTHY_B) begin
      fail($sformatf("B wrote CQE %s on CQ %0d, which belongs to none of the SRQ QPs",
                     describe_cqe(cqe), RECV_CQ));
      return;
    end
    if (cqe.flags[CQEF_SEND] || !cqe.flags[CQEF_SRQ] || cqe.srqn != 8'(SRQN) ||
        index >= SRQ_WQES) begin
      fail($sformatf("B's CQE %s SRQN %0d is not a receive completion of one of SRQ %0d's %0d WQEs",
                     describe_cqe(cqe), cqe.srqn, SRQN, SRQ_WQES));
      return;
    end
    if (owner.exists(index)) begin
      fail($sformatf("SRQ WQE %0d completed twice, on B QPs %0d and %0d", index, owner[index],
                     qpn));
      return;
    end
    owner[index] = qpn;
    if (int'(index) <= last_index[qpn]) begin
      fail($sformatf("QP %0d completed SRQ index %0d after %0d, against queue order", qpn,
                     index, last_index[qpn]));
    end
    last_index[qpn] = int'(index);
    if (cqe.status == 0) begin
      if (flushes[qpn] != 0) begin
        fail($sformatf("QP %0d completed SRQ index %0d with success after a flush", qpn, index));
      end else if (successes[qpn] >= lengths[qpn].size() ||
                   cqe.opcode != CQE_OP_RECV ||
                   cqe.byte_len != lengths[qpn][successes[qpn]]) begin
        fail($sformatf("B's CQE %s is not the completion of SEND %0d of QP %0d", describe_cqe(cqe),
                       successes[qpn], qpn));
      end
      successes[qpn]++;
    end else begin
      if (cqe.status != CQE_FLUSHED || cqe.opcode != CQE_OP_RECV || cqe.byte_len != 0) begin
        fail($sformatf("B's CQE %s of QP %0d is neither a success nor a flush", describe_cqe(cqe),
                       qpn));
      end
      flushes[qpn]++;
    end
  endfunction

  function automatic void take_cqes();
    dn_bytes_t   data;
    dn_cqe_t     cqe;
    bit [511:0]  reserved;
    int unsigned qpn;
    while (h.b.take_cqe(RECV_CQ, data)) begin
      check_receive(unpack_cqe(data, reserved));
    end
    while (h.b.take_cqe(SEND_CQ, data)) begin
      cqe = unpack_cqe(data, reserved);
      fail($sformatf("B wrote CQE %s SRQN %0d on CQ %0d, where none of its QPs completes work",
                     describe_cqe(cqe), cqe.srqn, SEND_CQ));
    end
    while (h.a.take_cqe(SEND_CQ, data)) begin
      cqe = unpack_cqe(data, reserved);
      qpn = int'(cqe.qpn);
      send_cqes[qpn]++;
      if (cqe.status != 0) begin
        send_errors[qpn]++;
      end
    end
  endfunction

  function automatic void take_events();
    bit [127:0]  entry;
    int unsigned qpn;
    while (h.b.take_event(entry)) begin
      qpn = int'(entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR || !failing_b(qpn)) begin
        fail($sformatf("B wrote event type %0d syndrome %0d for QP or CQ %0d, which never failed",
                       entry[7:0], entry[15:8], qpn));
      end else begin
        events[qpn]++;
      end
      event_taken++;
    end
    while (h.a.take_event(entry)) begin
      fail($sformatf("A wrote event type %0d syndrome %0d for QP or CQ %0d", entry[7:0],
                     entry[15:8], entry[55:32]));
    end
  endfunction

  task automatic poll_for(int unsigned cycles);
    for (int unsigned c = 0; c < cycles; c += 64) begin
      repeat (64) @(posedge h.clk);
      take_cqes();
      take_events();
      h.board.aside_frames[0] = {};
      h.board.aside_frames[1] = {};
    end
  endtask

  // Until B's host, transmit and receive ports have been idle for a while
  task automatic wait_quiet(string step);
    int unsigned idle;
    int unsigned waited;
    idle   = 0;
    waited = 0;
    while (idle < QUIET_CYCLES && waited < QUIET_LIMIT) begin
      @(posedge h.clk);
      waited++;
      if (h.b.axi_awvalid === 1'b1 || h.b.axi_wvalid === 1'b1 || h.b.axi_arvalid === 1'b1 ||
          h.b.axi_rvalid === 1'b1 || h.b.axi_bvalid === 1'b1 || h.b_tx_tvalid === 1'b1 ||
          h.b_rx_tvalid === 1'b1) begin
        idle = 0;
      end else begin
        idle++;
      end
      if (waited % 64 == 0) begin
        take_cqes();
        take_events();
      end
    end
    take_cqes();
    take_events();
    $display("%s: quiet after %s at cycle %0d", NAME, step, h.cycle);
  endtask

  // ==========================================================================
  // Work requests
  // ==========================================================================
  function automatic void post_send_of(int unsigned qa, int unsigned qb, int unsigned length);
    dn_model_region source;
    dn_send_wqe_t   wqe;
    source = h.a.create_region(length + 8);
    h.fill_region(0, source);
    wqe         = '{default: 0};
    wqe.op      = WOP_SEND;
    wqe.flags   = 8'h01;
    wqe.num_sge = 8'd1;
    wqe.sge0    = h.sge_of(source, 0, length);
    h.a.post_send(qa, wqe);
    lengths[qb].push_back(length);
  endfunction

  function automatic void post_write_of(int unsigned qa, dn_model_region target,
                                        int unsigned slot);
    dn_model_region source;
    dn_send_wqe_t   wqe;
    source = h.a.create_region(WRITE_BYTES);
    h.fill_region(0, source);
    wqe         = '{default: 0};
    wqe.op      = WOP_WRITE;
    wqe.flags   = 8'h01;
    wqe.num_sge = 8'd1;
    wqe.sge0    = h.sge_of(source, 0, WRITE_BYTES);
    wqe.raddr   = target.base_va + longint'(slot) * WRITE_BYTES;
    wqe.rkey    = target.key();
    h.a.post_send(qa, wqe);
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  buffer;
    dn_model_region  target;
    dn_recv_wqe_t    rwqe;
    int unsigned     qa;
    int unsigned     qb;
    int unsigned     left;
    int unsigned     healthy_wanted;
    longint unsigned start;
    longint unsigned waited;
    string           missing;
    int              acked;

    h.test_name      = NAME;
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();

    h.reset_for(8);
    h.bring_up();
    h.board.expect_mismatches = 1'b1;
    h.a.create_cq(SEND_CQ, CQ_LOG);
    h.b.create_cq(SEND_CQ, CQ_LOG);
    h.b.create_cq(RECV_CQ, CQ_LOG);
    cq_low  = h.b.cqs[RECV_CQ].base;
    cq_high = cq_low + (CQE_BYTES << CQ_LOG);
    h.b.create_srq(SRQN, SRQ_LOG);
    for (int unsigned n = 0; n < SRQ_WQES; n++) begin
      buffer    = h.b.create_region(WQE_BYTES);
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(buffer, 0, WQE_BYTES);
      h.b.post_srq(SRQN, rwqe);
    end
    h.b.ring_srq(SRQN);

    // QPs on the SRQ: the healthy one first. A's never time out, so nothing
    // is sent again after B's QP has failed.
    for (int unsigned q = 0; q <= FAILING; q++) begin
      qa    = (q == 0) ? HEALTHY_A : FAIL_A + q - 1;
      qb    = (q == 0) ? HEALTHY_B : FAIL_B + q - 1;
      cfg_a = h.pair_config(PMTU_1024, q % 2, 24'(q * 4001 + 7), 24'(q * 301 + 3), SEND_CQ);
      cfg_b = h.pair_config(PMTU_1024, q % 2, 24'(q * 301 + 3), 24'(q * 4001 + 7), SEND_CQ);
      cfg_b.flags = cfg_b.flags | (8'h1 << QPF_SRQ);
      cfg_b.srqn  = 8'(SRQN);
      cfg_b.rcqn  = 10'(RECV_CQ);
      if (q != 0) begin
        cfg_a.timeout = 5'd0;
      end
      h.connect(qa, qb, cfg_a, cfg_b);
      first_psn[qb] = cfg_a.sq_psn;
      h.board.set_aside(0, qa);
      h.board.set_aside(1, qb);
      successes[qb]  = 0;
      flushes[qb]    = 0;
      last_index[qb] = -1;
      events[qb]     = 0;
      send_cqes[qa]  = 0;
      send_errors[qa] = 0;
      lengths[qb]    = {};
    end

    // QPs of B without an SRQ, whose receive CQ is 1 and SRQN field 0
    if (BUSY) begin
      for (int unsigned w = 0; w < WRITERS; w++) begin
        cfg_a = h.pair_config(PMTU_1024, w % 2, 24'(w * 5003 + 1), 24'(w * 211 + 9), SEND_CQ);
        cfg_b = h.pair_config(PMTU_1024, w % 2, 24'(w * 211 + 9), 24'(w * 5003 + 1), SEND_CQ);
        h.connect(WRITER_A + w, WRITER_B + w, cfg_a, cfg_b);
        h.board.set_aside(0, WRITER_A + w);
        h.board.set_aside(1, WRITER_B + w);
        send_cqes[WRITER_A + w]   = 0;
        send_errors[WRITER_A + w] = 0;
      end
    end
    repeat (2000) @(posedge h.clk);

    // Slow host writes keep receive CQEs waiting for their data when the
    // errors come. Slow host reads keep SENDs parked for their SRQ WQEs while
    // WRITEs of QPs on CQ 1, with SRQN 0, pass through the lanes.
    if (SLOW) begin
      h.b.mem.set_latency(20, WRITE_CYCLES, 0);
    end
    if (BUSY) begin
      h.b.mem.set_latency(READ_CYCLES, 10, 0);
      for (int unsigned w = 0; w < WRITERS; w++) begin
        target = h.b.create_region(longint'(WRITES) * WRITE_BYTES);
        for (int unsigned n = 0; n < WRITES; n++) begin
          post_write_of(WRITER_A + w, target, n);
        end
        h.a.ring_sq(WRITER_A + w);
      end
    end
    for (int unsigned q = 0; q < FAILING; q++) begin
      for (int unsigned n = 0; n < SENDS; n++) begin
        post_send_of(FAIL_A + q, FAIL_B + q, h.random.range(1, SEND_LONGEST));
      end
    end
    watching = 1'b1;
    start    = h.cycle;
    for (int unsigned q = 0; q < FAILING; q++) begin
      h.a.ring_sq(FAIL_A + q);
    end

    // QP_MODIFY to ERROR of each QP of B in turn
    for (int unsigned q = 0; q < FAILING; q++) begin
      while (h.cycle < start + MODIFY_FIRST + q * MODIFY_STEP) begin
        poll_for(64);
      end
      $display("%s: QP %0d of B to ERROR at cycle %0d", NAME, FAIL_B + q, h.cycle);
      h.b.modify_qp(FAIL_B + q, QPS_ERROR, 1'b0, 0, 1'b0, 0);
    end
    wait_quiet("the errors");
    h.b.mem.set_latency(20, 10, 0);

    // one SEND on the healthy QP for every SRQ WQE still without a CQE
    healthy_wanted = SRQ_WQES - owner.num();
    for (int unsigned n = 0; n < healthy_wanted; n++) begin
      post_send_of(HEALTHY_A, HEALTHY_B, h.random.range(1, REFILL_LONGEST));
    end
    h.a.ring_sq(HEALTHY_A);
    waited = 0;
    while ((successes[HEALTHY_B] < healthy_wanted || send_cqes[HEALTHY_A] < healthy_wanted) &&
           waited < REFILL_LIMIT) begin
      poll_for(64);
      waited += 64;
    end
    wait_quiet("the refill");

    // One event per failing QP, in any place among its CQEs. A SEND completes
    // with success exactly when an ACK of B has covered its PSN, before or
    // after the error (specification, section 8.5).
    for (int unsigned q = 0; q < FAILING; q++) begin
      qb = FAIL_B + q;
      acked = psn_diff(h.b.model.qps[qb].covered_psn, first_psn[qb]) + 1;
      acked = (acked < 0) ? 0 : (acked > int'(SENDS)) ? int'(SENDS) : acked;
      $display("%s: QP %0d of B: %0d of %0d SENDs completed with success, %0d acknowledged, %0d SRQ WQEs flushed, %0d events",
               NAME, qb, successes[qb], SENDS, acked, flushes[qb], events[qb]);
      if (events[qb] != 1) begin
        fail($sformatf("B wrote %0d QP error events for QP %0d, expected one", events[qb], qb));
      end
      if (int'(successes[qb]) != acked) begin
        fail($sformatf("QP %0d of B completed %0d SENDs with success, and its ACKs covered %0d",
                       qb, successes[qb], acked));
      end
    end
    if (receive_taken != cqe_writes.size() || event_taken != event_writes.size()) begin
      fail($sformatf("%0d CQEs and %0d events taken from B's rings, %0d and %0d writes seen",
                     receive_taken, event_taken, cqe_writes.size(), event_writes.size()));
    end
    if (successes[HEALTHY_B] != healthy_wanted || send_cqes[HEALTHY_A] != healthy_wanted ||
        send_errors[HEALTHY_A] != 0 || flushes[HEALTHY_B] != 0) begin
      fail($sformatf("the healthy QP completed %0d receive and %0d send CQEs of %0d SENDs, %0d send errors and %0d flushes",
                     successes[HEALTHY_B], send_cqes[HEALTHY_A], healthy_wanted,
                     send_errors[HEALTHY_A], flushes[HEALTHY_B]));
    end
    if (BUSY) begin
      for (int unsigned w = 0; w < WRITERS; w++) begin
        if (send_cqes[WRITER_A + w] != WRITES || send_errors[WRITER_A + w] != 0) begin
          fail($sformatf("A's QP %0d completed %0d of its %0d WRITEs, %0d with an error",
                         WRITER_A + w, send_cqes[WRITER_A + w], WRITES,
                         send_errors[WRITER_A + w]));
        end
      end
    end
    left    = 0;
    missing = "";
    for (int unsigned n = 0; n < SRQ_WQES; n++) begin
      if (!owner.exists(n)) begin
        left++;
        missing = {missing, $sformatf(" %0d", n)};
      end
    end
    if (left != 0) begin
      fail($sformatf("%0d SRQ WQEs without a CQE at the end:%s", left, missing));
    end

    $display("%s: %0d SRQ WQEs completed, %0d of them by the healthy QP, at cycle %0d", NAME,
             owner.num(), successes[HEALTHY_B], h.cycle);
    if (errors == 0) begin
      $display("PASS");
    end
    $finish;
  end

endmodule
