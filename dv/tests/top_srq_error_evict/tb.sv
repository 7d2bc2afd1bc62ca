// ----------------------------------------------------------------------------
// tb.sv
// SRQ SENDs cut by QP errors in a crowded context set
// ----------------------------------------------------------------------------
// B holds an SRQ of 64 receive WQEs of 8 KB, shared by one healthy QP and 20
// cut QPs that all lie in one context cache set with 24 neighbour QPs. The
// neighbours receive a duplicate SEND every 4 cycles in turn, so the set's
// lines are evicted and filled again all the time. Each cut QP gets the
// first packets of a SEND of 4 to 8 packets at PMTU 1,024, sent by hand into
// B's receive port, and then a QP_MODIFY to ERROR. Around the command four
// further QPs receive a SEND_MIDDLE outside a message, so their errors queue
// beside the cut QP's and its notice waits for its turn after its context
// lookup. The rest of the message follows. The healthy QP then gets one SEND
// for every SRQ WQE still without a CQE.
//
// Every SRQ WQE must complete exactly once, and each cut QP completes one
// with status 4 on its receive CQ (specification, sections 8.2, 8.5 and
// 9.1). The test also watches B's context cache: the slot that a QP error
// notice names must not be evicted between the completion engine's lookup
// for the error and the commit stage's read of the slot for the notice.
// The models see none of this traffic.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;
  import dn_board_pkg::*;

  localparam int unsigned SRQN            = 5;
  localparam int unsigned SRQ_LOG         = 8;
  localparam int unsigned SRQ_WQES        = 64;
  localparam int unsigned WQE_BYTES       = 8192;
  localparam int unsigned MTU_BYTES       = 1024;
  localparam int unsigned SEND_CQ         = 1;
  localparam int unsigned RECV_CQ         = 2;
  localparam int unsigned OTHER_CQ        = 3;
  localparam int unsigned SET             = 37;
  localparam int unsigned SETS            = 256;
  localparam int unsigned NEIGHBOURS      = 24;
  localparam int unsigned ROUNDS          = 20;
  localparam int unsigned BLOCKERS        = 4;
  localparam int unsigned HEALTHY_A       = 200;
  localparam int unsigned HEALTHY_B       = 800;
  localparam int unsigned NEIGHBOUR_A     = 6000;
  localparam int unsigned CUT_A           = 7000;
  localparam int unsigned BLOCKER_A       = 8000;
  localparam int unsigned BLOCKER_B       = 3000;
  localparam int unsigned SHORTEST        = 4;
  localparam int unsigned LONGEST         = 8;
  localparam int unsigned LAST_LEAST      = 400;
  localparam int unsigned FLOOD_GAP       = 4;
  localparam int unsigned LATEST_BLOCKER  = 60;
  localparam int unsigned COMMIT_WAIT     = 300;
  localparam int unsigned ROUND_WAIT      = 3_000;
  localparam int unsigned PORT_LIMIT      = 20_000;
  localparam int unsigned QUIET_CYCLES    = 1_000;
  localparam int unsigned QUIET_LIMIT     = 20_000;
  localparam int unsigned HEALTHY_CYCLES  = 60_000;
  localparam int unsigned HEALTHY_LONGEST = 2_500;
  localparam bit [7:0]    STATUS_FLUSHED  = 8'd4;
  localparam int unsigned REPORTED        = 4;

  dn_harness h ();

  string       name   = "top_srq_error_evict";
  int unsigned errors = 0;

  // SRQ index to the QP whose CQE named it, and per QP of B its receive CQEs
  int unsigned completed[int unsigned];
  int unsigned receive_cqes[int unsigned];
  int unsigned receive_index[int unsigned];
  bit [7:0]    receive_status[int unsigned];
  int unsigned send_cqes[int unsigned];
  int unsigned send_errors[int unsigned];
  int unsigned rnr_naks[int unsigned];

  dn_model_region buffers[$];

  // ==========================================================================
  // Port counts
  // ==========================================================================
  longint unsigned rx_frames   = 0;
  longint unsigned sent_frames = 0;

  always @(posedge h.clk) begin
    if (h.b.s_axis_rx_tvalid === 1'b1 && h.b.s_axis_rx_tready === 1'b1 &&
        h.b.s_axis_rx_tlast === 1'b1) begin
      rx_frames <= rx_frames + 1;
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("%s: %s", name, message);
  endfunction

  function automatic void send_frame(dn_bytes_t frame);
    h.link.a_to_b.source.send(frame);
    sent_frames++;
  endfunction

  // Until B's receive port has taken every frame sent so far
  task automatic wait_rx_sent();
    longint unsigned frames;
    int unsigned     waited;
    frames = sent_frames;
    waited = 0;
    while (rx_frames < frames && waited < PORT_LIMIT) begin
      @(posedge h.clk);
      waited++;
    end
    if (rx_frames < frames) begin
      fail($sformatf("B's receive port took %0d of %0d frames in %0d cycles", rx_frames, frames,
                     PORT_LIMIT));
    end
  endtask

  // ==========================================================================
  // Slot of each error notice in B's context cache
  // ==========================================================================
  // An error's lookup answer gives the slot, a gather of that slot is an
  // eviction, and the commit stage reads the slot when it issues the notice.
  longint unsigned answer_cycle[int unsigned];
  int unsigned     answer_slot[int unsigned];
  bit              answer_evicted[int unsigned];
  int unsigned     set_evictions[int unsigned];
  int unsigned     notices_read    = 0;
  int unsigned     evicted_notices = 0;
  int unsigned     crowded_notices = 0;
  longint unsigned longest_window  = 0;
  int unsigned     most_evictions  = 0;

  function automatic bit in_set(int unsigned slot);
    return slot >= 4 * SET && slot < 4 * SET + 4 || slot >= 4 * SETS;
  endfunction

  always @(posedge h.clk) begin
    logic [`DN_CTXRSP_W-1:0] answer;
    logic [`DN_SLOTREQ_W-1:0] gathered;
    int unsigned qpn;
    if (h.b.rnic.cctx_rsp_valid === 1'b1) begin
      answer = h.b.rnic.cctx_rsp_data;
      if (answer[`DN_CTXRSP_TAG] < 8'd4 && answer[`DN_CTXRSP_STATUS] == `DN_CTXS_OK) begin
        qpn                 = int'(answer[`DN_CTXRSP_QPN]);
        answer_cycle[qpn]   = h.cycle;
        answer_slot[qpn]    = int'(answer[`DN_CTXRSP_CSLOT]);
        answer_evicted[qpn] = 1'b0;
        set_evictions[qpn]  = 0;
      end
    end
    if (h.b.rnic.dyngather_valid === 1'b1) begin
      gathered = h.b.rnic.dyngather_data;
      foreach (answer_slot[q]) begin
        if (answer_slot[q] == int'(gathered)) begin
          answer_evicted[q] = 1'b1;
        end
        if (in_set(int'(gathered))) begin
          set_evictions[q]++;
        end
      end
    end
    if (h.b.rnic.u_rxp.u_commit.cut_issue === 1'b1) begin
      qpn = int'(h.b.rnic.u_rxp.u_commit.notice_qpn);
      notices_read++;
      if (!answer_slot.exists(qpn)) begin
        fail($sformatf("the commit stage read a notice of QP %0d, whose error lookup was not seen",
                       qpn));
      end else begin
        if (h.cycle - answer_cycle[qpn] > longest_window) begin
          longest_window = h.cycle - answer_cycle[qpn];
        end
        if (set_evictions[qpn] != 0) begin
          crowded_notices++;
        end
        if (set_evictions[qpn] > most_evictions) begin
          most_evictions = set_evictions[qpn];
        end
        if (int'(h.b.rnic.u_rxp.u_commit.notice_cslot) != answer_slot[qpn]) begin
          fail($sformatf("QP %0d's notice names slot %0d, its lookup answered slot %0d", qpn,
                         h.b.rnic.u_rxp.u_commit.notice_cslot, answer_slot[qpn]));
        end
        if (answer_evicted[qpn]) begin
          evicted_notices++;
          if (evicted_notices <= REPORTED) begin
            fail($sformatf("slot %0d of QP %0d was evicted between its error lookup at cycle %0d and the commit stage's read of its notice",
                           answer_slot[qpn], qpn, answer_cycle[qpn]));
          end
        end
        answer_slot.delete(qpn);
      end
    end
  end

  // ==========================================================================
  // Answers and completions
  // ==========================================================================
  // Only B's ACKs and RNR NAKs to the healthy QP are of interest
  function automatic void take_answers();
    dn_bytes_t     data;
    dn_route_t     route;
    dn_roce_packet packet;
    string         why;
    while (h.board.aside_frames[1].size() > 0) begin
      data   = h.board.aside_frames[1].pop_front();
      packet = new();
      if (!route_of(data, route, why) || !packet.unpack(data, why)) begin
        fail($sformatf("B sent a frame that cannot be read: %s", why));
        continue;
      end
      if (packet.opcode != OP_ACKNOWLEDGE) begin
        fail($sformatf("B sent %s to A's QP %0d", opcode_name(packet.opcode), route.dqpn));
      end else if (packet.aeth_syndrome[7:5] == 3'b001) begin
        rnr_naks[int'(route.dqpn)]++;
      end
    end
    h.board.aside_frames[0] = {};
  endfunction

  function automatic void check_receive_cqe(int unsigned cqn, dn_bytes_t cqe);
    int unsigned qb;
    bit [15:0]   index;
    bit [7:0]    status;
    bit [7:0]    flags;
    qb     = int'({cqe[2], cqe[1], cqe[0]});
    index  = {cqe[7], cqe[6]};
    status = cqe[5];
    flags  = cqe[8];
    if (cqn != RECV_CQ || flags[0] || !flags[2] || cqe[24] != 8'(SRQN)) begin
      fail($sformatf("B's CQE on CQ %0d of QP %0d, index %0d, flags %02x, SRQN %0d is not a receive completion of SRQ %0d on CQ %0d",
                     cqn, qb, index, flags, cqe[24], SRQN, RECV_CQ));
      return;
    end
    if (index >= SRQ_WQES) begin
      fail($sformatf("QP %0d completed SRQ index %0d, only %0d were posted", qb, index,
                     SRQ_WQES));
      return;
    end
    if (completed.exists(int'(index))) begin
      fail($sformatf("SRQ WQE %0d completed twice, on QP %0d and on QP %0d", index,
                     completed[int'(index)], qb));
      return;
    end
    completed[int'(index)] = qb;
    receive_cqes[qb]++;
    receive_index[qb]  = int'(index);
    receive_status[qb] = status;
    if (qb == HEALTHY_B && status != 8'd0) begin
      fail($sformatf("the healthy QP %0d completed SRQ WQE %0d with status %0d", qb, index,
                     status));
    end
  endfunction

  // CQEs of the neighbours and the QPs that fail beside the cut QPs are not checked
  function automatic void take_cqes();
    dn_bytes_t   cqe;
    int unsigned qa;
    while (h.b.take_cqe(RECV_CQ, cqe)) begin
      check_receive_cqe(RECV_CQ, cqe);
    end
    while (h.b.take_cqe(SEND_CQ, cqe)) begin
      check_receive_cqe(SEND_CQ, cqe);
    end
    while (h.b.take_cqe(OTHER_CQ, cqe)) begin
    end
    while (h.a.take_cqe(SEND_CQ, cqe)) begin
      qa = int'({cqe[2], cqe[1], cqe[0]});
      send_cqes[qa]++;
      if (cqe[5] != 8'd0) begin
        send_errors[qa]++;
      end
    end
  endfunction

  task automatic wait_b_quiet();
    int unsigned idle;
    int unsigned waited;
    idle   = 0;
    waited = 0;
    while (idle < QUIET_CYCLES && waited < QUIET_LIMIT) begin
      @(posedge h.clk);
      waited++;
      if (h.b.axi_awvalid === 1'b1 || h.b.axi_wvalid === 1'b1 || h.b.axi_arvalid === 1'b1 ||
          h.b.axi_rvalid === 1'b1 || h.b_tx_tvalid === 1'b1 || h.b_rx_tvalid === 1'b1) begin
        idle = 0;
      end else begin
        idle++;
      end
    end
    take_answers();
    take_cqes();
  endtask

  // ==========================================================================
  // Hand-made packets
  // ==========================================================================
  function automatic void send_frames(int unsigned qa, int unsigned packets,
                                      ref dn_bytes_t frames[$]);
    dn_roce_packet packet;
    bit [23:0]     psn;
    int unsigned   last_bytes;
    psn        = h.a.model.qps[qa].cfg.sq_psn;
    last_bytes = h.random.range(LAST_LEAST, MTU_BYTES);
    frames     = {};
    for (int unsigned i = 0; i < packets; i++) begin
      packet        = h.a.model.skeleton(h.a.model.qps[qa]);
      packet.opcode = (i == 0) ? OP_SEND_FIRST :
                      (i == packets - 1) ? OP_SEND_LAST : OP_SEND_MIDDLE;
      packet.psn    = psn + 24'(i);
      packet.ackreq = 1'b1;
      packet.payload = h.a.random_bytes((i == packets - 1) ? last_bytes : MTU_BYTES);
      frames.push_back(packet.pack());
    end
  endfunction

  // A SEND_ONLY one PSN below the next one, answered as a duplicate
  function automatic dn_bytes_t duplicate_frame(int unsigned qa);
    dn_roce_packet packet;
    packet         = h.a.model.skeleton(h.a.model.qps[qa]);
    packet.opcode  = OP_SEND_ONLY;
    packet.psn     = h.a.model.qps[qa].cfg.sq_psn - 24'd1;
    packet.ackreq  = 1'b1;
    packet.payload = h.a.random_bytes(64);
    return packet.pack();
  endfunction

  // A SEND_MIDDLE outside a message, an invalid request that moves the QP to ERROR
  function automatic dn_bytes_t invalid_frame(int unsigned qa);
    dn_roce_packet packet;
    packet         = h.a.model.skeleton(h.a.model.qps[qa]);
    packet.opcode  = OP_SEND_MIDDLE;
    packet.psn     = h.a.model.qps[qa].cfg.sq_psn;
    packet.ackreq  = 1'b1;
    packet.payload = h.a.random_bytes(MTU_BYTES);
    return packet.pack();
  endfunction

  function automatic void post_send_of(int unsigned qa, longint unsigned length);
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
  endfunction

  function automatic int unsigned cut_b(int unsigned round);
    return SET + SETS * (NEIGHBOURS + 1 + round);
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================
  bit flooding = 1'b0;

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  buffer;
    dn_recv_wqe_t    rwqe;
    dn_bytes_t       frames[$];
    int unsigned     qa;
    int unsigned     qb;
    int unsigned     packets;
    int unsigned     cut;
    int unsigned     delay;
    int unsigned     waited;
    int unsigned     without_cqe;
    int unsigned     healthy_cqes;
    int unsigned     bad;
    int unsigned     pair;
    longint unsigned start;
    string           missing;
    string           problems;

    h.test_name      = name;
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();

    h.reset_for(8);
    h.bring_up();
    h.board.expect_mismatches = 1'b1;
    h.a.create_cq(SEND_CQ, 10);
    h.b.create_cq(SEND_CQ, 10);
    h.b.create_cq(RECV_CQ, 10);
    h.b.create_cq(OTHER_CQ, 10);
    h.b.create_srq(SRQN, SRQ_LOG);
    for (int unsigned n = 0; n < SRQ_WQES; n++) begin
      buffer    = h.b.create_region(WQE_BYTES);
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(buffer, 0, WQE_BYTES);
      h.b.post_srq(SRQN, rwqe);
      buffers.push_back(buffer);
    end
    h.b.ring_srq(SRQN);

    // the healthy QP and the cut QPs on the SRQ, the neighbours and the QPs
    // failed beside the cuts on CQ 3, all answers of B but the healthy QP's
    // dropped on the link
    pair = 0;
    for (int unsigned q = 0; q < 1 + ROUNDS + NEIGHBOURS + ROUNDS * BLOCKERS; q++) begin
      if (q == 0) begin
        qa = HEALTHY_A;
        qb = HEALTHY_B;
      end else if (q <= ROUNDS) begin
        qa = CUT_A + q - 1;
        qb = cut_b(q - 1);
      end else if (q <= ROUNDS + NEIGHBOURS) begin
        qa = NEIGHBOUR_A + q - 1 - ROUNDS;
        qb = SET + SETS * (q - ROUNDS);
      end else begin
        qa = BLOCKER_A + q - 1 - ROUNDS - NEIGHBOURS;
        qb = BLOCKER_B + q - 1 - ROUNDS - NEIGHBOURS;
      end
      cfg_a = h.pair_config(PMTU_1024, q % 2, 24'(q * 4000 + 17), 24'(q * 300 + 5), SEND_CQ);
      cfg_b = h.pair_config(PMTU_1024, q % 2, 24'(q * 300 + 5), 24'(q * 4000 + 17), SEND_CQ);
      if (q <= ROUNDS) begin
        cfg_b.flags = cfg_b.flags | (8'h1 << QPF_SRQ);
        cfg_b.srqn  = 8'(SRQN);
        cfg_b.rcqn  = 10'(RECV_CQ);
      end else begin
        cfg_b.scqn = 10'(OTHER_CQ);
        cfg_b.rcqn = 10'(OTHER_CQ);
      end
      h.connect(qa, qb, cfg_a, cfg_b);
      h.board.set_aside(0, qa);
      h.board.set_aside(1, qb);
      if (q != 0) begin
        h.link.b_to_a.drop_all(qa);
      end
      send_cqes[qa]    = 0;
      send_errors[qa]  = 0;
      rnr_naks[qa]     = 0;
      receive_cqes[qb] = 0;
    end
    repeat (2000) @(posedge h.clk);

    // duplicates to the neighbours in turn, for as long as the cuts run
    flooding = 1'b1;
    fork
      begin
        int unsigned n;
        n = 0;
        while (flooding) begin
          send_frame(duplicate_frame(NEIGHBOUR_A + n));
          n = (n + 1) % NEIGHBOURS;
          repeat (FLOOD_GAP) @(posedge h.clk);
        end
      end
    join_none

    for (int unsigned r = 0; r < ROUNDS; r++) begin
      qa      = CUT_A + r;
      qb      = cut_b(r);
      packets = h.random.range(SHORTEST, LONGEST);
      cut     = h.random.range(1, packets - 1);
      delay   = h.random.range(0, LATEST_BLOCKER);
      send_frames(qa, packets, frames);
      for (int unsigned i = 0; i < cut; i++) begin
        send_frame(frames[i]);
      end
      wait_rx_sent();
      repeat (COMMIT_WAIT) @(posedge h.clk);
      fork
        h.b.modify_qp(qb, QPS_ERROR, 1'b0, 0, 1'b0, 0);
        begin
          repeat (delay) @(posedge h.clk);
          for (int unsigned j = 0; j < BLOCKERS; j++) begin
            send_frame(invalid_frame(BLOCKER_A + r * BLOCKERS + j));
          end
        end
      join
      for (int unsigned i = cut; i < packets; i++) begin
        send_frame(frames[i]);
      end
      wait_rx_sent();
      repeat (ROUND_WAIT) @(posedge h.clk);
      take_answers();
      take_cqes();
      $display("%s: QP %0d, ERROR after %0d of %0d packets, QPs failed %0d cycles into the command: %s",
               name, qb, cut, packets, delay,
               receive_cqes[qb] == 0 ? "no SRQ WQE completed" :
               $sformatf("SRQ WQE %0d completed with status %0d", receive_index[qb],
                         receive_status[qb]));
    end
    flooding = 1'b0;
    wait_b_quiet();
    $display("%s: %0d notices read by the commit stage, %0d with an eviction in the set after their lookup (at most %0d), %0d with their own slot evicted, longest wait %0d cycles",
             name, notices_read, crowded_notices, most_evictions, evicted_notices,
             longest_window);

    // a SEND for every SRQ WQE without a CQE on the healthy QP
    without_cqe = SRQ_WQES - completed.num();
    $display("%s: %0d of %0d SRQ WQEs have no CQE after the cuts", name, without_cqe, SRQ_WQES);
    for (int unsigned n = 0; n < without_cqe; n++) begin
      post_send_of(HEALTHY_A, h.random.range(1, HEALTHY_LONGEST));
    end
    h.a.ring_sq(HEALTHY_A);
    start  = h.cycle;
    waited = 0;
    while ((receive_cqes[HEALTHY_B] < without_cqe || send_cqes[HEALTHY_A] < without_cqe) &&
           waited < HEALTHY_CYCLES) begin
      repeat (64) @(posedge h.clk);
      waited += 64;
      take_answers();
      take_cqes();
    end
    wait_b_quiet();
    healthy_cqes = receive_cqes[HEALTHY_B];
    $display("%s: the healthy QP's %0d SENDs: %0d receive CQEs on B, %0d send CQEs on A after %0d cycles",
             name, without_cqe, healthy_cqes, send_cqes[HEALTHY_A], h.cycle - start);
    if (healthy_cqes != without_cqe) begin
      fail($sformatf("%0d of the healthy QP's %0d SENDs completed on B, one for each SRQ WQE without a CQE",
                     healthy_cqes, without_cqe));
    end
    if (send_cqes[HEALTHY_A] != without_cqe || send_errors[HEALTHY_A] != 0) begin
      fail($sformatf("%0d of the healthy QP's %0d SENDs completed on A, %0d with an error status",
                     send_cqes[HEALTHY_A], without_cqe, send_errors[HEALTHY_A]));
    end

    // each cut QP took one SRQ WQE and completes it once, flushed
    bad = 0;
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      qb       = cut_b(r);
      problems = "";
      if (receive_cqes[qb] != 1) begin
        problems = $sformatf("completed %0d SRQ WQEs, expected one", receive_cqes[qb]);
      end else if (receive_status[qb] != STATUS_FLUSHED) begin
        problems = $sformatf("SRQ WQE %0d completed with status %0d, expected %0d",
                             receive_index[qb], receive_status[qb], STATUS_FLUSHED);
      end
      if (problems != "") begin
        bad++;
        if (bad <= REPORTED) begin
          fail($sformatf("cut QP %0d %s", qb, problems));
        end else begin
          $display("%s: cut QP %0d %s", name, qb, problems);
        end
      end
    end
    if (bad != 0) begin
      fail($sformatf("%0d of %0d cut QPs did not complete their SRQ WQE once", bad, ROUNDS));
    end
    if (evicted_notices != 0) begin
      fail($sformatf("%0d notices read a slot evicted after their lookup", evicted_notices));
    end

    // every SRQ WQE once
    missing = "";
    for (int unsigned n = 0; n < SRQ_WQES; n++) begin
      if (!completed.exists(n)) begin
        missing = {missing, $sformatf(" %0d", n)};
      end
    end
    if (missing != "") begin
      fail($sformatf("SRQ WQEs without a CQE at the end:%s", missing));
    end
    h.b.mem.report();

    if (errors == 0) begin
      $display("PASS");
    end
    $finish;
  end

endmodule
