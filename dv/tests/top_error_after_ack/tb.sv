// ----------------------------------------------------------------------------
// tb.sv
// Acknowledged receive WQEs kept through a QP error
// ----------------------------------------------------------------------------
// B's host answers writes 3,000 cycles after their data. In each case A sends
// one message of 200 bytes to a fresh QP of B, which places it and sends the
// ACK, and 72 cycles after the ACK has reached A, B's QP goes to ERROR while
// the placement write still waits for its response. The receive WQE that the
// message took must complete with status 0, ahead of the flushes of the QP's
// later receive WQEs (specification, sections 8.2 and 8.5).
//
//   case 0  SEND, three receive WQEs of 4 KB on the RQ, QP_MODIFY to ERROR
//   case 1  SEND, three WQEs of 4 KB on an SRQ, QP_MODIFY to ERROR
//   case 2  WRITE with immediate, as case 0
//   case 3  SEND, as case 0, then a WRITE whose rkey fails, so B's responder
//           moves the QP to ERROR with a NAK remote access error
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned CASES          = 4;
  localparam int unsigned FIRST_A        = 100;
  localparam int unsigned FIRST_B        = 600;
  localparam int unsigned CQ             = 1;
  localparam int unsigned SRQN           = 2;
  localparam int unsigned RECV_WQES      = 3;
  localparam int unsigned WQE_BYTES      = 4096;
  localparam int unsigned MESSAGE        = 200;
  localparam int unsigned WRITE_CYCLES   = 3000;
  localparam int unsigned ACK_TO_ERROR   = 72;
  localparam int unsigned WAIT_LIMIT     = 50_000;
  localparam bit [7:0]    EVENT_QP_ERROR = 8'd2;
  localparam bit [7:0]    REMOTE_ACCESS  = 8'd8;

  dn_harness h ();

  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("top_error_after_ack: %s", message);
  endfunction

  // frames taken by A's receive port
  longint unsigned a_rx_frames = 0;

  always @(posedge h.clk) begin
    if (h.a_rx_tvalid === 1'b1 && h.a_rx_tready === 1'b1 && h.a_rx_tlast === 1'b1) begin
      a_rx_frames++;
    end
  end

  // Until the model of qp has seen its engine cover psn
  task automatic wait_covered(dn_model_qp qp, bit [23:0] psn, string what);
    int unsigned waited;
    waited = 0;
    while (psn_diff(psn, qp.covered_psn) > 0) begin
      @(posedge h.clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        $fatal(1, "top_error_after_ack: B did not acknowledge %s within %0d cycles", what,
               WAIT_LIMIT);
      end
    end
  endtask

  task automatic run_case(int unsigned number);
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  source;
    dn_model_region  target;
    dn_model_region  buffer;
    dn_recv_wqe_t    rwqe;
    dn_send_wqe_t    wqe;
    int unsigned     qa;
    int unsigned     qb;
    bit [23:0]       psn;
    longint unsigned frames_before;
    int unsigned     waited;

    qa  = FIRST_A + number;
    qb  = FIRST_B + number;
    psn = 24'(1000 * number + 17);
    cfg_a = h.pair_config(PMTU_1024, number % 2, psn, 24'(300 * number + 5), CQ);
    cfg_b = h.pair_config(PMTU_1024, number % 2, 24'(300 * number + 5), psn, CQ);
    if (number == 1) begin
      cfg_b.flags = cfg_b.flags | (8'h1 << QPF_SRQ);
      cfg_b.srqn  = 8'(SRQN);
    end
    h.connect(qa, qb, cfg_a, cfg_b);

    // receive WQEs
    for (int unsigned w = 0; w < RECV_WQES; w++) begin
      buffer    = h.b.create_region(WQE_BYTES);
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(buffer, 0, WQE_BYTES);
      if (number == 1) begin
        h.b.post_srq(SRQN, rwqe);
      end else begin
        h.b.post_recv(qb, rwqe);
      end
    end
    if (number == 1) begin
      h.b.ring_srq(SRQN);
    end else begin
      h.b.ring_rq(qb);
    end

    // the message
    source = h.a.create_region(MESSAGE);
    target = h.b.create_region(MESSAGE + 64);
    h.fill_region(0, source);
    h.fill_region(1, target);
    wqe         = '{default: 0};
    wqe.op      = (number == 2) ? WOP_WRITE_IMM : WOP_SEND;
    wqe.flags   = 8'h01;
    wqe.num_sge = 8'd1;
    wqe.imm     = 32'h5a00_0000 | 32'(number);
    wqe.sge0    = h.sge_of(source, 0, MESSAGE);
    wqe.raddr   = target.base_va;
    wqe.rkey    = target.key();
    frames_before = a_rx_frames;
    h.a.post_send(qa, wqe);
    h.a.ring_sq(qa);

    // 72 cycles after the ACK has reached A
    wait_covered(h.b.model.qps[qb], psn, $sformatf("case %0d's message", number));
    waited = 0;
    while (a_rx_frames == frames_before) begin
      @(posedge h.clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        $fatal(1, "top_error_after_ack: case %0d: the ACK did not reach A", number);
      end
    end
    repeat (ACK_TO_ERROR) @(posedge h.clk);
    $display("top_error_after_ack: case %0d, B's QP %0d to ERROR at cycle %0d", number, qb,
             h.cycle);

    if (number != 3) begin
      h.b.modify_qp(qb, QPS_ERROR, 1'b0, 0, 1'b0, 0);
    end else begin
      // The model does not predict the NAK, so B's frames of the QP are set
      // aside and A's model is told of the failed WRITE once it has left A.
      h.board.set_aside(1, qb);
      h.b.model.set_state(qb, QPS_ERROR);
      wqe.op   = WOP_WRITE;
      wqe.rkey = {target.key()[31:8], target.key()[7:0] ^ 8'h5a};
      h.a.post_send(qa, wqe);
      h.a.ring_sq(qa);
      waited = 0;
      while (h.a.model.qps[qa].sq_built != h.a.model.qps[qa].sq_doorbell ||
             h.a.model.qps[qa].expected_requests.size() != 0) begin
        @(posedge h.clk);
        waited++;
        if (waited > WAIT_LIMIT) begin
          $fatal(1, "top_error_after_ack: case 3: A did not send the WRITE");
        end
      end
      h.a.model.fail_next_send(qa, REMOTE_ACCESS);
    end
    h.wait_quiet(200_000);
    h.board.aside_frames[1] = {};
  endtask

  initial begin
    bit [127:0]  entry;
    int unsigned b_events[int unsigned];
    int unsigned a_events[int unsigned];
    int unsigned qpn;

    h.test_name      = "top_error_after_ack";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(CQ, 8);
    h.b.create_cq(CQ, 8);
    h.b.create_srq(SRQN, 4);
    h.b.mem.set_latency(20, WRITE_CYCLES);

    for (int unsigned number = 0; number < CASES; number++) begin
      run_case(number);
    end

    // One QP error event for each QP of B, and for A's QP of case 3, in any
    // place among the QP's CQEs
    while (h.b.take_event(entry)) begin
      qpn = int'(entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR || qpn < FIRST_B || qpn >= FIRST_B + CASES) begin
        fail($sformatf("B wrote event type %0d syndrome %0d for QP or CQ %0d", entry[7:0],
                       entry[15:8], qpn));
      end else begin
        b_events[qpn] = b_events.exists(qpn) ? b_events[qpn] + 1 : 1;
      end
    end
    while (h.a.take_event(entry)) begin
      qpn = int'(entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR || qpn != FIRST_A + 3) begin
        fail($sformatf("A wrote event type %0d syndrome %0d for QP or CQ %0d", entry[7:0],
                       entry[15:8], qpn));
      end else begin
        a_events[qpn] = a_events.exists(qpn) ? a_events[qpn] + 1 : 1;
      end
    end
    for (int unsigned number = 0; number < CASES; number++) begin
      if (!b_events.exists(FIRST_B + number) || b_events[FIRST_B + number] != 1) begin
        fail($sformatf("B wrote %0d QP error events for QP %0d, expected one",
                       b_events.exists(FIRST_B + number) ? b_events[FIRST_B + number] : 0,
                       FIRST_B + number));
      end
    end
    if (!a_events.exists(FIRST_A + 3) || a_events[FIRST_A + 3] != 1) begin
      fail($sformatf("A wrote %0d QP error events for QP %0d, expected one",
                     a_events.exists(FIRST_A + 3) ? a_events[FIRST_A + 3] : 0, FIRST_A + 3));
    end
    h.failures += errors;
    h.finish();
  end

endmodule
