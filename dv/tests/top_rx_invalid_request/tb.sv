// ----------------------------------------------------------------------------
// tb.sv
// Invalid requests and READ key failures at the responder
// ----------------------------------------------------------------------------
// Each case sends one hand-made request frame into B's receive port at the
// expected PSN of a QP of its own in RTS with two receive WQEs posted: an
// opcode outside the table, a READ or WRITE longer than 2^31 bytes, a middle
// or last packet without a first, or a READ whose rkey check fails. B must
// answer with exactly one NAK at that PSN (invalid request, or remote access
// error for the key failures), move the QP to ERROR with a QP error event,
// and flush both receive WQEs (specification, sections 6.1, 8.5 and 9.1).
// No unknown opcode may count as a non-RoCE frame. B's model moves the QPs
// to ERROR beforehand, so it expects the flushes and executes nothing. The
// specification gives neither the NAK's MSN nor the event's syndrome, so
// both are printed and not compared.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;
  import dn_board_pkg::*;

  localparam int unsigned QP_A             = 150;
  localparam int unsigned QP_B             = 750;
  localparam int unsigned CASES            = 14;
  localparam bit [7:0]    NAK_INVALID      = 8'h61;
  localparam bit [7:0]    NAK_ACCESS       = 8'h62;
  localparam bit [7:0]    EVENT_QP_ERROR   = 8'd2;
  localparam bit [31:0]   TOO_LONG         = 32'h8000_0001;
  localparam int unsigned REGION_BYTES     = 16384;
  localparam int unsigned NAK_CYCLES       = 40_000;
  localparam int unsigned CNT_NONROCE_DROP = 4;
  localparam int unsigned RECV_WQES        = 2;

  typedef struct {
    string       name;
    bit [7:0]    opcode;
    int unsigned payload;
    int unsigned region;
    int unsigned offset;
    bit [31:0]   dmalen;
    bit [31:0]   key_flip;
    bit [7:0]    syndrome;
  } case_t;

  // regions on B: good, without remote read, another PD, invalid entry
  localparam int unsigned GOOD    = 0;
  localparam int unsigned NO_READ = 1;
  localparam int unsigned OTHER_PD = 2;
  localparam int unsigned INVALID = 3;

  dn_harness h ();

  case_t cases[CASES] = '{
    '{"opcode 0x15", 8'h15, 64, GOOD, 0, 0, 0, NAK_INVALID},
    '{"opcode 0x20", 8'h20, 64, GOOD, 0, 0, 0, NAK_INVALID},
    '{"opcode 0x64", 8'h64, 64, GOOD, 0, 0, 0, NAK_INVALID},
    '{"READ over 2^31", OP_READ_REQUEST, 0, GOOD, 0, TOO_LONG, 0, NAK_INVALID},
    '{"WRITE_ONLY over 2^31", OP_WRITE_ONLY, 100, GOOD, 0, TOO_LONG, 0, NAK_INVALID},
    '{"SEND_MIDDLE first", OP_SEND_MIDDLE, 1024, GOOD, 0, 0, 0, NAK_INVALID},
    '{"SEND_LAST first", OP_SEND_LAST, 100, GOOD, 0, 0, 0, NAK_INVALID},
    '{"WRITE_MIDDLE first", OP_WRITE_MIDDLE, 1024, GOOD, 0, 0, 0, NAK_INVALID},
    '{"WRITE_LAST first", OP_WRITE_LAST, 100, GOOD, 0, 0, 0, NAK_INVALID},
    '{"READ with a wrong tag", OP_READ_REQUEST, 0, GOOD, 0, 3000, 32'h1, NAK_ACCESS},
    '{"READ past the region", OP_READ_REQUEST, 0, GOOD, 12288, 8192, 0, NAK_ACCESS},
    '{"READ without remote read", OP_READ_REQUEST, 0, NO_READ, 0, 3000, 0, NAK_ACCESS},
    '{"READ in another PD", OP_READ_REQUEST, 0, OTHER_PD, 0, 3000, 0, NAK_ACCESS},
    '{"READ of an invalid entry", OP_READ_REQUEST, 0, INVALID, 0, 3000, 0, NAK_ACCESS}
  };

  // Events of B, checked for type and returned by QP.
  task automatic take_events(output bit [7:0] syndrome[int unsigned]);
    bit [127:0] entry;
    while (h.b.take_event(entry)) begin
      $display("top_rx_invalid_request: B event type %0d syndrome %0d QP %0d", entry[7:0],
               entry[15:8], entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR) begin
        h.board.mismatch($sformatf("B wrote event type %0d, expected QP error events only",
                                   entry[7:0]));
      end else if (syndrome.exists(int'(entry[55:32]))) begin
        h.board.mismatch($sformatf("B wrote two events for QP %0d", entry[55:32]));
      end else begin
        syndrome[int'(entry[55:32])] = entry[15:8];
      end
    end
  endtask

  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    dn_model_region regions[4];
    dn_model_region buffer;
    dn_recv_wqe_t   rwqe;
    dn_roce_packet  packet;
    dn_roce_packet  expected;
    dn_route_t      route;
    dn_bytes_t      data;
    dn_bytes_t      entry;
    string          why;
    bit [CASES-1:0] answered;
    int unsigned    case_of;
    int unsigned    waited;
    bit [7:0]       events[int unsigned];
    bit [31:0]      value;

    h.test_name      = "top_rx_invalid_request";
    h.watchdog_limit = 1_000_000;
    h.seed_from_simulator();
    h.open_captures("top_rx_invalid_request");

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    for (int unsigned c = 0; c < CASES; c++) begin
      cfg_a = h.pair_config(PMTU_1024, c % 2, 24'(c * 5000 + 9), 24'(c * 400 + 3), 1);
      cfg_b = h.pair_config(PMTU_1024, c % 2, 24'(c * 400 + 3), 24'(c * 5000 + 9), 1);
      h.connect(QP_A + c, QP_B + c, cfg_a, cfg_b);
    end

    // READ targets on B, the last one written back with its valid bit clear
    regions[GOOD]     = h.b.create_region(REGION_BYTES);
    regions[NO_READ]  = h.b.create_region(REGION_BYTES, 0, 1'b0, 1'b1, 8'h8d);
    regions[OTHER_PD] = h.b.create_region(REGION_BYTES, 0, 1'b0, 1'b1, 8'h8f, 16'd2);
    regions[INVALID]  = h.b.create_region(REGION_BYTES);
    entry = regions[INVALID].mpt_bytes();
    entry[17][7] = 1'b0;
    h.b.mem.write_bytes(h.b.MPT_BASE + MPT_BYTES * regions[INVALID].index, entry);

    // Every QP of B is in ERROR in its model, with two receive WQEs posted.
    // B's answers are kept for the checks below and never reach A.
    buffer = h.b.create_region(4096);
    for (int unsigned c = 0; c < CASES; c++) begin
      h.b.model.set_state(QP_B + c, QPS_ERROR);
      h.board.set_aside(1, QP_B + c);
      h.link.b_to_a.drop_all(QP_A + c);
      for (int unsigned w = 0; w < RECV_WQES; w++) begin
        rwqe      = '{default: 0};
        rwqe.sge0 = h.sge_of(buffer, 0, 4096);
        h.b.post_recv(QP_B + c, rwqe);
      end
      h.b.ring_rq(QP_B + c);
    end
    repeat (2000) @(posedge h.clk);

    // one frame for each case at B's expected PSN
    for (int unsigned c = 0; c < CASES; c++) begin
      packet             = h.a.model.skeleton(h.a.model.qps[QP_A + c]);
      packet.opcode      = cases[c].opcode;
      packet.psn         = h.b.model.qps[QP_B + c].cfg.epsn;
      packet.ackreq      = 1'b1;
      packet.reth_va     = regions[cases[c].region].base_va + cases[c].offset;
      packet.reth_rkey   = regions[cases[c].region].key() ^ cases[c].key_flip;
      packet.reth_dmalen = cases[c].dmalen;
      packet.payload     = h.a.random_bytes(cases[c].payload);
      h.link.a_to_b.source.send(packet.pack());
    end

    // exactly one NAK for each case, at the request's PSN
    answered = '0;
    waited   = 0;
    while (answered != {CASES{1'b1}} && waited <= NAK_CYCLES) begin
      while (h.board.aside_frames[1].size() > 0) begin
        data   = h.board.aside_frames[1].pop_front();
        packet = new();
        if (!route_of(data, route, why) || !packet.unpack(data, why)) begin
          h.board.mismatch($sformatf("B sent a frame that cannot be read: %s", why));
          continue;
        end
        case_of = int'(h.b.model.by_dqpn[int'(route.dqpn)]) - QP_B;
        if (answered[case_of]) begin
          h.board.mismatch($sformatf("%s: B sent a second answer %s", cases[case_of].name,
                                     packet.describe()));
          continue;
        end
        answered[case_of] = 1'b1;
        $display("top_rx_invalid_request: %s answered by %s syndrome %02x MSN %0d",
                 cases[case_of].name, opcode_name(packet.opcode), packet.aeth_syndrome,
                 packet.aeth_msn);
        expected = h.b.model.make_ack(h.b.model.qps[QP_B + case_of],
                                      h.b.model.qps[QP_B + case_of].cfg.epsn, 24'd0);
        expected.aeth_syndrome = cases[case_of].syndrome;
        expected.msn_free      = 1'b1;
        if (!h.board.same_frame(1, expected, data)) begin
          h.board.mismatch($sformatf("%s: B's answer is not the expected NAK",
                                     cases[case_of].name));
        end
      end
      @(posedge h.clk);
      waited++;
    end
    for (int unsigned c = 0; c < CASES; c++) begin
      if (!answered[c]) begin
        h.board.mismatch($sformatf("%s: B sent no answer within %0d cycles", cases[c].name,
                                   NAK_CYCLES));
      end
    end

    // nothing more from B, a QP error event for each QP, flushes by the model
    h.wait_quiet(200_000);
    while (h.board.aside_frames[1].size() > 0) begin
      data = h.board.aside_frames[1].pop_front();
      void'(route_of(data, route, why));
      h.board.mismatch($sformatf("B QP %0d sent a frame after its answer",
                                 h.b.model.by_dqpn[int'(route.dqpn)]));
    end
    take_events(events);
    for (int unsigned c = 0; c < CASES; c++) begin
      if (!events.exists(QP_B + c)) begin
        h.board.mismatch($sformatf("%s: B has no QP error event for QP %0d", cases[c].name,
                                   QP_B + c));
      end
    end
    if (events.num() != CASES) begin
      h.board.mismatch($sformatf("%0d events on B, expected %0d", events.num(), CASES));
    end
    h.b.read_counter(CNT_NONROCE_DROP, value);
    if (value != 0) begin
      h.board.mismatch($sformatf("B counts %0d frames as not RoCE", value));
    end

    h.finish();
  end

endmodule
