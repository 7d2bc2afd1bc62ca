// ----------------------------------------------------------------------------
// tb.sv
// READ refused at a later page by an invalid translation entry
// ----------------------------------------------------------------------------
// Each case sends one hand-made READ of 4,000 bytes into B's receive port at
// the expected PSN of a QP of its own in RTS with two receive WQEs posted.
// The READ starts 1,024 to 1,496 bytes before page 2 of a region whose
// translation entry of page 2 has its valid bit clear, so only its first
// response lies in a valid page. B may send that first response, and must
// then answer with one remote access NAK at the PSN of the first response
// it does not send, move the QP to ERROR with a QP error event of syndrome
// 8, and flush both receive WQEs (specification, sections 5.5, 8.5 and
// 9.1). QP_DESTROY then writes the QP's STATE back as ERROR. B's model
// moves the QPs to ERROR beforehand, so it expects the flushes and
// executes nothing.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;
  import dn_board_pkg::*;

  localparam int unsigned QP_A           = 170;
  localparam int unsigned QP_B           = 770;
  localparam int unsigned CASES          = 3;
  localparam int unsigned READ_BYTES     = 4000;
  localparam int unsigned MTU            = 1024;
  localparam int unsigned REGION_BYTES   = 16384;
  localparam int unsigned INVALID_PAGE   = 2;
  localparam bit [7:0]    NAK_ACCESS     = 8'h62;
  localparam bit [7:0]    REMOTE_ACCESS  = 8'd8;
  localparam bit [7:0]    EVENT_QP_ERROR = 8'd2;
  localparam int unsigned RECV_WQES      = 2;
  localparam int unsigned ANSWER_CYCLES  = 40_000;
  localparam bit [7:0]    STATUS_BUSY    = 8'd4;
  localparam int unsigned BUSY_TRIES     = 20;
  localparam int unsigned STATE_BYTE     = 64 + 35;

  dn_harness h ();

  dn_model_region regions[CASES];
  int unsigned    leads[CASES];
  int unsigned    responses[CASES];
  bit             naked[CASES];

  function automatic bit [63:0] read_va(int unsigned c);
    return regions[c].base_va + longint'(INVALID_PAGE) * PAGE_4K - leads[c];
  endfunction

  // One frame of B for case c: a READ response in order in the valid page,
  // or the NAK after the responses, once.
  function automatic void take_answer(int unsigned c, dn_bytes_t data, dn_roce_packet packet);
    dn_model_qp    qp;
    dn_roce_packet expected;
    bit [23:0]     psn;
    int unsigned   offset;
    qp  = h.b.model.qps[QP_B + c];
    psn = qp.cfg.epsn + 24'(responses[c]);
    if (naked[c]) begin
      h.fail($sformatf("B QP %0d sent %s PSN %06x after its NAK", QP_B + c,
                       opcode_name(packet.opcode), packet.psn));
      return;
    end
    if (packet.opcode == OP_ACKNOWLEDGE) begin
      naked[c] = 1'b1;
      $display("top_read_key_later_page: QP %0d answered %0d responses, then syndrome %02x PSN %06x MSN %0d",
               QP_B + c, responses[c], packet.aeth_syndrome, packet.psn, packet.aeth_msn);
      if (packet.aeth_syndrome != NAK_ACCESS || packet.psn != psn) begin
        h.fail($sformatf("B QP %0d answered syndrome %02x PSN %06x, expected a remote access NAK at PSN %06x, the first response not sent (specification, section 9.1)",
                         QP_B + c, packet.aeth_syndrome, packet.psn, psn));
      end
      expected = h.b.model.make_ack(qp, packet.psn, 24'd0);
      expected.aeth_syndrome = packet.aeth_syndrome;
      expected.msn_free      = 1'b1;
      void'(h.board.same_frame(1, expected, data));
      return;
    end

    // A response may carry only bytes before page 2.
    offset = responses[c] * MTU;
    if (offset + MTU > leads[c] || packet.psn != psn ||
        packet.opcode != (responses[c] == 0 ? OP_READ_RESPONSE_FIRST : OP_READ_RESPONSE_MIDDLE)) begin
      h.fail($sformatf("B QP %0d sent %s PSN %06x, which carries bytes %0d to %0d of a READ whose page %0d starts at byte %0d and has an invalid translation entry (specification, section 5.5)",
                       QP_B + c, opcode_name(packet.opcode), packet.psn, offset,
                       offset + MTU - 1, INVALID_PAGE, leads[c]));
      responses[c]++;
      return;
    end
    expected               = h.b.model.skeleton(qp);
    expected.opcode        = packet.opcode;
    expected.psn           = psn;
    expected.aeth_syndrome = AETH_ACK_NO_CREDIT;
    expected.msn_free      = 1'b1;
    expected.payload       = h.b.model.read_virtual(regions[c].key(), read_va(c) + offset, MTU,
                                                    ACC_REM_READ, 1'b1, regions[c].pd);
    void'(h.board.same_frame(1, expected, data));
    responses[c]++;
  endfunction

  // QP_DESTROY, tried again while B answers busy, then STATE from the line
  task automatic destroy_state(int unsigned qpn, output bit [2:0] state);
    bit [7:0]    status;
    int unsigned tries;
    dn_bytes_t   line;
    tries = 0;
    do begin
      h.b.command(h.b.CMD_QP_DESTROY, qpn, 0, 0, 0, 0, status);
      tries++;
      if (status == STATUS_BUSY) begin
        repeat (1000) @(posedge h.clk);
      end
    end while (status == STATUS_BUSY && tries < BUSY_TRIES);
    if (status != 0) begin
      h.fail($sformatf("QP_DESTROY of B's QP %0d ended with status %0d after %0d tries", qpn,
                       status, tries));
    end
    line  = h.b.mem.read_bytes(h.b.QPC_BASE + QPC_BYTES * qpn + STATE_BYTE, 1);
    state = line[0][2:0];
  endtask

  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    dn_model_region buffer;
    dn_recv_wqe_t   rwqe;
    dn_roce_packet  packet;
    dn_route_t      route;
    dn_bytes_t      data;
    string          why;
    int unsigned    case_of;
    int unsigned    waited;
    bit [127:0]     entry;
    bit [7:0]       syndrome[int unsigned];
    bit [2:0]       state;

    h.test_name      = "top_read_key_later_page";
    h.watchdog_limit = 1_000_000;
    h.seed_from_simulator();
    h.open_captures("top_read_key_later_page");

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    for (int unsigned c = 0; c < CASES; c++) begin
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(c * 5000 + 21), 24'(c * 400 + 8), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(c * 400 + 8), 24'(c * 5000 + 21), 1);
      h.connect(QP_A + c, QP_B + c, cfg_a, cfg_b);
    end

    // READ targets on B with page 2 invalid, the READ from one PMTU before
    // page 2, from 1,496 bytes before it, and from a drawn distance between
    leads = '{1024, 1496, 0};
    leads[2] = h.random.range(1025, 1495);
    for (int unsigned c = 0; c < CASES; c++) begin
      regions[c] = h.b.create_region(REGION_BYTES);
      h.fill_region(1, regions[c]);
      h.b.mem.write64(h.b.MTT_BASE + MTT_BYTES * (regions[c].mtt_base + INVALID_PAGE),
                      regions[c].pages[INVALID_PAGE]);
    end

    // every QP of B in ERROR in its model, with two receive WQEs posted; B's
    // answers are kept for the checks below and never reach A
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

    for (int unsigned c = 0; c < CASES; c++) begin
      packet             = h.a.model.skeleton(h.a.model.qps[QP_A + c]);
      packet.opcode      = OP_READ_REQUEST;
      packet.psn         = h.b.model.qps[QP_B + c].cfg.epsn;
      packet.ackreq      = 1'b1;
      packet.reth_va     = read_va(c);
      packet.reth_rkey   = regions[c].key();
      packet.reth_dmalen = READ_BYTES;
      h.link.a_to_b.source.send(packet.pack());
      $display("top_read_key_later_page: QP %0d READ of %0d bytes from %0d bytes before page %0d, PSN %06x",
               QP_B + c, READ_BYTES, leads[c], INVALID_PAGE, packet.psn);
    end

    // B's answers until every case has its NAK
    waited = 0;
    while (waited <= ANSWER_CYCLES) begin
      while (h.board.aside_frames[1].size() > 0) begin
        data   = h.board.aside_frames[1].pop_front();
        packet = new();
        if (!route_of(data, route, why) || !packet.unpack(data, why)) begin
          h.fail($sformatf("B sent a frame that cannot be read: %s", why));
          continue;
        end
        case_of = int'(h.b.model.by_dqpn[int'(route.dqpn)]) - QP_B;
        take_answer(case_of, data, packet);
      end
      if (naked[0] && naked[1] && naked[2]) begin
        break;
      end
      @(posedge h.clk);
      waited++;
    end
    for (int unsigned c = 0; c < CASES; c++) begin
      if (!naked[c]) begin
        h.fail($sformatf("B QP %0d sent no remote access NAK within %0d cycles (%0d responses)",
                         QP_B + c, ANSWER_CYCLES, responses[c]));
      end
    end

    // the flushes and one QP error event of syndrome 8 for each QP
    h.wait_quiet(100_000);
    while (h.board.aside_frames[1].size() > 0) begin
      data = h.board.aside_frames[1].pop_front();
      void'(route_of(data, route, why));
      h.fail($sformatf("B QP %0d sent a frame after its NAK",
                       h.b.model.by_dqpn[int'(route.dqpn)]));
    end
    while (h.b.take_event(entry)) begin
      $display("top_read_key_later_page: B event type %0d syndrome %0d QP %0d", entry[7:0],
               entry[15:8], entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR || syndrome.exists(int'(entry[55:32]))) begin
        h.fail($sformatf("B wrote event type %0d for QP %0d, expected one QP error event a QP",
                         entry[7:0], entry[55:32]));
      end else begin
        syndrome[int'(entry[55:32])] = entry[15:8];
      end
    end
    for (int unsigned c = 0; c < CASES; c++) begin
      if (!syndrome.exists(QP_B + c)) begin
        h.fail($sformatf("B has no QP error event for QP %0d after its READ was refused (specification, sections 8.5 and 9.1)",
                         QP_B + c));
      end else if (syndrome[QP_B + c] != REMOTE_ACCESS) begin
        h.fail($sformatf("B's QP error event for QP %0d has syndrome %0d, expected %0d",
                         QP_B + c, syndrome[QP_B + c], REMOTE_ACCESS));
      end
    end

    // the written-back line holds STATE ERROR
    for (int unsigned c = 0; c < CASES; c++) begin
      destroy_state(QP_B + c, state);
      $display("top_read_key_later_page: QP_DESTROY of QP %0d wrote STATE %0d", QP_B + c,
               state);
      if (state != QPS_ERROR) begin
        h.fail($sformatf("QP_DESTROY of B's QP %0d wrote STATE %0d, expected %0d (ERROR) after the remote access NAK",
                         QP_B + c, state, QPS_ERROR));
      end
    end

    h.finish();
  end

endmodule
