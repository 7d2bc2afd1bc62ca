// ----------------------------------------------------------------------------
// tb.sv
// SRQ WQEs taken by SENDs just before their QPs move to ERROR
// ----------------------------------------------------------------------------
// B holds an SRQ of 60 receive WQEs of 4 KB, shared by one healthy QP and 26
// further QPs. For each further QP in turn A sends one SEND of 0 or 200
// bytes, and d cycles after B's receive port takes its frame (d = 0, 12, ...,
// 300) B's QP is moved to ERROR, after which the test waits until B is quiet.
// A's further QPs never time out, so nothing is sent again. The healthy QP
// then gets one SEND for every SRQ WQE still without a CQE. Every SRQ WQE must
// complete exactly once, on the receive CQ of the QP that took it, so the
// further QPs complete at most one each and the healthy QP's SENDs all
// complete with success and draw no RNR NAK (specification, sections 8.2 and
// 8.5). A further QP whose SEND B acknowledged took an SRQ WQE, so it must
// complete one with success, and one whose SEND B never acknowledged may
// complete only a flush. The models see none of this traffic.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;
  import dn_board_pkg::*;

  localparam int unsigned SRQN            = 5;
  localparam int unsigned SRQ_LOG         = 8;
  localparam int unsigned SRQ_WQES        = 60;
  localparam int unsigned WQE_BYTES       = 4096;
  localparam int unsigned SEND_CQ         = 1;
  localparam int unsigned RECV_CQ         = 2;
  localparam int unsigned HEALTHY_A       = 200;
  localparam int unsigned HEALTHY_B       = 800;
  localparam int unsigned FIRST_A         = 201;
  localparam int unsigned FIRST_B         = 801;
  localparam int unsigned STEPS           = 26;
  localparam int unsigned STEP            = 12;
  localparam int unsigned QUIET_CYCLES    = 1_000;
  localparam int unsigned QUIET_LIMIT     = 20_000;
  localparam int unsigned HEALTHY_CYCLES  = 50_000;
  localparam int unsigned HEALTHY_LONGEST = 900;
  localparam int unsigned CNT_PARK_DROP   = 6;

  dn_harness h ();

  string       name   = "top_srq_error_taken";
  int unsigned errors = 0;

  // SRQ index to the QP whose CQE named it
  int unsigned completed[int unsigned];
  // per QP of B: receive CQEs, and per QP of A: ACKs, RNR NAKs and send CQEs
  int unsigned receive_cqes[int unsigned];
  int unsigned receive_successes[int unsigned];
  bit [23:0]   send_psn[int unsigned];
  bit          acked[int unsigned];
  int unsigned rnr_naks[int unsigned];
  int unsigned send_cqes[int unsigned];
  int unsigned send_errors[int unsigned];

  function automatic void fail(string message);
    errors++;
    $error("%s: %s", name, message);
  endfunction

  // B's answers to A: ACKs of a QP's SEND and RNR NAKs, by A's QP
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
      end else if (packet.aeth_syndrome[7:5] == 3'b000 && send_psn.exists(qa) &&
                   psn_diff(packet.psn, send_psn[qa]) >= 0) begin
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
    if (qb != HEALTHY_B && (qb < FIRST_B || qb >= FIRST_B + STEPS)) begin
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
    if (status == 8'd0) begin
      receive_successes[qb]++;
    end else if (status != 8'd4) begin
      fail($sformatf("QP %0d completed SRQ WQE %0d with status %0d", qb, index, status));
    end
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

  // One signaled SEND of length bytes on A's qpn
  function automatic void post_send_of(int unsigned qa, longint unsigned length);
    dn_model_region source;
    dn_send_wqe_t   wqe;
    source = h.a.create_region(length + 8);
    h.fill_region(0, source);
    wqe         = '{default: 0};
    wqe.op      = WOP_SEND;
    wqe.flags   = 8'h01;
    wqe.num_sge = (length == 0) ? 8'd0 : 8'd1;
    if (length != 0) begin
      wqe.sge0 = h.sge_of(source, 0, length);
    end
    h.a.post_send(qa, wqe);
  endfunction

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  buffer;
    dn_recv_wqe_t    rwqe;
    int unsigned     qa;
    int unsigned     qb;
    int unsigned     length;
    int unsigned     waited;
    int unsigned     without_cqe;
    int unsigned     rnr_before;
    int unsigned     healthy_cqes;
    bit [31:0]       park_before;
    bit [31:0]       park_after;
    longint unsigned start;
    string           missing;

    h.test_name      = name;
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();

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
    end
    h.b.ring_srq(SRQN);

    // the healthy QP, then the further QPs, whose peers never time out
    for (int unsigned q = 0; q <= STEPS; q++) begin
      qa    = (q == 0) ? HEALTHY_A : FIRST_A + q - 1;
      qb    = (q == 0) ? HEALTHY_B : FIRST_B + q - 1;
      cfg_a = h.pair_config(PMTU_1024, q % 2, 24'(q * 4000 + 17), 24'(q * 300 + 5), SEND_CQ);
      cfg_b = h.pair_config(PMTU_1024, q % 2, 24'(q * 300 + 5), 24'(q * 4000 + 17), SEND_CQ);
      cfg_b.flags = cfg_b.flags | (8'h1 << QPF_SRQ);
      cfg_b.srqn  = 8'(SRQN);
      cfg_b.rcqn  = 10'(RECV_CQ);
      if (q != 0) begin
        cfg_a.timeout = 5'd0;
      end
      h.connect(qa, qb, cfg_a, cfg_b);
      h.board.set_aside(0, qa);
      h.board.set_aside(1, qb);
      acked[qa]    = 1'b0;
      rnr_naks[qa] = 0;
      send_cqes[qa]    = 0;
      send_errors[qa]  = 0;
      receive_cqes[qb] = 0;
      receive_successes[qb] = 0;
    end
    repeat (2000) @(posedge h.clk);

    // the sweep of d over the further QPs
    for (int unsigned step = 0; step < STEPS; step++) begin
      qa     = FIRST_A + step;
      qb     = FIRST_B + step;
      length = (step % 2) ? 200 : 0;
      send_psn[qa] = h.a.model.qps[qa].cfg.sq_psn;
      post_send_of(qa, length);
      h.a.ring_sq(qa);

      waited = 0;
      while (!(h.b.s_axis_rx_tvalid && h.b.s_axis_rx_tready && h.b.s_axis_rx_tlast) &&
             waited < QUIET_LIMIT) begin
        @(posedge h.clk);
        waited++;
      end
      repeat (step * STEP) @(posedge h.clk);
      h.b.modify_qp(qb, QPS_ERROR, 1'b0, 0, 1'b0, 0);
      wait_b_quiet();
      $display("%s: d %0d, SEND of %0d bytes on QP %0d, %s, %0d SRQ WQEs completed by it, %0d RNR NAKs",
               name, step * STEP, length, qb, acked[qa] ? "acknowledged" : "not acknowledged",
               receive_cqes[qb], rnr_naks[qa]);
    end

    // a SEND for every SRQ WQE without a CQE on the healthy QP
    without_cqe = SRQ_WQES - completed.num();
    $display("%s: %0d of %0d SRQ WQEs have no CQE after the sweep", name, without_cqe,
             SRQ_WQES);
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

    // every SRQ WQE once, and a success for exactly the acknowledged SENDs
    for (int unsigned step = 0; step < STEPS; step++) begin
      if (acked[FIRST_A + step] && receive_cqes[FIRST_B + step] == 0) begin
        fail($sformatf("d %0d: B acknowledged the SEND of QP %0d and completed no SRQ WQE for it",
                       step * STEP, FIRST_B + step));
      end else if (acked[FIRST_A + step] && receive_successes[FIRST_B + step] == 0) begin
        fail($sformatf("d %0d: B acknowledged the SEND of QP %0d and flushed its SRQ WQE",
                       step * STEP, FIRST_B + step));
      end else if (!acked[FIRST_A + step] && receive_successes[FIRST_B + step] != 0) begin
        fail($sformatf("d %0d: B completed the SEND of QP %0d with success without an ACK",
                       step * STEP, FIRST_B + step));
      end
    end
    missing = "";
    for (int unsigned n = 0; n < SRQ_WQES; n++) begin
      if (!completed.exists(n)) begin
        missing = {missing, $sformatf(" %0d", n)};
      end
    end
    if (missing != "") begin
      fail($sformatf("SRQ WQEs without a CQE at the end:%s", missing));
    end

    if (errors == 0) begin
      $display("PASS");
    end
    $finish;
  end

endmodule
