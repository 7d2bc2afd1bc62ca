// ----------------------------------------------------------------------------
// tb.sv
// Placement write errors of many QPs at once
// ----------------------------------------------------------------------------
// Each of B's QPs is in RTS with one receive WQE posted and gets one WRITE of
// 300 bytes, sent by hand into B's receive port. B's host answers the write
// of the first line of every WRITE with SLVERR or DECERR, 300 to 400 cycles
// after its data, and holds every write response until 700 cycles after the
// last WRITE of a wave, so the failures of a wave come back to back. The
// WRITEs of one wave reach B within about 120 cycles for eight QPs. With +burst two more waves of 16 QPs follow, while the QPs of the
// earlier waves stay in ERROR. Every QP must answer with a NAK remote
// operational error, move to ERROR with one QP error event of syndrome 6, and
// flush its receive WQE (specification, sections 8.5 and 9.1). A copy of the
// WRITE sent once the wave has settled must draw no ACK, and is counted as
// dropped for a QP not in RTR or RTS.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;
  import dn_board_pkg::*;

  localparam int unsigned FIRST_A         = 160;
  localparam int unsigned FIRST_B         = 760;
  localparam int unsigned CQ              = 1;
  localparam int unsigned WRITE_BYTES     = 300;
  localparam int unsigned MAX_GAP         = 14;
  localparam int unsigned HOLD_CYCLES     = 700;
  localparam int unsigned WAVE_CYCLES     = 20_000;
  localparam int unsigned RESEND_CYCLES   = 6_000;
  localparam int unsigned REPORTED        = 6;
  localparam bit [7:0]    NAK_OPERATIONAL = 8'h63;
  localparam bit [7:0]    EVENT_QP_ERROR  = 8'd2;
  localparam bit [7:0]    STATUS_FLUSHED  = 8'd4;
  localparam bit [7:0]    STATUS_HOST     = 8'd6;
  localparam int unsigned CNT_QP_DROP     = 5;

  typedef struct {
    longint unsigned cycle;
    bit [7:0]        opcode;
    bit [7:0]        syndrome;
    bit [23:0]       psn;
  } answer_t;

  dn_harness h ();

  string       name   = "top_placement_write_error_many";
  int unsigned waves[$];
  int unsigned errors = 0;

  // per QP of B, counted from FIRST_B
  int unsigned     wave_of[int unsigned];
  bit              decode_of[int unsigned];
  bit [23:0]       psn_of[int unsigned];
  dn_bytes_t       frame_of[int unsigned];
  longint unsigned sent_at[int unsigned];
  longint unsigned resent_at[int unsigned];
  answer_t         answers[int unsigned][$];

  // B's answers to the hand-made WRITEs, by QP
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
      qb = h.b.model.by_dqpn[int'(route.dqpn)];
      answers[qb - FIRST_B].push_back('{h.cycle, packet.opcode, packet.aeth_syndrome, packet.psn});
    end
  endtask

  task automatic wait_answers(int unsigned cycles);
    repeat (cycles) begin
      @(posedge h.clk);
      take_answers();
    end
  endtask

  // One WRITE_ONLY of WRITE_BYTES into the target region of QP q
  function automatic dn_bytes_t write_frame(int unsigned q, dn_model_region target);
    dn_roce_packet packet;
    packet             = h.a.model.skeleton(h.a.model.qps[FIRST_A + q]);
    packet.opcode      = OP_WRITE_ONLY;
    packet.psn         = psn_of[q];
    packet.ackreq      = 1'b1;
    packet.reth_va     = target.base_va;
    packet.reth_rkey   = target.key();
    packet.reth_dmalen = WRITE_BYTES;
    packet.payload     = h.a.random_bytes(WRITE_BYTES);
    return packet.pack();
  endfunction

  // Host address of the first line of a region on B
  function automatic longint unsigned first_line(dn_model_region region);
    return (region.pages[0] + region.base_va % region.page_bytes()) & ~longint'(127);
  endfunction

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_recv_wqe_t    rwqe;
    dn_model_region  spare;
    dn_model_region  target;
    dn_bytes_t       cqe;
    bit [127:0]      entry;
    bit [31:0]       drops_before;
    bit [31:0]       drops_after;
    bit [7:0]        event_syndromes[int unsigned][$];
    dn_bytes_t       cqes[int unsigned][$];
    int unsigned     total;
    int unsigned     first;
    int unsigned     qb;
    int unsigned     bad;
    int unsigned     naks;
    int unsigned     operational;
    int unsigned     late_acks;
    string           problems;
    string           timeline;

    h.test_name      = name;
    h.watchdog_limit = 1_500_000;
    h.seed_from_simulator();

    waves = {8};
    if ($test$plusargs("burst")) begin
      waves = {8, 16, 16};
    end
    total = 0;
    foreach (waves[w]) total += waves[w];

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(CQ, 10);
    h.b.create_cq(CQ, 10);
    spare = h.b.create_region(4096);

    // B's QPs answer into the void and are checked here, not by the models
    for (int unsigned q = 0; q < total; q++) begin
      cfg_a = h.pair_config(PMTU_1024, q % 2, 24'(q * 3000 + 11), 24'(q * 500 + 7), CQ);
      cfg_b = h.pair_config(PMTU_1024, q % 2, 24'(q * 500 + 7), 24'(q * 3000 + 11), CQ);
      h.connect(FIRST_A + q, FIRST_B + q, cfg_a, cfg_b);
      h.board.set_aside(1, FIRST_B + q);
      h.link.b_to_a.drop_all(FIRST_A + q);
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(spare, 0, 4096);
      h.b.post_recv(FIRST_B + q, rwqe);
      h.b.ring_rq(FIRST_B + q);
      psn_of[q] = cfg_a.sq_psn;
    end
    repeat (2000) @(posedge h.clk);
    h.b.read_counter(CNT_QP_DROP, drops_before);
    h.b.mem.set_latency(20, 300, 100);

    first = 0;
    foreach (waves[w]) begin
      // the first line of every WRITE of the wave fails
      for (int unsigned q = first; q < first + waves[w]; q++) begin
        target       = h.b.create_region(4096);
        wave_of[q]   = w;
        decode_of[q] = h.random.percent(50);
        frame_of[q]  = write_frame(q, target);
        h.b.mem.add_error_range(first_line(target), first_line(target) + 127, 1'b0, 1'b1,
                                decode_of[q]);
      end
      // write responses held until every WRITE of the wave has been placed
      h.b.mem.set_backpressure(100, 100, 100, 100, 0);
      for (int unsigned q = first; q < first + waves[w]; q++) begin
        h.link.a_to_b.source.send(frame_of[q]);
        sent_at[q] = h.cycle;
        repeat (h.random.range(0, MAX_GAP)) begin
          @(posedge h.clk);
          take_answers();
        end
      end
      $display("%s: wave %0d, %0d WRITEs handed to B's receive port in %0d cycles", name, w,
               waves[w], h.cycle - sent_at[first]);
      wait_answers(HOLD_CYCLES);
      h.b.mem.set_backpressure(100, 100, 100, 100, 100);
      wait_answers(WAVE_CYCLES);

      // each WRITE once more, after its QP should be in ERROR
      for (int unsigned q = first; q < first + waves[w]; q++) begin
        h.link.a_to_b.source.send(frame_of[q]);
        resent_at[q] = h.cycle;
        wait_answers(4);
      end
      wait_answers(RESEND_CYCLES);
      first += waves[w];
    end
    h.b.mem.clear_error_ranges();
    h.b.mem.set_latency(20, 10, 0);
    wait_answers(2000);
    h.b.read_counter(CNT_QP_DROP, drops_after);

    // events and CQEs of B
    while (h.b.take_event(entry)) begin
      qb = int'(entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR || qb < FIRST_B || qb >= FIRST_B + total) begin
        errors++;
        $error("%s: B wrote event type %0d for QP %0d, expected QP error events of its QPs %0d to %0d",
               name, entry[7:0], qb, FIRST_B, FIRST_B + total - 1);
        continue;
      end
      event_syndromes[qb - FIRST_B].push_back(entry[15:8]);
    end
    while (h.b.take_cqe(CQ, cqe)) begin
      qb = int'({cqe[2], cqe[1], cqe[0]});
      if (qb < FIRST_B || qb >= FIRST_B + total) begin
        errors++;
        $error("%s: B wrote a CQE for QP %0d, which received nothing", name, qb);
        continue;
      end
      cqes[qb - FIRST_B].push_back(cqe);
    end

    // every failed QP as sections 8.5 and 9.1 state
    bad = 0;
    for (int unsigned q = 0; q < total; q++) begin
      if (!answers.exists(q)) answers[q] = {};
      if (!event_syndromes.exists(q)) event_syndromes[q] = {};
      if (!cqes.exists(q)) cqes[q] = {};
      problems    = "";
      timeline    = "";
      naks        = 0;
      operational = 0;
      late_acks   = 0;
      for (int i = 0; i < answers[q].size(); i++) begin
        timeline = {timeline, $sformatf(" %s %02x PSN %06x at +%0d",
                                        answers[q][i].syndrome[7:5] == 3'b000 ? "ACK" : "NAK",
                                        answers[q][i].syndrome, answers[q][i].psn,
                                        answers[q][i].cycle - sent_at[q])};
        if (answers[q][i].opcode != OP_ACKNOWLEDGE) begin
          problems = {problems, $sformatf(", answered with opcode %02x", answers[q][i].opcode)};
        end else if (answers[q][i].syndrome[7:5] != 3'b000) begin
          naks++;
          if (answers[q][i].syndrome == NAK_OPERATIONAL) begin
            operational++;
          end
        end else if (answers[q][i].cycle >= resent_at[q]) begin
          late_acks++;
        end
      end
      $display("%s: QP %0d (wave %0d, %s), WRITE PSN %06x at cycle %0d, resent at +%0d:%s", name,
               FIRST_B + q, wave_of[q], decode_of[q] ? "DECERR" : "SLVERR", psn_of[q],
               sent_at[q], resent_at[q] - sent_at[q], timeline == "" ? " no answer" : timeline);
      if (operational == 0) begin
        problems = {problems, ", no NAK remote operational error"};
      end
      if (naks != operational || operational > 1) begin
        problems = {problems, $sformatf(", %0d NAKs of which %0d remote operational errors", naks,
                                        operational)};
      end
      if (late_acks != 0) begin
        problems = {problems, ", the resent WRITE was acknowledged"};
      end
      if (event_syndromes[q].size() == 0) begin
        problems = {problems, ", no QP error event"};
      end else if (event_syndromes[q].size() > 1) begin
        problems = {problems, $sformatf(", %0d QP error events", event_syndromes[q].size())};
      end else if (event_syndromes[q][0] != STATUS_HOST) begin
        problems = {problems, $sformatf(", QP error event syndrome %0d", event_syndromes[q][0])};
      end
      if (cqes[q].size() == 0) begin
        problems = {problems, ", receive WQE 0 not flushed"};
      end else if (cqes[q].size() > 1) begin
        problems = {problems, $sformatf(", %0d CQEs for one receive WQE", cqes[q].size())};
      end else if (cqes[q][0][8][0] || {cqes[q][0][7], cqes[q][0][6]} != 16'd0 ||
                   cqes[q][0][5] != STATUS_FLUSHED) begin
        problems = {problems, $sformatf(", CQE flags %02x WQE %0d status %0d, expected a flush of receive WQE 0",
                                        cqes[q][0][8], {cqes[q][0][7], cqes[q][0][6]},
                                        cqes[q][0][5])};
      end
      if (problems != "") begin
        bad++;
        if (bad <= REPORTED) begin
          errors++;
          $error("%s: QP %0d, WRITE %0d of wave %0d: %s (specification, sections 8.5 and 9.1)",
                 name, FIRST_B + q, q, wave_of[q], problems.substr(2, problems.len() - 1));
        end
      end
    end
    if (bad != 0) begin
      errors++;
      $error("%s: %0d of %0d QPs whose placement write failed were not handled as section 9.1 states",
             name, bad, total);
    end
    $display("%s: B counted %0d requests dropped for a QP not in RTR or RTS, %0d resent", name,
             drops_after - drops_before, total);
    if (drops_after - drops_before != total) begin
      errors++;
      $error("%s: B dropped %0d of %0d resent WRITEs for a QP not in RTR or RTS", name,
             drops_after - drops_before, total);
    end
    h.b.mem.report();

    if (errors == 0) begin
      $display("PASS");
    end
    $finish;
  end

endmodule
