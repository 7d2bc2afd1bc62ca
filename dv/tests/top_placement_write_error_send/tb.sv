// ----------------------------------------------------------------------------
// tb.sv
// Failed placement writes of SENDs cut short
// ----------------------------------------------------------------------------
// Each of B's QPs takes a receive WQE with the first packet of a SEND of two
// to four packets, sent by hand into B's receive port. B's host fails the
// write of the first line of that packet and holds every write response
// until the first packets of all QPs have been placed, so the failures come
// back together and before the rest of any SEND. The rest of each SEND is
// sent once the QPs should be in ERROR. Every QP must answer with a NAK
// remote operational error, move to ERROR with one QP error event of
// syndrome 6, and complete the receive WQE that its SEND took with status 6
// exactly once (specification, sections 8.5 and 9.1). With +srq the QPs share
// an SRQ, whose WQEs are not flushed, and each QP completes the one SRQ WQE it
// took. Otherwise each QP has a second receive WQE, which is flushed with
// status 4 after the first.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;
  import dn_board_pkg::*;

  localparam int unsigned FIRST_A         = 170;
  localparam int unsigned FIRST_B         = 770;
  localparam int unsigned QPS             = 12;
  localparam int unsigned CQ              = 1;
  localparam int unsigned SRQN            = 3;
  localparam int unsigned SRQ_LOG         = 6;
  localparam int unsigned BUFFER_BYTES    = 8192;
  localparam int unsigned MTU_BYTES       = 1024;
  localparam int unsigned MAX_GAP         = 10;
  localparam int unsigned HOLD_CYCLES     = 700;
  localparam int unsigned SETTLE_CYCLES   = 20_000;
  localparam int unsigned REST_CYCLES     = 6_000;
  localparam int unsigned REPORTED        = 6;
  localparam bit [7:0]    NAK_OPERATIONAL = 8'h63;
  localparam bit [7:0]    EVENT_QP_ERROR  = 8'd2;
  localparam bit [7:0]    STATUS_FLUSHED  = 8'd4;
  localparam bit [7:0]    STATUS_HOST     = 8'd6;
  localparam int unsigned CNT_QP_DROP     = 5;

  dn_harness h ();

  string       name   = "top_placement_write_error_send";
  bit          srq;
  int unsigned errors = 0;

  // per QP of B, counted from FIRST_B
  int unsigned     packets_of[int unsigned];
  dn_bytes_t       frames_of[int unsigned][$];
  longint unsigned sent_at[int unsigned];
  int unsigned     operational[int unsigned];
  int unsigned     other_naks[int unsigned];

  dn_model_region buffers[$];

  // B's answers to the hand-made SENDs, by QP
  task automatic take_answers();
    dn_bytes_t     data;
    dn_route_t     route;
    dn_roce_packet packet;
    string         why;
    int unsigned   qb;
    while (h.board.aside_frames[1].size() > 0) begin
      data   = h.board.aside_frames[1].pop_front();
      packet = new();
      if (!route_of(data, route, why) || !packet.unpack(data, why)) begin
        errors++;
        $error("%s: B sent a frame that cannot be read: %s", name, why);
        continue;
      end
      qb = h.b.model.by_dqpn[int'(route.dqpn)] - FIRST_B;
      if (packet.opcode != OP_ACKNOWLEDGE || packet.aeth_syndrome[7:5] == 3'b000) begin
        continue;
      end
      if (packet.aeth_syndrome == NAK_OPERATIONAL) begin
        operational[qb]++;
      end else begin
        other_naks[qb]++;
      end
    end
    h.board.aside_frames[0] = {};
  endtask

  task automatic wait_answers(int unsigned cycles);
    repeat (cycles) begin
      @(posedge h.clk);
      take_answers();
    end
  endtask

  // The packets of one SEND of A's QP, AckReq on each
  function automatic void send_frames(int unsigned q, int unsigned packets);
    dn_roce_packet packet;
    bit [23:0]     psn;
    psn           = h.a.model.qps[FIRST_A + q].cfg.sq_psn;
    frames_of[q]  = {};
    for (int unsigned i = 0; i < packets; i++) begin
      packet         = h.a.model.skeleton(h.a.model.qps[FIRST_A + q]);
      packet.opcode  = (i == 0) ? OP_SEND_FIRST : (i == packets - 1) ? OP_SEND_LAST : OP_SEND_MIDDLE;
      packet.psn     = psn + 24'(i);
      packet.ackreq  = 1'b1;
      packet.payload = h.a.random_bytes((i == packets - 1) ? h.random.range(1, MTU_BYTES) :
                                                             MTU_BYTES);
      frames_of[q].push_back(packet.pack());
    end
  endfunction

  // Host address of the first line of a region on B
  function automatic longint unsigned first_line(dn_model_region region);
    return (region.pages[0] + region.base_va % region.page_bytes()) & ~longint'(127);
  endfunction

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_recv_wqe_t    rwqe;
    dn_model_region  buffer;
    dn_model_region  spare;
    dn_bytes_t       cqe;
    bit [127:0]      entry;
    bit [31:0]       drops_before;
    bit [31:0]       drops_after;
    bit [7:0]        event_syndromes[int unsigned][$];
    dn_bytes_t       cqes[int unsigned][$];
    int unsigned     taken_by[int unsigned];
    int unsigned     rest;
    int unsigned     qb;
    int unsigned     index;
    int unsigned     bad;
    string           problems;

    srq = $test$plusargs("srq");
    if (srq) begin
      name = "top_placement_write_error_send_srq";
    end
    h.test_name      = name;
    h.watchdog_limit = 1_500_000;
    h.seed_from_simulator();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(CQ, 10);
    h.b.create_cq(CQ, 10);
    spare = h.b.create_region(BUFFER_BYTES);

    // receive buffers: one per QP, or the SRQ's, each failing on its first line
    if (srq) begin
      h.b.create_srq(SRQN, SRQ_LOG);
      for (int unsigned n = 0; n < 2 * QPS; n++) begin
        buffer    = h.b.create_region(BUFFER_BYTES);
        rwqe      = '{default: 0};
        rwqe.sge0 = h.sge_of(buffer, 0, BUFFER_BYTES);
        h.b.post_srq(SRQN, rwqe);
        buffers.push_back(buffer);
      end
      h.b.ring_srq(SRQN);
    end

    // B's QPs answer into the void and are checked here, not by the models
    for (int unsigned q = 0; q < QPS; q++) begin
      cfg_a = h.pair_config(PMTU_1024, q % 2, 24'(q * 3000 + 11), 24'(q * 500 + 7), CQ);
      cfg_b = h.pair_config(PMTU_1024, q % 2, 24'(q * 500 + 7), 24'(q * 3000 + 11), CQ);
      if (srq) begin
        cfg_b.flags = cfg_b.flags | (8'h1 << QPF_SRQ);
        cfg_b.srqn  = 8'(SRQN);
      end
      h.connect(FIRST_A + q, FIRST_B + q, cfg_a, cfg_b);
      h.board.set_aside(0, FIRST_A + q);
      h.board.set_aside(1, FIRST_B + q);
      h.link.b_to_a.drop_all(FIRST_A + q);
      if (!srq) begin
        buffer    = h.b.create_region(BUFFER_BYTES);
        rwqe      = '{default: 0};
        rwqe.sge0 = h.sge_of(buffer, 0, BUFFER_BYTES);
        h.b.post_recv(FIRST_B + q, rwqe);
        rwqe.sge0 = h.sge_of(spare, 0, BUFFER_BYTES);
        h.b.post_recv(FIRST_B + q, rwqe);
        h.b.ring_rq(FIRST_B + q);
        buffers.push_back(buffer);
      end
      packets_of[q]  = h.random.range(2, 4);
      operational[q] = 0;
      other_naks[q]  = 0;
      send_frames(q, packets_of[q]);
    end
    foreach (buffers[i]) begin
      h.b.mem.add_error_range(first_line(buffers[i]), first_line(buffers[i]) + 127, 1'b0, 1'b1,
                              h.random.percent(50));
    end
    repeat (2000) @(posedge h.clk);
    h.b.read_counter(CNT_QP_DROP, drops_before);
    h.b.mem.set_latency(20, 300, 100);

    // the first packet of every SEND, with the write responses held
    h.b.mem.set_backpressure(100, 100, 100, 100, 0);
    for (int unsigned q = 0; q < QPS; q++) begin
      h.link.a_to_b.source.send(frames_of[q][0]);
      sent_at[q] = h.cycle;
      repeat (h.random.range(0, MAX_GAP)) begin
        @(posedge h.clk);
        take_answers();
      end
    end
    $display("%s: first packets of %0d SENDs handed to B's receive port in %0d cycles", name,
             QPS, h.cycle - sent_at[0]);
    wait_answers(HOLD_CYCLES);
    h.b.mem.set_backpressure(100, 100, 100, 100, 100);
    wait_answers(SETTLE_CYCLES);

    // the rest of every SEND, after its QP should be in ERROR
    rest = 0;
    for (int unsigned q = 0; q < QPS; q++) begin
      for (int unsigned i = 1; i < packets_of[q]; i++) begin
        h.link.a_to_b.source.send(frames_of[q][i]);
        rest++;
        wait_answers(4);
      end
    end
    wait_answers(REST_CYCLES);
    h.b.mem.clear_error_ranges();
    h.b.mem.set_latency(20, 10, 0);
    wait_answers(2000);
    h.b.read_counter(CNT_QP_DROP, drops_after);

    // events and CQEs of B
    while (h.b.take_event(entry)) begin
      qb = int'(entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR || qb < FIRST_B || qb >= FIRST_B + QPS) begin
        errors++;
        $error("%s: B wrote event type %0d for QP %0d, expected QP error events of its QPs %0d to %0d",
               name, entry[7:0], qb, FIRST_B, FIRST_B + QPS - 1);
        continue;
      end
      event_syndromes[qb - FIRST_B].push_back(entry[15:8]);
    end
    while (h.b.take_cqe(CQ, cqe)) begin
      qb = int'({cqe[2], cqe[1], cqe[0]});
      if (qb < FIRST_B || qb >= FIRST_B + QPS) begin
        errors++;
        $error("%s: B wrote a CQE for QP %0d, which received nothing", name, qb);
        continue;
      end
      cqes[qb - FIRST_B].push_back(cqe);
    end

    // every QP as sections 8.5 and 9.1 state
    bad = 0;
    for (int unsigned q = 0; q < QPS; q++) begin
      if (!event_syndromes.exists(q)) event_syndromes[q] = {};
      if (!cqes.exists(q)) cqes[q] = {};
      problems = "";
      for (int i = 0; i < cqes[q].size(); i++) begin
        $display("%s: QP %0d, SEND of %0d packets: CQE of %s WQE %0d, status %0d, flags %02x",
                 name, FIRST_B + q, packets_of[q], cqes[q][i][8][2] ? "SRQ" : "RQ",
                 {cqes[q][i][7], cqes[q][i][6]}, cqes[q][i][5], cqes[q][i][8]);
      end
      if (operational[q] != 1 || other_naks[q] != 0) begin
        problems = {problems, $sformatf(", %0d NAKs remote operational error and %0d other NAKs",
                                        operational[q], other_naks[q])};
      end
      if (event_syndromes[q].size() != 1) begin
        problems = {problems, $sformatf(", %0d QP error events", event_syndromes[q].size())};
      end else if (event_syndromes[q][0] != STATUS_HOST) begin
        problems = {problems, $sformatf(", QP error event syndrome %0d", event_syndromes[q][0])};
      end
      if (cqes[q].size() != (srq ? 1 : 2)) begin
        problems = {problems, $sformatf(", %0d CQEs for %s", cqes[q].size(),
                                        srq ? "the one SRQ WQE it took" : "its two receive WQEs")};
      end
      for (int i = 0; i < cqes[q].size(); i++) begin
        index = int'({cqes[q][i][7], cqes[q][i][6]});
        if (srq) begin
          if (!cqes[q][i][8][2] || cqes[q][i][24] != 8'(SRQN) || cqes[q][i][5] != STATUS_HOST) begin
            problems = {problems, $sformatf(", CQE flags %02x SRQN %0d WQE %0d status %0d, expected status 6 on an SRQ WQE",
                                            cqes[q][i][8], cqes[q][i][24], index, cqes[q][i][5])};
          end
          if (taken_by.exists(index)) begin
            problems = {problems, $sformatf(", SRQ WQE %0d completed by QP %0d too", index,
                                            FIRST_B + taken_by[index])};
          end
          taken_by[index] = q;
        end else if (cqes[q][i][8][2] || index != i ||
                     cqes[q][i][5] != (i == 0 ? STATUS_HOST : STATUS_FLUSHED)) begin
          problems = {problems, $sformatf(", CQE %0d flags %02x WQE %0d status %0d, expected WQE %0d with status %0d",
                                          i, cqes[q][i][8], index, cqes[q][i][5], i,
                                          i == 0 ? STATUS_HOST : STATUS_FLUSHED)};
        end
      end
      if (problems != "") begin
        bad++;
        if (bad <= REPORTED) begin
          errors++;
          $error("%s: QP %0d, SEND of %0d packets: %s (specification, sections 8.5 and 9.1)",
                 name, FIRST_B + q, packets_of[q], problems.substr(2, problems.len() - 1));
        end
      end
    end
    if (bad != 0) begin
      errors++;
      $error("%s: %0d of %0d QPs whose SEND's placement write failed were not handled as section 9.1 states",
             name, bad, QPS);
    end
    $display("%s: B counted %0d requests dropped for a QP not in RTR or RTS, %0d sent after the errors",
             name, drops_after - drops_before, rest);
    if (drops_after - drops_before != rest) begin
      errors++;
      $error("%s: B dropped %0d of the %0d packets sent after the errors for a QP not in RTR or RTS",
             name, drops_after - drops_before, rest);
    end
    h.b.mem.report();

    if (errors == 0) begin
      $display("PASS");
    end
    $finish;
  end

endmodule
