// ----------------------------------------------------------------------------
// tb.sv
// SEND behind READs whose answers a QP error drops
// ----------------------------------------------------------------------------
// A sends READs and then a SEND of 200 bytes to a fresh QP of B, which holds
// three receive WQEs of 4 KB. B's host answers reads of the READ source 6,000
// cycles late and writes 3,000 cycles after their data, and B's QP goes to
// ERROR about 300 cycles after A's first request, before any answer has left.
// The responder answers in PSN order (rule R14), so the SEND's ACK can only
// follow the READs' answers. The SEND's receive WQE must complete with status
// 0 exactly when an ACK covering its PSN has left B, and with status 4
// otherwise, and the other two are flushed (specification, section 8.5).
//
//   case 0  READ of 16 KB, READ of 2,048 bytes, SEND
//   case 1  READ of 16 KB, SEND, whose READ answer is under way at the error
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned CASES        = 2;
  localparam int unsigned FIRST_A      = 100;
  localparam int unsigned FIRST_B      = 600;
  localparam int unsigned CQ           = 1;
  localparam int unsigned RECV_WQES    = 3;
  localparam int unsigned WQE_BYTES    = 4096;
  localparam int unsigned FIRST_READ   = 16384;
  localparam int unsigned SECOND_READ  = 2048;
  localparam int unsigned MESSAGE      = 200;
  localparam int unsigned READ_DELAY   = 6000;
  localparam int unsigned WRITE_CYCLES = 3000;
  localparam int unsigned START_LIMIT  = 20_000;
  localparam int unsigned SETTLE       = READ_DELAY + 8000;

  dn_harness h ();

  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("top_error_read_answer_dropped: %s", message);
  endfunction

  // ==========================================================================
  // Acknowledgements leaving B
  // ==========================================================================
  // Highest PSN that B's frames to each QP of A have covered. An ACK covers
  // its PSN, and a NAK, READ response or atomic acknowledge the PSNs before it.
  bit [23:0] covered[int unsigned];
  bit        b_in_frame = 1'b0;

  always @(posedge h.clk) begin
    int unsigned bth;
    bit [7:0]    opcode;
    bit [23:0]   dqpn;
    bit [23:0]   psn;
    bit [7:0]    syndrome;
    bit [23:0]   reach;
    if (h.rst) begin
      b_in_frame = 1'b0;
    end else if (h.b_tx_tvalid === 1'b1 && h.b_tx_tready === 1'b1) begin
      if (!b_in_frame) begin
        bth      = h.bth_offset(h.b_tx_tdata);
        opcode   = h.b_tx_tdata[8*bth+:8];
        dqpn     = 24'(h.field_of(h.b_tx_tdata, bth + 5, 3));
        psn      = 24'(h.field_of(h.b_tx_tdata, bth + 9, 3));
        syndrome = 8'(h.field_of(h.b_tx_tdata, bth + 12, 1));
        if (has_aeth(opcode) && covered.exists(int'(dqpn))) begin
          reach = (opcode == OP_ACKNOWLEDGE && syndrome[7:5] == 3'b000) ? psn : psn - 24'd1;
          if (psn_diff(reach, covered[int'(dqpn)]) > 0) begin
            covered[int'(dqpn)] = reach;
          end
          $display("top_error_read_answer_dropped: cycle %0d, B sent %s PSN %06x syndrome %02x to QP %0d",
                   h.cycle, opcode_name(opcode), psn, syndrome, dqpn);
        end
      end
      b_in_frame = !(h.b_tx_tlast === 1'b1);
    end
  end

  // ==========================================================================
  // Cases
  // ==========================================================================
  // Receive CQEs of B's qpn seen so far, in the order written
  function automatic void cqes_of(int unsigned qpn, output dn_cqe_t cqes[$]);
    cqes = {};
    for (int i = 0; i < h.board.cqe_log[1].size(); i++) begin
      if (h.board.cqe_log[1][i].qpn == 24'(qpn)) begin
        cqes.push_back(h.board.cqe_log[1][i]);
      end
    end
  endfunction

  function automatic dn_send_wqe_t read_wqe(dn_model_region target, dn_model_region source,
                                            longint unsigned offset, longint unsigned length);
    dn_send_wqe_t wqe;
    wqe         = '{default: 0};
    wqe.op      = WOP_READ;
    wqe.flags   = 8'h01;
    wqe.num_sge = 8'd1;
    wqe.sge0    = h.sge_of(target, 0, length);
    wqe.raddr   = source.base_va + offset;
    wqe.rkey    = source.key();
    return wqe;
  endfunction

  task automatic run_case(int unsigned number);
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  source;
    dn_model_region  target;
    dn_model_region  message;
    dn_model_region  buffers[RECV_WQES];
    dn_recv_wqe_t    rwqe;
    dn_send_wqe_t    wqe;
    dn_cqe_t         cqes[$];
    int unsigned     qa;
    int unsigned     qb;
    int unsigned     reads;
    int unsigned     error_after;
    bit [23:0]       first_psn;
    bit [23:0]       send_psn;
    longint unsigned lowest;
    longint unsigned highest;
    longint unsigned start;
    longint unsigned first_request;
    longint unsigned error_cycle;
    bit              acked;

    qa          = FIRST_A + number;
    qb          = FIRST_B + number;
    reads       = (number == 0) ? 2 : 1;
    error_after = h.random.range(250, 350);
    first_psn   = 24'h06_9a00 + 24'(number * 24'h1_0000);
    send_psn    = first_psn + 24'(FIRST_READ / WQE_BYTES) + ((reads == 2) ? 24'd1 : 24'd0);

    // A's timer is off, so nothing is sent again to B's QP in ERROR.
    cfg_a = h.pair_config(PMTU_4096, 1'b0, first_psn, 24'(300 * number + 5), CQ);
    cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'(300 * number + 5), first_psn, CQ);
    cfg_a.timeout = 5'd0;
    h.connect(qa, qb, cfg_a, cfg_b);
    covered[qa] = first_psn - 24'd1;

    // receive WQEs, compared only once they complete with success
    for (int unsigned w = 0; w < RECV_WQES; w++) begin
      buffers[w] = h.b.create_region(WQE_BYTES, 0, 1'b0, 1'b1, 8'h8f, 16'd1, 1'b0);
      rwqe       = '{default: 0};
      rwqe.sge0  = h.sge_of(buffers[w], 0, WQE_BYTES);
      h.b.post_recv(qb, rwqe);
    end
    h.b.ring_rq(qb);

    // READ source on B behind slow host reads
    source = h.b.create_region(FIRST_READ + SECOND_READ);
    h.fill_region(1, source);
    lowest  = source.pages[0];
    highest = source.pages[0];
    foreach (source.pages[p]) begin
      lowest  = (source.pages[p] < lowest) ? source.pages[p] : lowest;
      highest = (source.pages[p] > highest) ? source.pages[p] : highest;
    end
    h.b.mem.add_read_delay(lowest, highest + PAGE_4K - 1, READ_DELAY);

    // READs and the SEND, rung together
    target = h.a.create_region(FIRST_READ + SECOND_READ);
    h.fill_region(0, target);
    h.a.post_send(qa, read_wqe(target, source, 0, FIRST_READ));
    if (reads == 2) begin
      h.a.post_send(qa, read_wqe(h.a.create_region(SECOND_READ), source, FIRST_READ,
                                 SECOND_READ));
    end
    message = h.a.create_region(MESSAGE);
    h.fill_region(0, message);
    wqe         = '{default: 0};
    wqe.op      = WOP_SEND;
    wqe.flags   = 8'h01;
    wqe.num_sge = 8'd1;
    wqe.sge0    = h.sge_of(message, 0, MESSAGE);
    h.a.post_send(qa, wqe);
    h.a_frame_starts = {};
    h.a.ring_sq(qa);

    // B's QP to ERROR after A's first request
    start = h.cycle;
    while (h.a_frame_starts.size() == 0 && h.cycle - start < START_LIMIT) begin
      @(posedge h.clk);
    end
    if (h.a_frame_starts.size() == 0) begin
      $fatal(1, "top_error_read_answer_dropped: case %0d: A sent no request within %0d cycles",
             number, START_LIMIT);
    end
    first_request = h.a_frame_starts[0].cycle;
    while (h.cycle < first_request + error_after) begin
      @(posedge h.clk);
    end
    error_cycle = h.cycle;
    $display("top_error_read_answer_dropped: case %0d, B's QP %0d to ERROR %0d cycles after A's first request, SEND at PSN %06x",
             number, qb, error_cycle - first_request, send_psn);
    h.b.modify_qp(qb, QPS_ERROR, 1'b0, 0, 1'b0, 0);

    // every receive WQE completed and the answers staged before the error sent
    while (h.cycle < error_cycle + SETTLE) begin
      repeat (64) @(posedge h.clk);
      h.drain_cqs();
    end
    cqes_of(qb, cqes);
    acked = psn_diff(covered[qa], send_psn) >= 0;
    $display("top_error_read_answer_dropped: case %0d, B's ACKs cover PSN %06x, %0d receive CQEs",
             number, covered[qa], cqes.size());
    foreach (cqes[i]) begin
      $display("top_error_read_answer_dropped: case %0d, receive WQE %0d status %0d", number,
               cqes[i].wqe_index, cqes[i].status);
    end

    // checks
    if (cqes.size() != RECV_WQES) begin
      fail($sformatf("case %0d: B's QP %0d wrote %0d receive CQEs for %0d WQEs", number, qb,
                     cqes.size(), RECV_WQES));
    end
    foreach (cqes[i]) begin
      if (cqes[i].wqe_index != 16'(i)) begin
        fail($sformatf("case %0d: B's QP %0d completed receive WQE %0d in place of %0d", number,
                       qb, cqes[i].wqe_index, i));
      end else if (i == 0 && cqes[i].status == 0 && !acked) begin
        fail($sformatf("case %0d: receive WQE 0 of B's QP %0d completed with status 0, but no ACK covering PSN %06x left B",
                       number, qb, send_psn));
      end else if (i == 0 && cqes[i].status == CQE_FLUSHED && acked) begin
        fail($sformatf("case %0d: receive WQE 0 of B's QP %0d was flushed, but an ACK covering PSN %06x left B",
                       number, qb, send_psn));
      end else if ((i == 0) ? !(cqes[i].status inside {0, CQE_FLUSHED}) :
                              cqes[i].status != CQE_FLUSHED) begin
        fail($sformatf("case %0d: receive WQE %0d of B's QP %0d completed with status %0d",
                       number, i, qb, cqes[i].status));
      end
    end
    if (cqes.size() > 0 && cqes[0].status == 0) begin
      h.b.check_region(buffers[0]);
    end

    // A's QP waits for answers that a QP in ERROR no longer owes.
    h.a.model.qps[qa].abandoned = 1'b1;
  endtask

  initial begin
    h.test_name      = "top_error_read_answer_dropped";
    h.watchdog_limit = 200_000;
    h.seed_from_simulator();
    h.open_captures("top_error_read_answer_dropped");
    h.set_lossy();

    h.reset_for(8);
    h.bring_up();
    h.board.keep_cqes = 1'b1;
    h.meter_log       = 1'b1;
    h.a.create_cq(CQ, 8);
    h.b.create_cq(CQ, 8);
    h.b.mem.set_latency(20, WRITE_CYCLES);

    // Answers staged before the error wait for the slow host reads, so they
    // may leave up to that delay later than the board's usual grace.
    h.board.error_grace = READ_DELAY + 4000;

    for (int unsigned number = 0; number < CASES; number++) begin
      run_case(number);
    end
    h.failures += errors;
    h.finish();
  end

endmodule
