// ----------------------------------------------------------------------------
// dn_error_burst.sv
// Requester errors of many QPs with WRITEs queued behind
// ----------------------------------------------------------------------------
module dn_error_burst
  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;
  import dn_board_pkg::*;
#(
  parameter string       NAME   = "top_error_burst",
  parameter int unsigned FEWEST = 24,
  parameter int unsigned MOST   = 40,
  parameter int unsigned CAP    = 176,
  parameter int unsigned SPREAD = 0,

  // B's own key check fails the first WRITE of each failing pair, through an
  // rkey with a wrong tag, in place of the link's NAK. The WRITEs go to one
  // region of 2 MB pages, or to a region of each pair's own.
  parameter bit          BAD_RKEY    = 1'b0,
  parameter bit          OWN_REGIONS = 1'b0
) ();

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned     FIRST_A          = 9700;
  localparam int unsigned     FIRST_B          = 5700;
  localparam int unsigned     HEALTHY_A        = 100;
  localparam int unsigned     HEALTHY_B        = 600;
  localparam int unsigned     CQ               = 1;
  localparam int unsigned     PEER_CQ          = 2;
  localparam int unsigned     CQ_LOG           = 12;
  localparam int unsigned     SENDS            = 2;
  localparam int unsigned     WRITES           = 6;
  localparam int unsigned     POSTED           = 1 + SENDS + WRITES;
  localparam int unsigned     SEND_BYTES       = 50;
  localparam int unsigned     WRITE_BYTES      = 4096;
  localparam int unsigned     WRITE_PACKETS    = WRITE_BYTES / 1024;
  localparam int unsigned     FIRST_SHORTEST   = 64;
  localparam int unsigned     FIRST_LONGEST    = 963;
  localparam int unsigned     POSTED_PACKETS   = 1 + SENDS + WRITES * WRITE_PACKETS;
  localparam longint unsigned REGION_BYTES     = 65_536;
  localparam longint unsigned SEND_OFFSET      = 1024;
  localparam longint unsigned LATE_SEND_OFFSET = 2048;
  localparam longint unsigned RECV_OFFSET      = 32_768;
  localparam int unsigned     RECV_BYTES       = 256;
  localparam int unsigned     RECV_FEWEST      = 2;
  localparam int unsigned     RECV_MOST        = 4;
  localparam int unsigned     HEALTHY_WQES     = 8;
  localparam int unsigned     HEALTHY_LONGEST  = 4000;
  localparam int unsigned     POLL_CYCLES      = 32;
  localparam int unsigned     FLUSH_LIMIT      = 30_000;
  localparam int unsigned     QUIET_LIMIT      = 30_000;
  localparam bit [7:0]        REMOTE_ACCESS    = 8'd8;
  localparam bit [7:0]        NAK_ACCESS       = 8'h62;
  localparam bit [7:0]        NAK_SEQUENCE     = 8'h60;
  localparam bit [7:0]        EVENT_QP_ERROR   = 8'd2;
  localparam bit [19:0]       REG_QP_CELL_CAP  = 20'h00084;
  localparam int unsigned     CELL_BYTES       = 256;
  localparam int unsigned     PLANNED_CELLS    = 1024 / CELL_BYTES;

  dn_harness h ();

  // ==========================================================================
  // Failing pairs
  // ==========================================================================
  int unsigned     pairs;
  int unsigned     qp_a[$];
  int unsigned     qp_b[$];
  bit [23:0]       first_psn[$];
  int unsigned     first_length[$];
  bit              nak_seen[$];
  bit              late_posted[$];
  longint unsigned nak_cycle[$];
  longint unsigned error_cycle[$];
  int unsigned     after_error[$];
  int unsigned     after_cells[$];
  longint unsigned last_frame[$];
  int unsigned     events[$];
  bit [7:0]        event_syndrome[$];
  dn_model_region  source[$];
  dn_model_region  remote;
  dn_model_region  target[$];
  bit              peer_nak[$];
  longint unsigned peer_nak_cycle[$];
  int unsigned     peer_refusals[$];
  int unsigned     peer_late[$];
  int unsigned     peer_events[$];
  bit [7:0]        peer_syndrome[$];
  int unsigned     pair_of_a[int unsigned];
  int unsigned     pair_of_b[int unsigned];
  bit              polling = 1'b0;
  int unsigned     cqes_scanned = 0;
  bit              trace = 1'b0;

  // Offset of pair p's window in the region it writes
  function automatic longint unsigned offset_of(int unsigned p);
    return OWN_REGIONS ? 0 : longint'(p) * REGION_BYTES;
  endfunction

  function automatic bit [63:0] window(int unsigned p);
    return target[p].base_va + offset_of(p);
  endfunction

  // SQ index of a request PSN of pair p, or -1 outside every WQE posted
  function automatic int index_of(int unsigned p, bit [23:0] psn);
    int offset;
    offset = psn_diff(psn, first_psn[p]);
    if (offset < 0) return -1;
    if (offset < 1 + SENDS) return offset;
    if (offset < POSTED_PACKETS) return 1 + SENDS + (offset - 1 - SENDS) / WRITE_PACKETS;
    if (offset < POSTED_PACKETS + WRITE_PACKETS) return POSTED;
    if (offset == POSTED_PACKETS + WRITE_PACKETS) return POSTED + 1;
    return -1;
  endfunction

  // Fewest payload cells a packet of SQ index takes. Only packets staged
  // before a QP's error may leave after it (specification, section 8.1),
  // and a QP stages at most QP_CELL_CAP cells (section 7.4), so its frames
  // after its error CQE carry no more than that and one packet still being
  // planned.
  function automatic int unsigned cells_of(int unsigned p, int index);
    if (index == 0) return (first_length[p] + CELL_BYTES - 1) / CELL_BYTES;
    if (index <= SENDS || index == POSTED + 1) return 1;
    return 1024 / CELL_BYTES;
  endfunction

  // ==========================================================================
  // Frames of the failing pairs
  // ==========================================================================
  // Requests that A sends, by their first beat
  bit a_in_frame = 1'b0;

  always @(posedge h.clk) begin
    int unsigned bth;
    bit [7:0]    opcode;
    bit [23:0]   dqpn;
    bit [23:0]   psn;
    int unsigned p;
    int          index;
    if (h.a_tx_tvalid === 1'b1 && h.a_tx_tready === 1'b1) begin
      if (!a_in_frame) begin
        bth    = ({h.a_tx_tdata[12*8+:8], h.a_tx_tdata[13*8+:8]} == ETHERTYPE_IPV6) ?
                 14 + IPV6_BYTES + UDP_BYTES : 14 + IPV4_BYTES + UDP_BYTES;
        opcode = h.a_tx_tdata[8*bth+:8];
        dqpn   = {h.a_tx_tdata[8*(bth+5)+:8], h.a_tx_tdata[8*(bth+6)+:8],
                  h.a_tx_tdata[8*(bth+7)+:8]};
        psn    = {h.a_tx_tdata[8*(bth+9)+:8], h.a_tx_tdata[8*(bth+10)+:8],
                  h.a_tx_tdata[8*(bth+11)+:8]};
        if (pair_of_b.exists(int'(dqpn))) begin
          p     = pair_of_b[int'(dqpn)];
          index = index_of(p, psn);
          if (trace) begin
            $display("%s: cycle %0d A QP %0d sends %s PSN %06x, SQ index %0d", NAME, h.cycle,
                     qp_a[p], opcode_name(opcode), psn, index);
          end
          if (error_cycle[p] != 0) begin
            after_error[p]++;
            after_cells[p] += (index < 0) ? 0 : cells_of(p, index);
            last_frame[p]   = h.cycle;
          end
          if (index < 0) begin
            h.fail($sformatf("A QP %0d sent %s PSN %06x, which no WQE of the QP covers",
                             qp_a[p], opcode_name(opcode), psn));
          end else if (index >= POSTED) begin
            h.fail($sformatf("A QP %0d sent %s PSN %06x of SQ index %0d, posted after the QP's first flush CQE",
                             qp_a[p], opcode_name(opcode), psn, index));
          end
        end
      end
      a_in_frame = !(h.a_tx_tlast === 1'b1);
    end
  end

  // The link turns B's first answer to each failing QP into a NAK remote
  // access error at the first WRITE's PSN, held up to SPREAD cycles, and
  // drops B's other answers until it has left. A's model is told of the
  // failed WRITE as the NAK reaches A's receive port.
  bit a_rx_in_frame = 1'b0;

  always @(posedge h.clk) begin
    int unsigned bth;
    bit [23:0]   dqpn;
    bit [23:0]   psn;
    int unsigned p;
    if (h.a_rx_tvalid === 1'b1 && h.a_rx_tready === 1'b1) begin
      if (!a_rx_in_frame) begin
        bth  = ({h.a_rx_tdata[12*8+:8], h.a_rx_tdata[13*8+:8]} == ETHERTYPE_IPV6) ?
               14 + IPV6_BYTES + UDP_BYTES : 14 + IPV4_BYTES + UDP_BYTES;
        dqpn = {h.a_rx_tdata[8*(bth+5)+:8], h.a_rx_tdata[8*(bth+6)+:8],
                h.a_rx_tdata[8*(bth+7)+:8]};
        psn  = {h.a_rx_tdata[8*(bth+9)+:8], h.a_rx_tdata[8*(bth+10)+:8],
                h.a_rx_tdata[8*(bth+11)+:8]};
        if (pair_of_a.exists(int'(dqpn)) && h.a_rx_tdata[8*bth+:8] == OP_ACKNOWLEDGE &&
            h.a_rx_tdata[8*(bth+12)+:8] == NAK_ACCESS) begin
          p = pair_of_a[int'(dqpn)];
          if (trace) begin
            $display("%s: cycle %0d A QP %0d takes the NAK at PSN %06x", NAME, h.cycle,
                     qp_a[p], psn);
          end
          if (!nak_seen[p]) begin
            nak_seen[p]  = 1'b1;
            nak_cycle[p] = h.cycle;
            h.a.model.fail_next_send(qp_a[p], REMOTE_ACCESS);
          end
        end
      end
      a_rx_in_frame = !(h.a_rx_tlast === 1'b1);
    end
  end

  // B's own answers to the failing QPs, checked when B's key check fails
  // them
  always @(posedge h.clk) begin
    dn_roce_packet packet;
    dn_bytes_t     data;
    string         why;
    while (h.board != null && h.board.aside_frames[1].size() > 0) begin
      data   = h.board.aside_frames[1].pop_front();
      packet = new();
      if (!packet.unpack(data, why)) begin
        if (BAD_RKEY) begin
          h.fail($sformatf("B sent a frame to a failing QP that cannot be read (%s)", why));
        end
        continue;
      end
      if (trace) begin
        $display("%s: cycle %0d B QP %0d sends %s PSN %06x syndrome %02x", NAME, h.cycle,
                 qp_b[pair_of_a[int'(packet.dqpn)]], opcode_name(packet.opcode), packet.psn,
                 packet.aeth_syndrome);
      end
      if (BAD_RKEY) begin
        check_answer(pair_of_a[int'(packet.dqpn)], packet, data);
      end
    end
  end

  // B's key check must answer the first WRITE of each failing QP with a NAK
  // remote access error at its PSN. A refusal for room or a drop at once of
  // that WRITE first draws an RNR NAK or a sequence NAK at the same PSN,
  // which A's model follows. After its NAK, B may still send what it had
  // staged within the board's grace.
  function automatic void check_answer(int unsigned p, dn_roce_packet packet, dn_bytes_t data);
    dn_model_qp    qp;
    dn_roce_packet expected;
    qp = h.b.model.qps[qp_b[p]];
    if (packet.opcode != OP_ACKNOWLEDGE) begin
      h.fail($sformatf("B QP %0d sent %s PSN %06x, where only a NAK is expected", qp_b[p],
                       opcode_name(packet.opcode), packet.psn));
      return;
    end
    if (peer_nak[p]) begin
      peer_late[p]++;
      if (h.cycle - peer_nak_cycle[p] > h.board.error_grace) begin
        h.fail($sformatf("B QP %0d sent ACK PSN %06x syndrome %02x %0d cycles after its remote access NAK",
                         qp_b[p], packet.psn, packet.aeth_syndrome, h.cycle - peer_nak_cycle[p]));
      end
      return;
    end
    expected               = h.b.model.make_ack(qp, first_psn[p], 24'd0);
    expected.aeth_syndrome = packet.aeth_syndrome;
    expected.msn_free      = 1'b1;
    if (packet.psn == first_psn[p] && packet.aeth_syndrome == NAK_ACCESS) begin
      peer_nak[p]       = 1'b1;
      peer_nak_cycle[p] = h.cycle;
      void'(h.board.same_frame(1, expected, data));
    end else if (packet.psn == first_psn[p] &&
                 (packet.aeth_syndrome == {3'b001, qp.cfg.min_rnr} ||
                  packet.aeth_syndrome == NAK_SEQUENCE)) begin
      peer_refusals[p]++;
      if (h.board.same_frame(1, expected, data)) begin
        h.a.model.receive(expected);
      end
    end else begin
      h.fail($sformatf("B QP %0d sent ACK PSN %06x syndrome %02x before its remote access NAK at PSN %06x",
                       qp_b[p], packet.psn, packet.aeth_syndrome, first_psn[p]));
    end
  endfunction

  // ==========================================================================
  // Completions and events
  // ==========================================================================
  // A's CQEs, as the board checked them, show when each failing QP is in
  // ERROR. Its first flush CQE lets the late WQEs be posted.
  function automatic void scan_cqes(ref int unsigned due[$]);
    dn_cqe_t     cqe;
    int unsigned p;
    while (cqes_scanned < h.board.cqe_log[0].size()) begin
      cqe = h.board.cqe_log[0][cqes_scanned];
      cqes_scanned++;
      if (!pair_of_a.exists(int'(cqe.qpn))) continue;
      p = pair_of_a[int'(cqe.qpn)];
      if (trace) begin
        $display("%s: cycle %0d A CQE %s", NAME, h.cycle, describe_cqe(cqe));
      end
      if (cqe.status == REMOTE_ACCESS && error_cycle[p] == 0) begin
        error_cycle[p] = h.cycle;
      end
      if (cqe.status == CQE_FLUSHED && !late_posted[p]) begin
        late_posted[p] = 1'b1;
        due.push_back(p);
      end
    end
  endfunction

  function automatic void take_events();
    bit [127:0]  entry;
    int unsigned qpn;
    for (int side = 0; side < 2; side++) begin
      while (side ? h.b.take_event(entry) : h.a.take_event(entry)) begin
        qpn = int'(entry[55:32]);
        if (entry[7:0] == EVENT_QP_ERROR && side == 0 && pair_of_a.exists(qpn)) begin
          events[pair_of_a[qpn]]++;
          event_syndrome[pair_of_a[qpn]] = entry[15:8];
        end else if (BAD_RKEY && entry[7:0] == EVENT_QP_ERROR && side == 1 &&
                     pair_of_b.exists(qpn)) begin
          peer_events[pair_of_b[qpn]]++;
          peer_syndrome[pair_of_b[qpn]] = entry[15:8];
        end else begin
          h.fail($sformatf("%s wrote event type %0d syndrome %0d for QP or CQ %0d",
                           side ? "B" : "A", entry[7:0], entry[15:8], qpn));
        end
      end
    end
  endfunction

  // A WRITE and a SEND posted once the QP's flush has begun, so no packet of
  // theirs can have been staged before the QP entered ERROR
  task automatic post_late(int unsigned p);
    dn_send_wqe_t wqe;
    wqe             = '{default: 0};
    wqe.op          = WOP_WRITE;
    wqe.flags       = 8'h01;
    wqe.num_sge     = 8'd1;
    wqe.sge0        = h.sge_of(source[p], longint'(WRITES + 1) * WRITE_BYTES, WRITE_BYTES);
    wqe.raddr       = window(p) + longint'(WRITES + 1) * WRITE_BYTES;
    wqe.rkey        = target[p].key();
    h.a.post_send(qp_a[p], wqe);
    wqe.op          = WOP_SEND;
    wqe.sge0        = h.sge_of(source[p], LATE_SEND_OFFSET, SEND_BYTES);
    wqe.raddr       = 0;
    wqe.rkey        = 0;
    h.a.post_send(qp_a[p], wqe);
    h.a.ring_sq(qp_a[p]);
  endtask

  // B's CQEs of the failing pairs, whose answers the link replaces. When
  // B's key check fails them, the board checks their flushes instead.
  task automatic take_peer_cqes();
    dn_bytes_t data;
    while (h.b.take_cqe(PEER_CQ, data)) begin
    end
    h.b.return_cqes(PEER_CQ);
  endtask

  task automatic poll();
    int unsigned due[$];
    while (polling) begin
      repeat (POLL_CYCLES) @(posedge h.clk);
      h.drain_cqs();
      if (!BAD_RKEY) begin
        take_peer_cqes();
      end
      take_events();
      due = {};
      scan_cqes(due);
      foreach (due[i]) begin
        post_late(due[i]);
      end
    end
  endtask

  function automatic int unsigned late_done();
    int unsigned count;
    count = 0;
    foreach (late_posted[p]) begin
      if (late_posted[p]) count++;
    end
    return count;
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_send_wqe_t    wqe;
    dn_recv_wqe_t    rwqe;
    dn_model_region  region;
    bit [31:0]       key;
    int unsigned     receives;
    longint unsigned start;

    h.test_name      = NAME;
    trace            = $test$plusargs("burst_trace");
    h.watchdog_limit = 150_000;
    h.seed_from_simulator();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(CQ, CQ_LOG);
    h.b.create_cq(CQ, CQ_LOG);
    h.b.create_cq(PEER_CQ, CQ_LOG);
    if (!BAD_RKEY) begin
      h.own_cqs[1][PEER_CQ] = 1'b1;
    end
    h.board.keep_cqes     = 1'b1;
    h.refusals_unseen[1]  = 1'b1;
    h.a.reg_write(REG_QP_CELL_CAP, CAP);

    // healthy pair, checked by the models both ways
    cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'h51_0003, 24'h0a_2201, CQ);
    cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'h0a_2201, 24'h51_0003, CQ);
    h.connect(HEALTHY_A, HEALTHY_B, cfg_a, cfg_b);

    // Failing pairs, whose B QPs stand in for the peer. Their frames and
    // CQEs are kept from the models, and the WRITEs of every pair land in
    // one region of B. With BAD_RKEY, B's model holds each of them in ERROR
    // from the start, so it executes none of their requests and expects
    // their receive WQEs flushed, and B's memory must stay as it was.
    pairs = h.random.range(FEWEST, MOST);
    if (!OWN_REGIONS) begin
      remote = h.b.create_region(longint'(pairs) * REGION_BYTES, 0, 1'b1, 1'b0, 8'h8f, 16'd1,
                                 BAD_RKEY);
    end
    for (int unsigned p = 0; p < pairs; p++) begin
      qp_a.push_back(FIRST_A + p);
      qp_b.push_back(FIRST_B + p);
      first_psn.push_back(24'(h.random.next64()));
      nak_seen.push_back(1'b0);
      late_posted.push_back(1'b0);
      nak_cycle.push_back(0);
      error_cycle.push_back(0);
      after_error.push_back(0);
      after_cells.push_back(0);
      last_frame.push_back(0);
      events.push_back(0);
      event_syndrome.push_back(0);
      peer_nak.push_back(1'b0);
      peer_nak_cycle.push_back(0);
      peer_refusals.push_back(0);
      peer_late.push_back(0);
      peer_events.push_back(0);
      peer_syndrome.push_back(0);
      if (OWN_REGIONS) begin
        region = h.b.create_region(REGION_BYTES);
      end else begin
        region = remote;
      end
      target.push_back(region);
      pair_of_a[qp_a[p]] = p;
      pair_of_b[qp_b[p]] = p;
      cfg_a = h.pair_config(PMTU_1024, 1'b0, first_psn[p], 24'(p * 9001 + 7), CQ);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(p * 9001 + 7), first_psn[p], PEER_CQ);
      h.connect(qp_a[p], qp_b[p], cfg_a, cfg_b);
      h.board.set_aside(1, qp_b[p]);
      if (BAD_RKEY) begin
        h.b.model.set_state(qp_b[p], QPS_ERROR);
      end else begin
        h.b.model.qps[qp_b[p]].abandoned = 1'b1;
        h.link.b_to_a.nak_first(qp_a[p], first_psn[p], NAK_ACCESS, h.random.range(0, SPREAD));
      end
      source.push_back(h.a.create_region(REGION_BYTES));
      h.fill_region(0, source[p]);
    end
    $display("%s: %0d failing pairs, A QPs %0d to %0d, set up by cycle %0d", NAME, pairs,
             FIRST_A, FIRST_A + pairs - 1, h.cycle);

    // receive WQEs of B
    for (int unsigned p = 0; p < pairs; p++) begin
      receives = h.random.range(RECV_FEWEST, RECV_MOST);
      for (int unsigned n = 0; n < receives; n++) begin
        rwqe      = '{default: 0};
        rwqe.sge0 = h.sge_of(target[p], offset_of(p) + RECV_OFFSET + RECV_BYTES * n,
                             RECV_BYTES);
        h.b.post_recv(qp_b[p], rwqe);
      end
      h.b.ring_rq(qp_b[p]);
    end

    // A WRITE, two SENDs and six WRITEs of four packets on each failing QP
    for (int unsigned p = 0; p < pairs; p++) begin
      first_length.push_back(h.random.range(FIRST_SHORTEST, FIRST_LONGEST));
      key          = target[p].key();
      wqe          = '{default: 0};
      wqe.op       = WOP_WRITE;
      wqe.flags    = 8'h01;
      wqe.num_sge  = 8'd1;
      wqe.sge0     = h.sge_of(source[p], 0, first_length[p]);
      wqe.raddr    = window(p);
      wqe.rkey     = BAD_RKEY ? {key[31:8], ~key[7:0]} : key;
      h.a.post_send(qp_a[p], wqe);
      for (int unsigned s = 0; s < SENDS; s++) begin
        wqe.op    = WOP_SEND;
        wqe.sge0  = h.sge_of(source[p], SEND_OFFSET + 64 * s, SEND_BYTES);
        wqe.raddr = 0;
        wqe.rkey  = 0;
        h.a.post_send(qp_a[p], wqe);
      end
      for (int unsigned w = 0; w < WRITES; w++) begin
        wqe.op    = WOP_WRITE;
        wqe.sge0  = h.sge_of(source[p], longint'(w + 1) * WRITE_BYTES, WRITE_BYTES);
        wqe.raddr = window(p) + longint'(w + 1) * WRITE_BYTES;
        wqe.rkey  = key;
        h.a.post_send(qp_a[p], wqe);
      end
    end
    for (int unsigned w = 0; w < HEALTHY_WQES; w++) begin
      h.post_random(0, HEALTHY_A, HEALTHY_B, 1'b0, HEALTHY_LONGEST);
      h.post_random(1, HEALTHY_B, HEALTHY_A, 1'b0, HEALTHY_LONGEST);
    end

    // every doorbell at once
    start   = h.cycle;
    polling = 1'b1;
    fork
      poll();
    join_none
    h.a.ring_sq(HEALTHY_A);
    h.b.ring_sq(HEALTHY_B);
    for (int unsigned p = 0; p < pairs; p++) begin
      h.a.ring_sq(qp_a[p]);
    end
    $display("%s: doorbells rung from cycle %0d to %0d", NAME, start, h.cycle);

    // every failing QP in its flush, then the late WQEs completed
    while (late_done() < pairs && h.cycle - start < FLUSH_LIMIT) begin
      @(posedge h.clk);
    end
    if (late_done() < pairs) begin
      h.fail($sformatf("%0d of %0d failing QPs wrote no flush CQE within %0d cycles of the doorbells",
                       pairs - late_done(), pairs, FLUSH_LIMIT));
    end

    // the healthy pair again, after B's errors
    if (BAD_RKEY) begin
      for (int unsigned w = 0; w < HEALTHY_WQES; w++) begin
        h.post_random(0, HEALTHY_A, HEALTHY_B, 1'b0, HEALTHY_LONGEST);
        h.post_random(1, HEALTHY_B, HEALTHY_A, 1'b0, HEALTHY_LONGEST);
      end
      h.a.ring_sq(HEALTHY_A);
      h.b.ring_sq(HEALTHY_B);
      $display("%s: healthy pair rung again at cycle %0d", NAME, h.cycle);
    end
    h.wait_quiet(QUIET_LIMIT);
    polling = 1'b0;
    repeat (2 * POLL_CYCLES) @(posedge h.clk);
    h.drain_cqs();
    take_events();

    // the NAK and the QP error event of each failing pair
    for (int unsigned p = 0; p < pairs; p++) begin
      if (!nak_seen[p]) begin
        h.fail($sformatf("A QP %0d took no NAK for PSN %06x", qp_a[p], first_psn[p]));
      end
      if (events[p] != 1 || event_syndrome[p] != REMOTE_ACCESS) begin
        h.fail($sformatf("A wrote %0d QP error events for QP %0d (last syndrome %0d), expected one with syndrome %0d",
                         events[p], qp_a[p], event_syndrome[p], REMOTE_ACCESS));
      end
      if (BAD_RKEY && !peer_nak[p]) begin
        h.fail($sformatf("B QP %0d sent no remote access NAK for PSN %06x", qp_b[p],
                         first_psn[p]));
      end
      if (BAD_RKEY && (peer_events[p] != 1 || peer_syndrome[p] != REMOTE_ACCESS)) begin
        h.fail($sformatf("B wrote %0d QP error events for QP %0d (last syndrome %0d), expected one with syndrome %0d",
                         peer_events[p], qp_b[p], peer_syndrome[p], REMOTE_ACCESS));
      end
      if (after_cells[p] > CAP + PLANNED_CELLS) begin
        h.fail($sformatf("A QP %0d sent %0d frames of at least %0d payload cells after its error CQE, more than QP_CELL_CAP (%0d) and one planned packet can have held staged",
                         qp_a[p], after_error[p], after_cells[p], CAP));
      end
      $display("%s: A QP %0d from PSN %06x, NAK taken at cycle %0d, error CQE seen by cycle %0d, %0d frames (%0d cells) after it, the last at cycle %0d",
               NAME, qp_a[p], first_psn[p], nak_cycle[p], error_cycle[p], after_error[p],
               after_cells[p], last_frame[p]);
      if (BAD_RKEY) begin
        $display("%s: B QP %0d sent its NAK at cycle %0d after %0d refusals, and %0d frames after it",
                 NAME, qp_b[p], peer_nak_cycle[p], peer_refusals[p], peer_late[p]);
      end
    end
    h.finish();
  end

endmodule
