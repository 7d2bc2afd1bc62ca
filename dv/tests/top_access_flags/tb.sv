// ----------------------------------------------------------------------------
// tb.sv
// Remote write, read and atomic enables of the responder QP
// ----------------------------------------------------------------------------
// Three QPs on B each clear one remote enable in FLAGS while their regions
// grant every right. A sends each the request that enable guards. B must
// answer with a remote access NAK at the request's PSN and move its QP to
// ERROR, flushing its posted receive WQE, and A must complete the WQE with
// status 8 and flush what follows. A fourth pair with every enable set runs
// the same three requests through the model. The specification gives
// neither the NAK's MSN nor B's event syndrome, so both are printed and not
// compared.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;
  import dn_board_pkg::*;

  localparam int unsigned QP_A            = 130;
  localparam int unsigned QP_B            = 730;
  localparam int unsigned CASES           = 3;
  localparam int unsigned CONTROL         = CASES;
  localparam bit [7:0]    NAK_REMOTE_ACCESS = 8'h62;
  localparam bit [7:0]    REMOTE_ACCESS   = 8'd8;
  localparam bit [7:0]    EVENT_QP_ERROR  = 8'd2;
  localparam int unsigned NAK_CYCLES      = 40_000;
  localparam int unsigned SETTLE_CYCLES   = 4000;

  // WRITE to a QP without remote write, READ without remote read, FETCH_ADD
  // without remote atomic
  localparam bit [7:0]    OPS[CASES]      = '{WOP_WRITE, WOP_READ, WOP_FETCH_ADD};
  localparam int unsigned FLAG[CASES]     = '{QPF_REM_WRITE, QPF_REM_READ, QPF_REM_ATOMIC};

  dn_harness h ();

  function automatic string what(int unsigned c);
    return (c == 0) ? "WRITE" : (c == 1) ? "READ" : "FETCH_ADD";
  endfunction

  // Events of one side, checked for type and QP and returned by QP.
  task automatic take_events(int side, output bit [7:0] syndrome[int unsigned]);
    bit [127:0] entry;
    while (side ? h.b.take_event(entry) : h.a.take_event(entry)) begin
      $display("top_access_flags: %s event type %0d syndrome %0d QP %0d", side ? "B" : "A",
               entry[7:0], entry[15:8], entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR) begin
        h.board.mismatch($sformatf("%s wrote event type %0d, expected QP error events only",
                                   side ? "B" : "A", entry[7:0]));
      end else if (syndrome.exists(int'(entry[55:32]))) begin
        h.board.mismatch($sformatf("%s wrote two events for QP %0d", side ? "B" : "A",
                                   entry[55:32]));
      end else begin
        syndrome[int'(entry[55:32])] = entry[15:8];
      end
    end
  endtask

  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    dn_model_region buffer;
    dn_recv_wqe_t   rwqe;
    dn_roce_packet  packet;
    dn_roce_packet  expected;
    dn_route_t      route;
    string          why;
    bit [CASES-1:0] answered;
    int unsigned    case_of;
    int unsigned    waited;
    bit [7:0]       a_events[int unsigned];
    bit [7:0]       b_events[int unsigned];

    h.test_name      = "top_access_flags";
    h.watchdog_limit = 1_000_000;
    h.seed_from_simulator();
    h.open_captures("top_access_flags");
    h.a.mem.set_latency(100, 100, 20);
    h.b.mem.set_latency(100, 100, 20);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    for (int unsigned c = 0; c <= CASES; c++) begin
      cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'(c * 7000 + 5), 24'(c * 300), 1);
      cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'(c * 300), 24'(c * 7000 + 5), 1);
      if (c < CASES) begin
        cfg_b.flags[FLAG[c]] = 1'b0;
      end
      h.connect(QP_A + c, QP_B + c, cfg_a, cfg_b);
    end

    // B's model takes the refused QPs to ERROR at once, so it executes none
    // of their requests and expects their receive WQE flushed. Their NAKs
    // are kept for the checks below.
    buffer = h.b.create_region(4096);
    for (int unsigned c = 0; c < CASES; c++) begin
      h.b.model.set_state(QP_B + c, QPS_ERROR);
      h.board.set_aside(1, QP_B + c);
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(buffer, 0, 4096);
      h.b.post_recv(QP_B + c, rwqe);
      h.b.ring_rq(QP_B + c);
    end

    // one guarded request on each refused QP, all three on the control pair
    for (int unsigned c = 0; c < CASES; c++) begin
      h.post_transfer(0, QP_A + c, QP_B + c, OPS[c], 3000, 1);
      h.post_transfer(0, QP_A + CONTROL, QP_B + CONTROL, OPS[c], 3000, 1);
    end
    for (int unsigned c = 0; c <= CASES; c++) begin
      h.a.ring_sq(QP_A + c);
    end

    // Each NAK must be B's remote access NAK at the request's PSN, then the
    // requester's WQE is expected back with status 8.
    answered = '0;
    waited   = 0;
    while (answered != {CASES{1'b1}}) begin
      while (h.board.aside_frames[1].size() > 0) begin
        dn_bytes_t data;
        data   = h.board.aside_frames[1].pop_front();
        packet = new();
        if (!route_of(data, route, why) || !packet.unpack(data, why)) begin
          h.board.mismatch($sformatf("B sent a frame that cannot be read: %s", why));
          continue;
        end
        case_of = int'(h.b.model.by_dqpn[int'(route.dqpn)]) - QP_B;
        if (answered[case_of]) begin
          h.board.mismatch($sformatf("B QP %0d sent a second answer: %s", QP_B + case_of,
                                     packet.describe()));
          continue;
        end
        answered[case_of] = 1'b1;
        $display("top_access_flags: %s to a QP without its enable answered by %s syndrome %02x MSN %0d",
                 what(case_of), opcode_name(packet.opcode), packet.aeth_syndrome,
                 packet.aeth_msn);
        expected = h.b.model.make_ack(h.b.model.qps[QP_B + case_of],
                                      h.b.model.qps[QP_B + case_of].cfg.epsn, 24'd0);
        expected.aeth_syndrome = NAK_REMOTE_ACCESS;
        expected.msn_free      = 1'b1;
        void'(h.board.same_frame(1, expected, data));
        h.a.model.fail_next_send(QP_A + case_of, REMOTE_ACCESS);
      end
      @(posedge h.clk);
      waited++;
      if (waited > NAK_CYCLES) begin
        for (int unsigned c = 0; c < CASES; c++) begin
          if (!answered[c]) begin
            h.board.mismatch($sformatf("B did not answer the %s to QP %0d within %0d cycles",
                                       what(c), QP_B + c, NAK_CYCLES));
            h.a.model.fail_next_send(QP_A + c, REMOTE_ACCESS);
          end
        end
        break;
      end
    end

    // once the NAKs have landed, a WRITE posted on each refused QP is flushed
    h.link.wait_idle();
    repeat (SETTLE_CYCLES) @(posedge h.clk);
    for (int unsigned c = 0; c < CASES; c++) begin
      h.post_transfer(0, QP_A + c, QP_B + c, WOP_WRITE, 100, 1);
      h.a.ring_sq(QP_A + c);
    end
    h.wait_quiet(200_000);

    // one QP error event on each side for each refused pair
    take_events(0, a_events);
    take_events(1, b_events);
    for (int unsigned c = 0; c < CASES; c++) begin
      if (!a_events.exists(QP_A + c) || a_events[QP_A + c] != REMOTE_ACCESS) begin
        h.board.mismatch($sformatf("A has no QP error event with syndrome %0d for QP %0d",
                                   REMOTE_ACCESS, QP_A + c));
      end
      if (!b_events.exists(QP_B + c)) begin
        h.board.mismatch($sformatf("B has no QP error event for QP %0d", QP_B + c));
      end
    end
    if (a_events.num() != CASES || b_events.num() != CASES) begin
      h.board.mismatch($sformatf("%0d events on A and %0d on B, expected %0d each",
                                 a_events.num(), b_events.num(), CASES));
    end

    h.check_counters();
    h.finish();
  end

endmodule
