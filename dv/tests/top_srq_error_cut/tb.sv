// ----------------------------------------------------------------------------
// tb.sv
// SRQ WQEs of SENDs cut by their QPs' errors
// ----------------------------------------------------------------------------
// B holds an SRQ of 64 receive WQEs of 8 KB, shared by one healthy QP and 37
// further QPs. Each further QP gets one SEND of 3 to 8 packets at PMTU 1,024,
// sent by hand into B's receive port with AckReq on every packet, and its QP
// moves to ERROR during the message. In 27 cases a QP_MODIFY to
// ERROR follows d cycles after packet k has reached B's receive port, for
// every cut point k of every message length, and the rest of the message is
// sent once the command has completed. In 10 cases the placement write of
// packet j fails on B's host, and the rest of the message follows either at
// once or after B has settled. The cases run one at a time in a random order.
// The healthy QP then gets one SEND for every SRQ WQE still without a CQE.
// Every SRQ WQE must complete exactly once, on the receive CQ of the QP that
// took it, so a cut QP completes at most one, with status 4 after QP_MODIFY
// and status 6 after the failed write, and the healthy QP's SENDs all
// complete with success and draw no RNR NAK (specification, sections 8.2,
// 8.5, 9.1 and 9.2). A cut QP whose SEND B acknowledged in part, or whose
// write failed, took an SRQ WQE, so it must complete one. SRQ WQEs are taken
// in queue order, so the cut QPs complete rising SRQ indices in the order
// they ran, all below the healthy QP's. A QP_DESTROY in mid-message is left
// out, because its outcome is undefined (specification, section 10.5). The
// models see none of this traffic.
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
  localparam int unsigned HEALTHY_A       = 200;
  localparam int unsigned HEALTHY_B       = 800;
  localparam int unsigned FIRST_A         = 201;
  localparam int unsigned FIRST_B         = 801;
  localparam int unsigned SHORTEST        = 3;
  localparam int unsigned LONGEST         = 8;
  localparam int unsigned LAST_LEAST      = 400;
  localparam int unsigned FAIL_OFFSET     = 256;
  localparam int unsigned PORT_LIMIT      = 20_000;
  localparam int unsigned QUIET_CYCLES    = 1_000;
  localparam int unsigned QUIET_LIMIT     = 20_000;
  localparam int unsigned HEALTHY_CYCLES  = 60_000;
  localparam int unsigned HEALTHY_LONGEST = 2_500;
  localparam int unsigned CNT_QP_DROP     = 5;
  localparam int unsigned CNT_PARK_DROP   = 6;
  localparam bit [7:0]    STATUS_FLUSHED  = 8'd4;
  localparam bit [7:0]    STATUS_HOST     = 8'd6;
  localparam int unsigned REPORTED        = 4;

  // ==========================================================================
  // Cases
  // ==========================================================================
  // cut: packets sent before the QP_MODIFY, or the packet whose write fails
  // counted from 0
  typedef struct {
    int unsigned packets;
    int unsigned cut;
    bit          write_fails;
    bit          hold;
    int unsigned delay;
  } case_t;

  // failing packet and whether the rest waits until B has settled
  localparam int unsigned FAIL_CASES = 10;
  localparam int unsigned FAIL_PACKETS[FAIL_CASES] = '{3, 3, 4, 5, 5, 6, 7, 8, 8, 8};
  localparam int unsigned FAIL_AT[FAIL_CASES]      = '{0, 1, 1, 0, 3, 2, 6, 4, 0, 7};
  localparam bit          FAIL_HOLD[FAIL_CASES]    = '{1, 0, 1, 0, 1, 1, 0, 1, 1, 0};
  localparam int unsigned DELAYS[7]                = '{0, 3, 10, 30, 80, 200, 500};

  dn_harness h ();

  string       name   = "top_srq_error_cut";
  int unsigned errors = 0;
  case_t       cases[$];

  // SRQ index to the QP whose CQE named it
  int unsigned completed[int unsigned];
  // per QP of B: receive CQEs with the last index and status, per QP of A:
  // answers and send CQEs
  int unsigned receive_cqes[int unsigned];
  int unsigned receive_index[int unsigned];
  bit [7:0]    receive_status[int unsigned];
  bit [23:0]   first_psn[int unsigned];
  bit          acked[int unsigned];
  int unsigned rnr_naks[int unsigned];
  bit [7:0]    naks[int unsigned][$];
  int unsigned send_cqes[int unsigned];
  int unsigned send_errors[int unsigned];

  dn_model_region buffers[$];

  // frames taken by B's receive port
  longint unsigned rx_frames = 0;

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

  // B's answers to A, by A's QP
  function automatic void take_answers();
    dn_bytes_t     data;
    dn_route_t     route;
    dn_roce_packet packet;
    string         why;
    int unsigned   qa;
    while (h.board.aside_frames[1].size() > 0) begin
      data   = h.board.aside_frames[1].pop_front();
      packet = new();
      if (!route_of(data, route, why) || !packet.unpack(data, why)) begin
        fail($sformatf("B sent a frame that cannot be read: %s", why));
        continue;
      end
      qa = int'(route.dqpn);
      if (packet.opcode != OP_ACKNOWLEDGE) begin
        fail($sformatf("B sent %s to A's QP %0d", opcode_name(packet.opcode), qa));
      end else if (packet.aeth_syndrome[7:5] == 3'b001) begin
        rnr_naks[qa]++;
      end else if (packet.aeth_syndrome[7:5] != 3'b000) begin
        naks[qa].push_back(packet.aeth_syndrome);
      end else if (first_psn.exists(qa) && psn_diff(packet.psn, first_psn[qa]) >= 0) begin
        acked[qa] = 1'b1;
      end
    end
    h.board.aside_frames[0] = {};
  endfunction

  // One CQE of B, checked against the SRQ and the CQ it must be on
  function automatic void check_receive_cqe(int unsigned cqn, dn_bytes_t cqe);
    int unsigned qb;
    bit [15:0]   index;
    bit [7:0]    status;
    bit [7:0]    flags;
    qb     = int'({cqe[2], cqe[1], cqe[0]});
    index  = {cqe[7], cqe[6]};
    status = cqe[5];
    flags  = cqe[8];
    if (qb != HEALTHY_B && (qb < FIRST_B || qb >= FIRST_B + cases.size())) begin
      fail($sformatf("B wrote a CQE of QP %0d, which is none of its QPs", qb));
      return;
    end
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
    if (qb != HEALTHY_B && receive_cqes[qb] > 1) begin
      fail($sformatf("QP %0d, which received one SEND, completed %0d SRQ WQEs", qb,
                     receive_cqes[qb]));
    end
    if (qb == HEALTHY_B && status != 8'd0) begin
      fail($sformatf("the healthy QP %0d completed SRQ WQE %0d with status %0d", qb, index,
                     status));
    end
  endfunction

  function automatic void take_cqes();
    dn_bytes_t   cqe;
    int unsigned qa;
    while (h.b.take_cqe(RECV_CQ, cqe)) begin
      check_receive_cqe(RECV_CQ, cqe);
    end
    while (h.b.take_cqe(SEND_CQ, cqe)) begin
      check_receive_cqe(SEND_CQ, cqe);
    end
    while (h.a.take_cqe(SEND_CQ, cqe)) begin
      qa = int'({cqe[2], cqe[1], cqe[0]});
      send_cqes[qa]++;
      if (cqe[5] != 8'd0) begin
        send_errors[qa]++;
      end
    end
  endfunction

  // Until B's host, transmit and receive ports have been idle for a while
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

  // Until B's receive port has taken frames frames in all
  task automatic wait_rx_frames(longint unsigned frames);
    int unsigned waited;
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
  // Hand-made SENDs
  // ==========================================================================
  // The packets of one SEND of A's QP, AckReq on each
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

  // The host line of every SRQ buffer that a packet's payload reaches
  function automatic void fail_packet_writes(int unsigned packet);
    longint unsigned offset;
    longint unsigned line;
    offset = longint'(packet) * MTU_BYTES + FAIL_OFFSET;
    foreach (buffers[i]) begin
      line = buffers[i].pages[offset / 4096] + offset % 4096;
      h.b.mem.add_error_range(line, line + 127, 1'b0, 1'b1);
    end
  endfunction

  // One signaled SEND of length bytes on A's qpn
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

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  buffer;
    dn_recv_wqe_t    rwqe;
    dn_bytes_t       frames[$];
    case_t           one;
    int unsigned     qa;
    int unsigned     qb;
    int unsigned     pick;
    int unsigned     waited;
    int unsigned     without_cqe;
    int unsigned     rnr_before;
    int unsigned     healthy_cqes;
    int unsigned     held_frames;
    int              previous;
    int unsigned     previous_qb;
    int unsigned     lowest_healthy;
    bit [31:0]       park_before;
    bit [31:0]       park_after;
    bit [31:0]       drops_before;
    bit [31:0]       drops_after;
    bit [7:0]        wanted;
    longint unsigned start;
    int unsigned     bad;
    string           missing;
    string           answer;
    string           problems;

    h.test_name      = name;
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();

    // every cut point of every length, and the failed writes, in a random order
    for (int unsigned packets = SHORTEST; packets <= LONGEST; packets++) begin
      for (int unsigned cut = 1; cut < packets; cut++) begin
        cases.push_back('{packets, cut, 1'b0, 1'b1, 0});
      end
    end
    for (int unsigned i = 0; i < FAIL_CASES; i++) begin
      cases.push_back('{FAIL_PACKETS[i], FAIL_AT[i], 1'b1, FAIL_HOLD[i], 0});
    end
    for (int unsigned i = cases.size() - 1; i > 0; i--) begin
      pick        = h.random.range(0, i);
      one         = cases[i];
      cases[i]    = cases[pick];
      cases[pick] = one;
    end
    foreach (cases[i]) begin
      cases[i].delay = DELAYS[h.random.range(0, $size(DELAYS) - 1)];
    end

    h.reset_for(8);
    h.bring_up();
    h.board.expect_mismatches = 1'b1;
    h.a.create_cq(SEND_CQ, 10);
    h.b.create_cq(SEND_CQ, 10);
    h.b.create_cq(RECV_CQ, 10);
    h.b.create_srq(SRQN, SRQ_LOG);
    for (int unsigned n = 0; n < SRQ_WQES; n++) begin
      buffer    = h.b.create_region(WQE_BYTES);
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(buffer, 0, WQE_BYTES);
      h.b.post_srq(SRQN, rwqe);
      buffers.push_back(buffer);
    end
    h.b.ring_srq(SRQN);

    // the healthy QP, then the cut QPs, whose answers never reach A
    for (int unsigned q = 0; q <= cases.size(); q++) begin
      qa    = (q == 0) ? HEALTHY_A : FIRST_A + q - 1;
      qb    = (q == 0) ? HEALTHY_B : FIRST_B + q - 1;
      cfg_a = h.pair_config(PMTU_1024, q % 2, 24'(q * 4000 + 17), 24'(q * 300 + 5), SEND_CQ);
      cfg_b = h.pair_config(PMTU_1024, q % 2, 24'(q * 300 + 5), 24'(q * 4000 + 17), SEND_CQ);
      cfg_b.flags = cfg_b.flags | (8'h1 << QPF_SRQ);
      cfg_b.srqn  = 8'(SRQN);
      cfg_b.rcqn  = 10'(RECV_CQ);
      h.connect(qa, qb, cfg_a, cfg_b);
      h.board.set_aside(0, qa);
      h.board.set_aside(1, qb);
      if (q != 0) begin
        h.link.b_to_a.drop_all(qa);
      end
      acked[qa]        = 1'b0;
      rnr_naks[qa]     = 0;
      naks[qa]         = {};
      send_cqes[qa]    = 0;
      send_errors[qa]  = 0;
      receive_cqes[qb] = 0;
    end
    repeat (2000) @(posedge h.clk);
    h.b.read_counter(CNT_QP_DROP, drops_before);

    // the cut QPs one at a time
    held_frames = 0;
    foreach (cases[c]) begin
      qa = FIRST_A + c;
      qb = FIRST_B + c;
      first_psn[qa] = h.a.model.qps[qa].cfg.sq_psn;
      send_frames(qa, cases[c].packets, frames);
      start = rx_frames;
      if (!cases[c].write_fails) begin
        for (int unsigned i = 0; i < cases[c].cut; i++) begin
          h.link.a_to_b.source.send(frames[i]);
        end
        wait_rx_frames(start + cases[c].cut);
        repeat (cases[c].delay) @(posedge h.clk);
        h.b.modify_qp(qb, QPS_ERROR, 1'b0, 0, 1'b0, 0);
        for (int unsigned i = cases[c].cut; i < cases[c].packets; i++) begin
          h.link.a_to_b.source.send(frames[i]);
        end
        held_frames += cases[c].packets - cases[c].cut;
        wait_rx_frames(start + cases[c].packets);
      end else begin
        fail_packet_writes(cases[c].cut);
        for (int unsigned i = 0; i < cases[c].packets; i++) begin
          if (cases[c].hold && i == cases[c].cut + 1) begin
            wait_rx_frames(start + i);
            wait_b_quiet();
          end
          h.link.a_to_b.source.send(frames[i]);
        end
        wait_rx_frames(start + cases[c].packets);
      end
      wait_b_quiet();
      h.b.mem.clear_error_ranges();

      answer = "";
      for (int i = 0; i < naks[qa].size(); i++) begin
        answer = {answer, $sformatf(", NAK %02x", naks[qa][i])};
      end
      if (receive_cqes[qb] == 0) begin
        answer = {answer, ", no SRQ WQE completed"};
      end else begin
        answer = {answer, $sformatf(", SRQ WQE %0d completed with status %0d",
                                    receive_index[qb], receive_status[qb])};
      end
      if (cases[c].write_fails) begin
        $display("%s: QP %0d, write of packet %0d of %0d fails, rest %s: %s%s",
                 name, qb, cases[c].cut + 1, cases[c].packets,
                 cases[c].hold ? "held" : "at once",
                 acked[qa] ? "acknowledged" : "not acknowledged", answer);
      end else begin
        $display("%s: QP %0d, ERROR %0d cycles after %0d of %0d packets: %s%s",
                 name, qb, cases[c].delay, cases[c].cut, cases[c].packets,
                 acked[qa] ? "acknowledged" : "not acknowledged", answer);
      end
    end
    h.b.read_counter(CNT_QP_DROP, drops_after);
    $display("%s: %0d packets sent after a QP_MODIFY to ERROR, %0d frames dropped for a QP not in RTR or RTS",
             name, held_frames, drops_after - drops_before);

    // a SEND for every SRQ WQE without a CQE on the healthy QP
    without_cqe = SRQ_WQES - completed.num();
    $display("%s: %0d of %0d SRQ WQEs have no CQE after the cuts", name, without_cqe, SRQ_WQES);
    h.b.read_counter(CNT_PARK_DROP, park_before);
    rnr_before = rnr_naks[HEALTHY_A];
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
    h.b.read_counter(CNT_PARK_DROP, park_after);
    healthy_cqes = receive_cqes[HEALTHY_B];
    $display("%s: the healthy QP's %0d SENDs: %0d receive CQEs on B, %0d send CQEs on A after %0d cycles, %0d RNR NAKs, %0d requests refused for RX room",
             name, without_cqe, healthy_cqes, send_cqes[HEALTHY_A], h.cycle - start,
             rnr_naks[HEALTHY_A] - rnr_before, park_after - park_before);

    // the healthy QP's SENDs
    if (healthy_cqes != without_cqe) begin
      fail($sformatf("%0d of the healthy QP's %0d SENDs completed on B, one for each SRQ WQE without a CQE",
                     healthy_cqes, without_cqe));
    end
    if (send_cqes[HEALTHY_A] != without_cqe || send_errors[HEALTHY_A] != 0) begin
      fail($sformatf("%0d of the healthy QP's %0d SENDs completed on A, %0d with an error status",
                     send_cqes[HEALTHY_A], without_cqe, send_errors[HEALTHY_A]));
    end
    if (rnr_naks[HEALTHY_A] - rnr_before > park_after - park_before) begin
      fail($sformatf("B sent %0d RNR NAKs to the healthy QP while SRQ WQEs without a CQE remained, %0d requests were refused for RX room",
                     rnr_naks[HEALTHY_A] - rnr_before, park_after - park_before));
    end

    // the cut QPs: one SRQ WQE each if taken, with the status of the cut, in
    // queue order
    previous       = -1;
    previous_qb    = 0;
    lowest_healthy = SRQ_WQES;
    foreach (completed[n]) begin
      if (completed[n] == HEALTHY_B && n < lowest_healthy) begin
        lowest_healthy = n;
      end
    end
    bad = 0;
    foreach (cases[c]) begin
      qa       = FIRST_A + c;
      qb       = FIRST_B + c;
      wanted   = cases[c].write_fails ? STATUS_HOST : STATUS_FLUSHED;
      problems = "";
      if (cases[c].write_fails && receive_cqes[qb] == 0) begin
        problems = {problems, ", its write failed and it completed no SRQ WQE"};
      end
      if (!cases[c].write_fails && acked[qa] && receive_cqes[qb] == 0) begin
        problems = {problems, ", B acknowledged the SEND in part and completed no SRQ WQE for it"};
      end
      if (receive_cqes[qb] != 0) begin
        if (receive_status[qb] != wanted) begin
          problems = {problems, $sformatf(", SRQ WQE %0d completed with status %0d, expected %0d",
                                          receive_index[qb], receive_status[qb], wanted)};
        end
        if (int'(receive_index[qb]) <= previous) begin
          problems = {problems, $sformatf(", SRQ WQE %0d completed after QP %0d, cut earlier, completed WQE %0d",
                                          receive_index[qb], previous_qb, previous)};
        end
        if (receive_index[qb] > lowest_healthy) begin
          problems = {problems, $sformatf(", SRQ WQE %0d completed above the healthy QP's WQE %0d",
                                          receive_index[qb], lowest_healthy)};
        end
        previous    = int'(receive_index[qb]);
        previous_qb = qb;
      end
      if (problems != "") begin
        bad++;
        problems = $sformatf("QP %0d, %s %0d of %0d packets: %s", qb,
                             cases[c].write_fails ? "write failed on packet" : "ERROR after",
                             cases[c].write_fails ? cases[c].cut + 1 : cases[c].cut,
                             cases[c].packets, problems.substr(2, problems.len() - 1));
        if (bad <= REPORTED) begin
          fail(problems);
        end else begin
          $display("%s: %s", name, problems);
        end
      end
    end
    if (bad != 0) begin
      fail($sformatf("%0d of %0d cut QPs did not complete their SRQ WQEs as sections 8.5 and 9.1 state",
                     bad, cases.size()));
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
