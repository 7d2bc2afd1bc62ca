// ----------------------------------------------------------------------------
// dn_error_burst_responder.sv
// Requester error burst with responder errors and commands among it
// ----------------------------------------------------------------------------
module dn_error_burst_responder
  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;
  import dn_board_pkg::*;
#(
  parameter string NAME     = "top_error_burst_responder",
  parameter bit    COMMANDS = 1'b0
) ();

  // ==========================================================================
  // Load
  // ==========================================================================
  localparam int unsigned     FAILED_QPS        = 40;
  localparam int unsigned     FIRST_FAILED      = 9700;
  localparam int unsigned     CUT_QPS           = 3;
  localparam int unsigned     FIRST_CUT         = 9780;
  localparam int unsigned     HEALTHY           = 9790;
  localparam int unsigned     PEER_OFFSET       = 8000;
  localparam int unsigned     CQ                = 1;
  localparam int unsigned     CQ_LOG            = 10;

  localparam longint unsigned REGION_BYTES      = 65536;
  localparam int unsigned     FILLED_BYTES      = COMMANDS ? 8192 : 2048;
  localparam int unsigned     WRITE_MIN         = 64;
  localparam int unsigned     WRITE_MAX         = 963;
  localparam int unsigned     SEND_BYTES        = 50;
  localparam int unsigned     SEND_OFFSET       = 1024;
  localparam int unsigned     RECV_MAX          = 4;
  localparam int unsigned     RECV_BYTES        = 256;
  localparam int unsigned     RECV_OFFSET       = 4096;
  localparam int unsigned     CUT_RECVS         = 2;
  localparam int unsigned     CUT_RECV_BYTES    = 64;
  localparam int unsigned     OVERSIZED_BYTES   = 200;
  localparam int unsigned     HEALTHY_RECVS     = 4;
  localparam int unsigned     HEALTHY_RECV_BYTES = 4096;
  localparam int unsigned     HEALTHY_MAX       = 3000;

  // The oversized SENDs follow the 23rd, 29th and 35th NAK.
  localparam int unsigned     NAK_AFTER[CUT_QPS] = '{23, 29, 35};

  // Peer turnaround from a WRITE leaving A to its NAK, drawn per run, and
  // the spread of each NAK and oversized SEND around it, in cycles
  localparam int unsigned     TURN_MIN          = 24;
  localparam int unsigned     TURN_MAX          = 160;
  localparam int unsigned     NAK_JITTER        = 24;
  localparam int unsigned     CUT_DELAY_MAX     = 64;
  localparam int unsigned     HEALTHY_GAP       = 200;

  localparam int unsigned     BURST_CYCLES      = 20_000;
  localparam int unsigned     QUIET_CYCLES      = 20_000;

  // With COMMANDS, each failed QP has multi-packet WRITEs behind its SENDs,
  // and software issues QP commands back to back during the burst: moves to
  // ERROR of QPs with work outstanding, creates of fresh QPs and moves to
  // RTR and RTS of QPs left in INIT. A's host then accepts write addresses
  // and data in a quarter of the cycles, so that the flush CQEs and events
  // back up and the errors hold the completion engine's error entries for
  // long.
  localparam int unsigned     BULK_WRITES       = COMMANDS ? 2 : 0;
  localparam int unsigned     BULK_MIN          = 1025;
  localparam int unsigned     BULK_MAX          = 4000;
  localparam int unsigned     BULK_OFFSET       = 4096;
  localparam int unsigned     STOPPED_QPS       = 10;
  localparam int unsigned     FIRST_STOPPED     = 9800;
  localparam int unsigned     FRESH_QPS         = 6;
  localparam int unsigned     FIRST_FRESH       = 9810;
  localparam int unsigned     MOVERS            = 6;
  localparam int unsigned     FIRST_MOVER       = 9820;
  localparam int unsigned     STOPPED_SENDS     = 6;
  localparam int unsigned     STOPPED_RECVS     = 4;
  localparam int unsigned     STOPPED_CYCLES    = 20_000;
  localparam int unsigned     STOP_PERCENT      = 60;
  localparam int unsigned     WRITE_LATENCY     = 200;
  localparam int unsigned     WRITE_READY       = 25;
  localparam int unsigned     COMMAND_AFTER_MIN = 1;
  localparam int unsigned     COMMAND_AFTER_MAX = 20;
  localparam int unsigned     COMMAND_DELAY_MAX = 300;
  localparam int unsigned     LATE_MAX          = 3000;

  localparam bit [7:0]        NAK_INVALID       = 8'h61;
  localparam bit [7:0]        NAK_REMOTE_ACCESS = 8'h62;
  localparam bit [7:0]        LOCAL_LENGTH      = 8'd1;
  localparam bit [7:0]        REMOTE_ACCESS     = 8'd8;
  localparam bit [7:0]        EVENT_QP_ERROR    = 8'd2;
  localparam bit [7:0]        FLUSHED           = 8'd4;

  dn_harness h ();

  dn_model_region  regions[int unsigned];
  longint unsigned first_write     = 0;
  int unsigned     naks_sent       = 0;
  bit              burst_over      = 1'b0;
  dn_qp_config     fresh_configs[FRESH_QPS];

  // CQE writes on A's host port
  bit              cq_ready        = 1'b0;
  longint unsigned cq_base         = 0;
  longint unsigned cqe_writes      = 0;
  longint unsigned last_cqe_write  = 0;

  always @(posedge h.clk) begin
    if (cq_ready && h.a.axi_awvalid === 1'b1 && h.a.axi_awready === 1'b1 &&
        h.a.axi_awaddr >= cq_base && h.a.axi_awaddr < cq_base + (64'(CQE_BYTES) << CQ_LOG)) begin
      cqe_writes++;
      last_cqe_write = h.cycle;
    end
  end

  function automatic int unsigned peer_of(int unsigned qpn);
    return qpn - PEER_OFFSET;
  endfunction

  // ==========================================================================
  // Setup
  // ==========================================================================
  // A QP of A whose peer is played by the test. B's model holds the peer in
  // ERROR, so it executes nothing A sends, and the link drops those frames
  // before B's port.
  // Without a timer (timeout 0), the QP keeps its unanswered work and never
  // sends it again.
  task automatic create_played(int unsigned qpn, bit [23:0] sq_psn, bit [23:0] epsn,
                               bit timer = 1'b1);
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    cfg_a      = h.pair_config(PMTU_1024, 1'b0, sq_psn, epsn, CQ);
    cfg_b      = h.pair_config(PMTU_1024, 1'b0, epsn, sq_psn, CQ);
    if (!timer) begin
      cfg_a.timeout = 5'd0;
    end
    cfg_a.dqpn = peer_of(qpn);
    cfg_b.dqpn = qpn;
    cfg_a.dmac = h.b.model.cfg.mac;
    cfg_b.dmac = h.a.model.cfg.mac;
    cfg_a.dip  = {h.b.model.cfg.ipv4, 96'h0};
    cfg_b.dip  = {h.a.model.cfg.ipv4, 96'h0};
    void'(h.b.model.add_qp(peer_of(qpn), cfg_b));
    h.b.model.set_state(peer_of(qpn), QPS_ERROR);
    h.link.a_to_b.drop_all(peer_of(qpn));
    h.a.create_qp(qpn, cfg_a);
    regions[qpn] = h.a.create_region(REGION_BYTES);
    h.a.write_virtual(regions[qpn].key(), regions[qpn].base_va,
                      h.a.random_bytes(FILLED_BYTES));
  endtask

  task automatic post_receives(int unsigned qpn, int unsigned count, int unsigned bytes);
    dn_recv_wqe_t rwqe;
    for (int unsigned w = 0; w < count; w++) begin
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(regions[qpn], RECV_OFFSET + bytes * w, bytes);
      h.a.post_recv(qpn, rwqe);
    end
    h.a.ring_rq(qpn);
  endtask

  // A WRITE to a key the peer does not know, then two SENDs and the bulk
  // WRITEs, rung together
  task automatic post_failing(int unsigned qpn);
    dn_send_wqe_t wqe;
    wqe         = '{default: 0};
    wqe.op      = WOP_WRITE;
    wqe.flags   = 8'h01;
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(regions[qpn], 0, h.random.range(WRITE_MIN, WRITE_MAX));
    wqe.raddr   = 64'h5000_0000_0000 + 64'(qpn) * REGION_BYTES;
    wqe.rkey    = 32'h00ba_d000 | 32'(qpn);
    h.a.post_send(qpn, wqe);
    for (int unsigned s = 0; s < 2; s++) begin
      wqe         = '{default: 0};
      wqe.op      = WOP_SEND;
      wqe.flags   = 8'h01;
      wqe.num_sge = 1;
      wqe.sge0    = h.sge_of(regions[qpn], SEND_OFFSET + 64 * s, SEND_BYTES);
      h.a.post_send(qpn, wqe);
    end
    for (int unsigned w = 0; w < BULK_WRITES; w++) begin
      h.a.post_send(qpn, bulk_write(qpn, h.random.percent(50)));
    end
    h.a.ring_sq(qpn);
  endtask

  function automatic dn_send_wqe_t bulk_write(int unsigned qpn, bit signaled);
    dn_send_wqe_t wqe;
    wqe         = '{default: 0};
    wqe.op      = WOP_WRITE;
    wqe.flags   = {7'h0, signaled};
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(regions[qpn], BULK_OFFSET - h.random.below(BULK_OFFSET / 2),
                           h.random.range(BULK_MIN, BULK_MAX));
    wqe.raddr   = 64'h5800_0000_0000 + 64'(qpn) * REGION_BYTES;
    wqe.rkey    = 32'h00ee_0000 | 32'(qpn);
    return wqe;
  endfunction

  // ==========================================================================
  // Played peer
  // ==========================================================================
  function automatic void send_nak(int unsigned qpn);
    dn_roce_packet nak;
    nak = h.b.model.make_ack(h.b.model.qps[peer_of(qpn)], h.a.model.qps[qpn].cfg.sq_psn, 24'd0);
    nak.aeth_syndrome = NAK_REMOTE_ACCESS;
    h.link.b_to_a.source.send(nak.pack());
    h.hand_frames[0]++;
    h.a.model.fail_next_send(qpn, REMOTE_ACCESS);
  endfunction

  function automatic void send_oversized(int unsigned qpn);
    dn_roce_packet send;
    send         = h.b.model.skeleton(h.b.model.qps[peer_of(qpn)]);
    send.opcode  = OP_SEND_ONLY;
    send.psn     = h.a.model.qps[qpn].cfg.epsn;
    send.ackreq  = 1'b1;
    send.payload = h.b.random_bytes(OVERSIZED_BYTES);
    h.link.b_to_a.source.send(send.pack());
    h.hand_frames[0]++;
    h.a.model.fail_next_recv(qpn, LOCAL_LENGTH);
  endfunction

  // Each WRITE is answered with a remote access NAK once it has left A, and
  // each cut QP is sent its oversized SEND a few cycles after the Nth NAK.
  task automatic play_peer();
    int unsigned     turnaround;
    int unsigned     naks;
    int unsigned     cuts;
    int unsigned     writes;
    bit              released;
    bit              seen[FAILED_QPS];
    bit              answered[FAILED_QPS];
    longint unsigned due[FAILED_QPS];
    bit              armed[CUT_QPS];
    bit              cut_sent[CUT_QPS];
    longint unsigned cut_due[CUT_QPS];
    longint unsigned start;

    turnaround = h.random.range(TURN_MIN, TURN_MAX);
    $display("%s: peer turnaround %0d cycles", NAME, turnaround);
    naks     = 0;
    cuts     = 0;
    writes   = 0;
    released = !COMMANDS;
    start    = h.cycle;
    foreach (seen[q]) begin
      seen[q]     = 1'b0;
      answered[q] = 1'b0;
    end
    foreach (armed[c]) begin
      armed[c]    = 1'b0;
      cut_sent[c] = 1'b0;
    end

    while (naks < FAILED_QPS || cuts < CUT_QPS) begin
      @(posedge h.clk);
      for (int unsigned q = 0; q < FAILED_QPS; q++) begin
        if (!seen[q] && h.a.model.qps[FIRST_FAILED + q].sq_built != 0) begin
          seen[q] = 1'b1;
          due[q]  = h.cycle + turnaround + h.random.below(NAK_JITTER + 1);
          writes++;
          if (first_write == 0) begin
            first_write = h.cycle;
          end
        end
      end
      // With COMMANDS every NAK waits for the last WRITE, so that the errors
      // of all the QPs reach A together.
      if (!released && writes == FAILED_QPS) begin
        released = 1'b1;
        foreach (due[q]) begin
          due[q] = h.cycle + turnaround + h.random.below(NAK_JITTER + 1);
        end
        $display("%s: NAKs released at cycle %0d of the burst", NAME, h.cycle - first_write);
      end
      for (int unsigned q = 0; q < FAILED_QPS; q++) begin
        if (released && seen[q] && !answered[q] && h.cycle >= due[q]) begin
          send_nak(FIRST_FAILED + q);
          answered[q] = 1'b1;
          naks++;
          naks_sent = naks;
          for (int unsigned c = 0; c < CUT_QPS; c++) begin
            if (naks == NAK_AFTER[c]) begin
              armed[c]   = 1'b1;
              cut_due[c] = h.cycle + h.random.below(CUT_DELAY_MAX + 1);
            end
          end
        end
      end
      for (int unsigned c = 0; c < CUT_QPS; c++) begin
        if (armed[c] && !cut_sent[c] && h.cycle >= cut_due[c]) begin
          send_oversized(FIRST_CUT + c);
          cut_sent[c] = 1'b1;
          cuts++;
          $display("%s: oversized SEND to QP %0d after NAK %0d, cycle %0d of the burst", NAME,
                   FIRST_CUT + c, NAK_AFTER[c], h.cycle - first_write);
        end
      end
      if (h.cycle - start > BURST_CYCLES) begin
        h.fail($sformatf("the burst did not end within %0d cycles: %0d WRITEs NAKed, %0d oversized SENDs sent",
                         BURST_CYCLES, naks, cuts));
        break;
      end
    end
    $display("%s: %0d NAKs by cycle %0d of the burst", NAME, naks, h.cycle - first_write);
    burst_over = 1'b1;
  endtask

  // ==========================================================================
  // Healthy QP
  // ==========================================================================
  // Six WQEs of every kind from A, and four SENDs from B into A's 4 KB
  // receive WQEs
  task automatic run_healthy();
    bit [7:0]       ops[6];
    dn_model_region source;
    dn_send_wqe_t   wqe;
    ops = '{WOP_WRITE, WOP_SEND, WOP_READ, WOP_WRITE, WOP_FETCH_ADD, WOP_SEND_IMM};
    foreach (ops[i]) begin
      h.post_transfer(0, HEALTHY, peer_of(HEALTHY), ops[i], h.random.range(1, HEALTHY_MAX),
                      h.random.range(1, 2));
    end
    source = h.b.create_region(HEALTHY_RECVS * HEALTHY_RECV_BYTES);
    h.fill_region(1, source);
    for (int unsigned s = 0; s < HEALTHY_RECVS; s++) begin
      wqe         = '{default: 0};
      wqe.op      = WOP_SEND;
      wqe.flags   = 8'h01;
      wqe.num_sge = 1;
      wqe.sge0    = h.sge_of(source, HEALTHY_RECV_BYTES * s,
                             h.random.range(1, HEALTHY_RECV_BYTES));
      h.b.post_send(peer_of(HEALTHY), wqe);
    end
    fork
      h.a.ring_sq(HEALTHY);
      h.b.ring_sq(peer_of(HEALTHY));
    join
  endtask

  // ==========================================================================
  // Commands during the burst
  // ==========================================================================
  // The stopped QPs are played QPs without a timer whose work has all left
  // A unanswered. Each fresh QP's peer on B waits in RTS, and each mover
  // waits in INIT with its peer in RTS.
  task automatic setup_commands();
    dn_send_wqe_t wqe;
    dn_qp_config  cfg_a;
    dn_qp_config  cfg_b;
    int unsigned  qpn;
    for (int unsigned q = 0; q < STOPPED_QPS; q++) begin
      qpn = FIRST_STOPPED + q;
      create_played(qpn, 24'(q * 5000 + 123), 24'(q * 900 + 77), 1'b0);
      for (int unsigned w = 0; w < STOPPED_SENDS; w++) begin
        if (w % 2 == 0) begin
          wqe         = '{default: 0};
          wqe.op      = WOP_SEND;
          wqe.flags   = {7'h0, h.random.percent(50)};
          wqe.num_sge = 1;
          wqe.sge0    = h.sge_of(regions[qpn], SEND_OFFSET, h.random.range(1, 900));
        end else begin
          wqe = bulk_write(qpn, h.random.percent(50));
        end
        h.a.post_send(qpn, wqe);
      end
      post_receives(qpn, STOPPED_RECVS, RECV_BYTES);
      h.a.ring_sq(qpn);
    end

    for (int unsigned f = 0; f < FRESH_QPS; f++) begin
      qpn        = FIRST_FRESH + f;
      cfg_a      = h.pair_config(PMTU_1024, 1'b0, 24'(f * 3000 + 40), 24'(f * 700 + 9), CQ);
      cfg_b      = h.pair_config(PMTU_1024, 1'b0, 24'(f * 700 + 9), 24'(f * 3000 + 40), CQ);
      cfg_a.dqpn = peer_of(qpn);
      cfg_b.dqpn = qpn;
      cfg_a.dmac = h.b.model.cfg.mac;
      cfg_b.dmac = h.a.model.cfg.mac;
      cfg_a.dip  = {h.b.model.cfg.ipv4, 96'h0};
      cfg_b.dip  = {h.a.model.cfg.ipv4, 96'h0};
      fresh_configs[f] = cfg_a;
      h.b.create_qp(peer_of(qpn), cfg_b);
    end

    for (int unsigned m = 0; m < MOVERS; m++) begin
      qpn   = FIRST_MOVER + m;
      cfg_a = h.pair_config(PMTU_2048, 1'b0, 24'(m * 4100 + 3), 24'(m * 800 + 11), CQ);
      cfg_b = h.pair_config(PMTU_2048, 1'b0, 24'(m * 800 + 11), 24'(m * 4100 + 3), CQ);
      h.connect_states(qpn, peer_of(qpn), cfg_a, cfg_b, QPS_INIT, QPS_RTS);
    end
  endtask

  // Every stopped QP's work has left A and waits for an answer that never
  // comes.
  task automatic wait_stopped_sent();
    dn_model_qp  qp;
    bit          sent;
    int unsigned waited;
    waited = 0;
    do begin
      @(posedge h.clk);
      waited++;
      sent = 1'b1;
      for (int unsigned q = 0; q < STOPPED_QPS; q++) begin
        qp    = h.a.model.qps[FIRST_STOPPED + q];
        sent &= qp.sq_built == qp.sq_doorbell && qp.expected_requests.size() == 0;
      end
    end while (!sent && waited < STOPPED_CYCLES);
    if (!sent) begin
      h.fail($sformatf("the QPs to be stopped had not sent their work after %0d cycles",
                       STOPPED_CYCLES));
    end
  endtask

  function automatic void expect_status(string what, bit [7:0] status, bit [7:0] expected);
    if (status != expected) begin
      h.fail($sformatf("%s during the burst ended with status %0d, expected %0d", what, status,
                       expected));
    end
  endfunction

  typedef struct {
    int unsigned qpn;
    bit [2:0]    state;
    bit          create;
  } step_t;

  // One command, with the PSN bits that the change allows
  task automatic run_step(step_t step);
    bit [7:0]        status;
    bit [7:0]        expected;
    longint unsigned start;
    start = h.cycle;
    if (step.create) begin
      h.a.create_qp_status(step.qpn, fresh_configs[step.qpn - FIRST_FRESH], status, expected);
      expect_status($sformatf("QP_CREATE of QP %0d", step.qpn), status, expected);
      return;
    end
    case (step.state)
      QPS_RTR: h.a.modify_qp_status(step.qpn, step.state, 1'b0, 0, 1'b1,
                                    h.a.model.qps[step.qpn].cfg.epsn, status, expected);
      QPS_RTS: h.a.modify_qp_status(step.qpn, step.state, 1'b1,
                                    h.a.model.qps[step.qpn].cfg.sq_psn, 1'b0, 0, status,
                                    expected);
      default: h.a.modify_qp_status(step.qpn, step.state, 1'b0, 0, 1'b0, 0, status, expected);
    endcase
    expect_status($sformatf("QP_MODIFY of QP %0d to state %0d", step.qpn, step.state), status,
                  expected);
    if (step.state == QPS_ERROR) begin
      $display("%s: QP %0d moved to ERROR in cycles %0d to %0d of the burst", NAME, step.qpn,
               start - first_write, h.cycle - first_write);
    end
  endtask

  // Each fresh QP's create and three modifies and each mover's two modifies
  // in order, the QPs interleaved at random, with the moves to ERROR drawn
  // early among them
  function automatic void command_steps(output step_t steps[$]);
    step_t       lanes[FRESH_QPS + MOVERS][$];
    int unsigned open[$];
    int unsigned stops;
    int unsigned pick;
    for (int unsigned f = 0; f < FRESH_QPS; f++) begin
      lanes[f].push_back('{FIRST_FRESH + f, QPS_RESET, 1'b1});
      lanes[f].push_back('{FIRST_FRESH + f, QPS_INIT,  1'b0});
      lanes[f].push_back('{FIRST_FRESH + f, QPS_RTR,   1'b0});
      lanes[f].push_back('{FIRST_FRESH + f, QPS_RTS,   1'b0});
    end
    for (int unsigned m = 0; m < MOVERS; m++) begin
      lanes[FRESH_QPS + m].push_back('{FIRST_MOVER + m, QPS_RTR, 1'b0});
      lanes[FRESH_QPS + m].push_back('{FIRST_MOVER + m, QPS_RTS, 1'b0});
    end
    steps = {};
    stops = 0;
    forever begin
      open = {};
      foreach (lanes[l]) begin
        if (lanes[l].size() > 0) begin
          open.push_back(l);
        end
      end
      if (stops < STOPPED_QPS && (open.size() == 0 || h.random.percent(STOP_PERCENT))) begin
        steps.push_back('{FIRST_STOPPED + stops, QPS_ERROR, 1'b0});
        stops++;
      end else if (open.size() > 0) begin
        pick = open[h.random.below(open.size())];
        steps.push_back(lanes[pick].pop_front());
      end else begin
        break;
      end
    end
  endfunction

  // Commands back to back from a drawn point of the NAK burst on, each as
  // soon as CMD_STATUS reads not busy after the one before
  task automatic run_commands();
    int unsigned after;
    int unsigned delay;
    step_t       steps[$];
    string       order;
    after = h.random.range(COMMAND_AFTER_MIN, COMMAND_AFTER_MAX);
    delay = h.random.below(COMMAND_DELAY_MAX + 1);
    command_steps(steps);
    order = "";
    foreach (steps[i]) begin
      order = $sformatf("%s %s %0d", order, steps[i].create ? "CREATE" :
                        (steps[i].state == QPS_ERROR) ? "ERROR" :
                        (steps[i].state == QPS_INIT) ? "INIT" :
                        (steps[i].state == QPS_RTR) ? "RTR" : "RTS", steps[i].qpn);
    end
    $display("%s: commands in order:%s", NAME, order);
    wait (naks_sent >= after || burst_over);
    repeat (delay) @(posedge h.clk);
    $display("%s: commands start %0d cycles after NAK %0d, cycle %0d of the burst", NAME, delay,
             after, h.cycle - first_write);
    h.a.quick_args = 1'b1;
    foreach (steps[i]) begin
      run_step(steps[i]);
    end
    h.a.quick_args = 1'b0;
    $display("%s: %0d commands done by cycle %0d of the burst", NAME, steps.size(),
             h.cycle - first_write);
  endtask

  // A SEND and a WRITE from each fresh QP and mover, and a SEND to it
  task automatic run_after_commands();
    int unsigned qpn;
    for (int unsigned r = 0; r < FRESH_QPS + MOVERS; r++) begin
      qpn = (r < FRESH_QPS) ? FIRST_FRESH + r : FIRST_MOVER + r - FRESH_QPS;
      h.post_transfer(0, qpn, peer_of(qpn), WOP_SEND, h.random.range(1, LATE_MAX), 2);
      h.post_transfer(0, qpn, peer_of(qpn), WOP_WRITE, h.random.range(1, LATE_MAX), 1);
      h.post_transfer(1, peer_of(qpn), qpn, WOP_SEND, h.random.range(1, LATE_MAX), 1);
      h.a.ring_sq(qpn);
      h.b.ring_sq(peer_of(qpn));
    end
  endtask

  // Flush CQEs still owed by the QPs that QP_MODIFY moved to ERROR
  function automatic void check_stopped();
    dn_model_qp qp;
    for (int unsigned q = 0; q < STOPPED_QPS; q++) begin
      qp = h.a.model.qps[FIRST_STOPPED + q];
      if (qp.expected_send_cqes.size() != 0 || qp.expected_recv_cqes.size() != 0) begin
        h.fail($sformatf("QP %0d, moved to ERROR by QP_MODIFY, owes %0d send and %0d receive flush CQEs",
                         FIRST_STOPPED + q, qp.expected_send_cqes.size(),
                         qp.expected_recv_cqes.size()));
      end
    end
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  // One NAK invalid request from each cut QP at its SEND's PSN
  task automatic check_cut_answers();
    dn_bytes_t     data;
    dn_route_t     route;
    dn_roce_packet packet;
    dn_roce_packet expected;
    string         why;
    int unsigned   qpn;
    int unsigned   answers[int unsigned];
    while (h.board.aside_frames[0].size() > 0) begin
      data   = h.board.aside_frames[0].pop_front();
      packet = new();
      if (!route_of(data, route, why) || !packet.unpack(data, why)) begin
        h.fail($sformatf("A sent a frame that cannot be read: %s", why));
        continue;
      end
      qpn = h.a.model.by_dqpn[int'(route.dqpn)];
      answers[qpn] = answers.exists(qpn) ? answers[qpn] + 1 : 1;
      $display("%s: QP %0d answered the oversized SEND with %s syndrome %02x MSN %0d", NAME, qpn,
               opcode_name(packet.opcode), packet.aeth_syndrome, packet.aeth_msn);
      if (answers[qpn] > 1) begin
        h.fail($sformatf("QP %0d sent %s after its answer to the oversized SEND", qpn,
                         packet.describe()));
        continue;
      end
      expected               = h.a.model.make_ack(h.a.model.qps[qpn],
                                                  h.a.model.qps[qpn].cfg.epsn, 24'd0);
      expected.aeth_syndrome = NAK_INVALID;
      expected.msn_free      = 1'b1;
      void'(h.board.same_frame(0, expected, data));
    end
    for (int unsigned c = 0; c < CUT_QPS; c++) begin
      if (!answers.exists(FIRST_CUT + c)) begin
        h.fail($sformatf("QP %0d sent no NAK invalid request to its oversized SEND", FIRST_CUT + c));
      end
    end
  endtask

  // One QP error event for each failed and cut QP, carrying its CQE status,
  // and one with status 4 for each stopped QP
  task automatic check_events();
    bit [127:0]  entry;
    bit [7:0]    syndrome[int unsigned];
    bit [7:0]    wanted;
    int unsigned qpn;
    string       missing;
    int unsigned count;
    while (h.a.take_event(entry)) begin
      qpn = int'(entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR) begin
        h.fail($sformatf("A wrote event type %0d for %0d, expected QP error events only",
                         entry[7:0], qpn));
      end else if (syndrome.exists(qpn)) begin
        h.fail($sformatf("A wrote two QP error events for QP %0d", qpn));
      end else begin
        syndrome[qpn] = entry[15:8];
      end
    end
    while (h.b.take_event(entry)) begin
      h.fail($sformatf("B wrote event type %0d for %0d", entry[7:0], entry[55:32]));
    end
    missing = "";
    count   = 0;
    for (int unsigned q = 0; q < FAILED_QPS + CUT_QPS; q++) begin
      qpn    = (q < FAILED_QPS) ? FIRST_FAILED + q : FIRST_CUT + q - FAILED_QPS;
      wanted = (q < FAILED_QPS) ? REMOTE_ACCESS : LOCAL_LENGTH;
      if (!syndrome.exists(qpn)) begin
        missing = $sformatf("%s %0d", missing, qpn);
        count++;
      end else if (syndrome[qpn] != wanted) begin
        h.fail($sformatf("A's QP error event for QP %0d carries syndrome %0d, expected %0d",
                         qpn, syndrome[qpn], wanted));
      end
      syndrome.delete(qpn);
    end
    if (count != 0) begin
      h.fail($sformatf("A wrote no QP error event for %0d QPs:%s", count, missing));
    end
    for (int unsigned q = 0; q < (COMMANDS ? STOPPED_QPS : 0); q++) begin
      qpn = FIRST_STOPPED + q;
      if (!syndrome.exists(qpn)) begin
        h.fail($sformatf("A wrote no QP error event for QP %0d, which QP_MODIFY moved to ERROR",
                         qpn));
      end else if (syndrome[qpn] != FLUSHED) begin
        h.fail($sformatf("A's QP error event for QP %0d carries syndrome %0d, expected %0d",
                         qpn, syndrome[qpn], FLUSHED));
      end
      syndrome.delete(qpn);
    end
    foreach (syndrome[extra]) begin
      h.fail($sformatf("A wrote a QP error event for QP %0d, which did not fail", extra));
    end
  endtask

  // Completions still owed after a wait that did not end quiet
  function automatic void report_unfinished();
    dn_model_qp  qp;
    int unsigned send_owed;
    int unsigned recv_owed;
    int unsigned cut_owed;
    send_owed = 0;
    recv_owed = 0;
    cut_owed  = 0;
    for (int unsigned q = 0; q < FAILED_QPS; q++) begin
      qp = h.a.model.qps[FIRST_FAILED + q];
      send_owed += (qp.expected_send_cqes.size() != 0);
      recv_owed += (qp.expected_recv_cqes.size() != 0);
    end
    for (int unsigned c = 0; c < CUT_QPS; c++) begin
      cut_owed += (h.a.model.qps[FIRST_CUT + c].expected_recv_cqes.size() != 0);
    end
    $display("%s: of the failed QPs, %0d owe send CQEs and %0d owe receive CQEs, and %0d of the cut QPs owe receive CQEs",
             NAME, send_owed, recv_owed, cut_owed);
    qp = h.a.model.qps[HEALTHY];
    $display("%s: QP %0d sent %0d of its WQEs, %0d wait for completion, %0d send and %0d receive CQEs owed",
             NAME, HEALTHY, qp.sq_built, qp.pending.size(), qp.expected_send_cqes.size(),
             qp.expected_recv_cqes.size());
    qp = h.b.model.qps[peer_of(HEALTHY)];
    $display("%s: B's QP %0d sent %0d of its SENDs, %0d wait for completion", NAME,
             peer_of(HEALTHY), qp.sq_built, qp.pending.size());
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;

    h.test_name      = NAME;
    h.watchdog_limit = 400_000;
    h.seed_from_simulator();
    h.open_captures(NAME);

    if (COMMANDS) begin
      h.a.mem.set_latency(20, WRITE_LATENCY);
      h.a.mem.set_backpressure(WRITE_READY, WRITE_READY, 100, 100, 100);
    end
    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(CQ, CQ_LOG);
    h.b.create_cq(CQ, CQ_LOG);
    cq_base  = h.a.cqs[CQ].base;
    cq_ready = 1'b1;

    // forty QPs that fail as requesters, three that fail as responders
    for (int unsigned q = 0; q < FAILED_QPS; q++) begin
      create_played(FIRST_FAILED + q, 24'(q * 1000 + 17), 24'(q * 300 + 5));
      post_receives(FIRST_FAILED + q, h.random.range(1, RECV_MAX), RECV_BYTES);
    end
    for (int unsigned c = 0; c < CUT_QPS; c++) begin
      create_played(FIRST_CUT + c, 24'(c * 2000 + 900), 24'(c * 700 + 40));
      h.board.set_aside(0, FIRST_CUT + c);
      post_receives(FIRST_CUT + c, CUT_RECVS, CUT_RECV_BYTES);
    end

    if (COMMANDS) begin
      setup_commands();
      wait_stopped_sent();
    end

    // the healthy pair, with engine B as the peer
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'h00_4321, 24'h00_0777, CQ);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'h00_0777, 24'h00_4321, CQ);
    h.connect(HEALTHY, peer_of(HEALTHY), cfg_a, cfg_b);
    regions[HEALTHY] = h.a.create_region(RECV_OFFSET + HEALTHY_RECVS * HEALTHY_RECV_BYTES);
    post_receives(HEALTHY, HEALTHY_RECVS, HEALTHY_RECV_BYTES);
    repeat (2000) @(posedge h.clk);

    // the burst, then the healthy QP's work
    fork
      play_peer();
      for (int unsigned q = 0; q < FAILED_QPS; q++) begin
        post_failing(FIRST_FAILED + q);
      end
      if (COMMANDS) begin
        run_commands();
      end
    join
    repeat (HEALTHY_GAP) @(posedge h.clk);
    run_healthy();
    if (COMMANDS) begin
      run_after_commands();
    end

    h.wait_quiet(QUIET_CYCLES);
    if (!h.board.idle()) begin
      report_unfinished();
    end
    $display("%s: first WRITE at cycle %0d, %0d CQEs written, the last at cycle %0d of the burst",
             NAME, first_write, cqe_writes, last_cqe_write - first_write);
    check_cut_answers();
    if (COMMANDS) begin
      check_stopped();
    end
    check_events();
    h.link_drops[1] = h.link.a_to_b.dropped;
    h.check_counters();
    h.finish();
  end

endmodule
