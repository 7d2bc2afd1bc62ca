// ----------------------------------------------------------------------------
// tb.sv
// Lost READ response with later READs waiting for credit
// ----------------------------------------------------------------------------
// Each case opens a fresh QP pair whose requester has one READ/atomic credit
// (MAX_RD_ATOM 1, or 0, which means 1) and posts a READ with further READs or
// atomics behind it, which wait for that credit. The link loses one response
// of the first READ once. The QP must rewind once for the loss (rules R5 and
// R6, or the timer of section 8.3 when no later response arrives), ask for
// the READ again from the lost PSN with the remaining length (rule R9), and
// needs no credit to do so (rule R10). Every WQE must then complete with
// status 0 in post order.
//
//   case  MAX_RD_ATOM  READ       lost response  behind the READ
//   0     1            4,978 B    first          CMP_SWAP, CMP_SWAP, WRITE 166
//   1     0            4,978 B    first          CMP_SWAP, CMP_SWAP, WRITE 166
//   2     1            3 packets  middle         READ of 2 packets
//   3     0            105 B      only           READ of 1 packet, FETCH_ADD
//   4     1            2 packets  last           FETCH_ADD
//   5     0            3 packets  last           READ of 1 packet, CMP_SWAP, WRITE
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned CASES          = 6;
  localparam int unsigned FIRST_A        = 100;
  localparam int unsigned FIRST_B        = 700;
  localparam int unsigned CQ             = 1;
  localparam int unsigned MTU_BYTES      = 2048;
  localparam int unsigned TICK_CYCLES    = 32;
  localparam bit [4:0]    TIMEOUT_CODE   = 5'd7;
  localparam int unsigned CASE_LIMIT     = 80_000;
  localparam int unsigned CNT_RETRANSMIT = 10;
  localparam int unsigned CNT_TIMEOUT    = 11;

  dn_harness h ();

  int unsigned rules  = 0;
  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("top_read_resend_credit: %s", message);
  endfunction

  // Response opcode of packet index of a READ of packets responses
  function automatic bit [7:0] response_opcode(int unsigned packets, int unsigned index);
    if (packets == 1) begin
      return OP_READ_RESPONSE_ONLY;
    end
    if (index == 0) begin
      return OP_READ_RESPONSE_FIRST;
    end
    return (index == packets - 1) ? OP_READ_RESPONSE_LAST : OP_READ_RESPONSE_MIDDLE;
  endfunction

  function automatic longint unsigned read_bytes(int unsigned packets);
    return longint'(packets - 1) * MTU_BYTES + longint'(h.random.range(1, MTU_BYTES));
  endfunction

  // CQEs of A's qpn seen so far, in the order written
  function automatic int unsigned cqes_of(int unsigned qpn, output dn_cqe_t cqes[$]);
    cqes = {};
    for (int i = 0; i < h.board.cqe_log[0].size(); i++) begin
      if (h.board.cqe_log[0][i].qpn == 24'(qpn)) begin
        cqes.push_back(h.board.cqe_log[0][i]);
      end
    end
    return cqes.size();
  endfunction

  // READ requests of A to dqpn at psn
  function automatic int unsigned read_requests(int unsigned dqpn, bit [23:0] psn);
    int unsigned count;
    count = 0;
    foreach (h.a_frame_starts[i]) begin
      if (h.a_frame_starts[i].dqpn == 24'(dqpn) && h.a_frame_starts[i].psn == psn &&
          h.a_frame_starts[i].opcode == OP_READ_REQUEST) begin
        count++;
      end
    end
    return count;
  endfunction

  task automatic run_case(int unsigned number);
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_cqe_t         cqes[$];
    int unsigned     qa;
    int unsigned     qb;
    int unsigned     packets;
    int unsigned     lost;
    int unsigned     wqes;
    int unsigned     rule;
    int unsigned     asked;
    int unsigned     asked_wanted;
    longint unsigned length;
    longint unsigned start;
    bit [23:0]       first_psn;
    bit [23:0]       lost_psn;
    bit [3:0]        credits;
    bit [31:0]       rewinds_before;
    bit [31:0]       rewinds;
    bit [31:0]       timeouts_before;
    bit [31:0]       timeouts;
    string           problems;

    qa        = FIRST_A + number;
    qb        = FIRST_B + number;
    credits   = 4'(number % 2 == 0);
    first_psn = 24'(h.random.range(0, 24'hff_ffff));
    cfg_a     = h.pair_config(PMTU_2048, 1'b0, first_psn, 24'(40 + 1000 * number), CQ);
    cfg_b     = h.pair_config(PMTU_2048, 1'b0, 24'(40 + 1000 * number), first_psn, CQ);
    cfg_a.max_rd_atom = credits;
    cfg_a.timeout     = TIMEOUT_CODE;
    cfg_a.retry_cnt   = 3'd7;
    cfg_a.prefetch    = 4'd2;
    h.connect(qa, qb, cfg_a, cfg_b);

    // READ and the work behind it
    case (number)
      0, 1: begin
        packets = 3;
        lost    = 0;
        length  = 4978;
      end
      2: begin
        packets = 3;
        lost    = 1;
        length  = read_bytes(packets);
      end
      3: begin
        packets = 1;
        lost    = 0;
        length  = 105;
      end
      4: begin
        packets = 2;
        lost    = 1;
        length  = read_bytes(packets);
      end
      default: begin
        packets = 3;
        lost    = 2;
        length  = read_bytes(packets);
      end
    endcase
    h.post_transfer(0, qa, qb, WOP_READ, length, h.random.range(1, 2));
    case (number)
      0, 1: begin
        h.post_transfer(0, qa, qb, WOP_CMP_SWAP, 8, 1);
        h.post_transfer(0, qa, qb, WOP_CMP_SWAP, 8, 1);
        h.post_transfer(0, qa, qb, WOP_WRITE, 166, 1);
        wqes = 4;
      end
      2: begin
        h.post_transfer(0, qa, qb, WOP_READ, read_bytes(2), 1);
        wqes = 2;
      end
      3: begin
        h.post_transfer(0, qa, qb, WOP_READ, read_bytes(1), 1);
        h.post_transfer(0, qa, qb, WOP_FETCH_ADD, 8, 1);
        wqes = 3;
      end
      4: begin
        h.post_transfer(0, qa, qb, WOP_FETCH_ADD, 8, 1);
        wqes = 2;
      end
      default: begin
        h.post_transfer(0, qa, qb, WOP_READ, read_bytes(1), 1);
        h.post_transfer(0, qa, qb, WOP_CMP_SWAP, 8, 1);
        h.post_transfer(0, qa, qb, WOP_WRITE, h.random.range(1, 3000), 1);
        wqes = 4;
      end
    endcase
    lost_psn = first_psn + 24'(lost);
    rule     = rules++;
    h.link.b_to_a.drop_match(response_opcode(packets, lost), qa, int'(lost_psn));
    $display("top_read_resend_credit: case %0d, QP %0d, MAX_RD_ATOM %0d, READ of %0d bytes from PSN %06x, response %06x lost, %0d WQEs",
             number, qa, credits, length, first_psn, lost_psn, wqes);

    h.a.read_counter(CNT_RETRANSMIT, rewinds_before);
    h.a.read_counter(CNT_TIMEOUT, timeouts_before);
    start = h.cycle;
    h.a.ring_sq(qa);

    // every WQE completed, or the limit
    while (cqes_of(qa, cqes) < wqes && h.cycle - start < CASE_LIMIT) begin
      repeat (64) @(posedge h.clk);
      h.drain_cqs();
    end
    repeat (500) @(posedge h.clk);
    h.drain_cqs();
    void'(cqes_of(qa, cqes));
    h.a.read_counter(CNT_RETRANSMIT, rewinds);
    h.a.read_counter(CNT_TIMEOUT, timeouts);
    rewinds  -= rewinds_before;
    timeouts -= timeouts_before;
    asked        = read_requests(qb, lost_psn);
    asked_wanted = (lost == 0) ? 2 : 1;
    $display("top_read_resend_credit: case %0d, %0d CQEs by cycle %0d, %0d rewinds, %0d timeouts, %0d READ requests at PSN %06x",
             number, cqes.size(), h.cycle - start, rewinds, timeouts, asked, lost_psn);

    // checks
    if (h.link.b_to_a.rule_hits(rule) != 1) begin
      fail($sformatf("case %0d: the link dropped %0d READ responses, the test needs 1", number,
                     h.link.b_to_a.rule_hits(rule)));
    end
    problems = "";
    if (cqes.size() != wqes) begin
      problems = {problems, $sformatf(" %0d CQEs for %0d WQEs within %0d cycles.", cqes.size(),
                                      wqes, CASE_LIMIT)};
    end
    foreach (cqes[i]) begin
      if (cqes[i].status != 0 || cqes[i].wqe_index != 16'(i)) begin
        problems = {problems, $sformatf(" WQE %0d completed with status %0d where WQE %0d must complete with status 0.",
                                        cqes[i].wqe_index, cqes[i].status, i)};
        break;
      end
    end
    if (asked != asked_wanted) begin
      problems = {problems, $sformatf(" %0d READ requests at PSN %06x, expected %0d.", asked,
                                      lost_psn, asked_wanted)};
    end
    if (rewinds != 1) begin
      problems = {problems, $sformatf(" %0d rewinds counted, expected 1.", rewinds)};
    end

    // A QP that failed here is left out of the end-of-test check.
    if (problems != "") begin
      fail($sformatf("case %0d: QP %0d did not recover from its lost READ response:%s", number,
                     qa, problems));
      h.a.model.qps[qa].abandoned = 1'b1;
    end
  endtask

  initial begin
    h.test_name      = "top_read_resend_credit";
    h.watchdog_limit = 1_500_000;
    h.seed_from_simulator();
    h.open_captures("top_read_resend_credit");
    h.a.mem.set_latency(h.random.range(20, 200), 100, 20);
    h.b.mem.set_latency(h.random.range(20, 200), 100, 20);
    h.set_lossy();
    h.a.model.cfg.timer_tick = TICK_CYCLES;
    h.b.model.cfg.timer_tick = TICK_CYCLES;

    h.reset_for(8);
    h.bring_up();
    h.board.keep_cqes = 1'b1;
    h.meter_log       = 1'b1;
    h.a.create_cq(CQ, 10);
    h.b.create_cq(CQ, 10);

    for (int unsigned number = 0; number < CASES; number++) begin
      run_case(number);
    end
    h.wait_quiet(100_000);
    h.failures += errors;
    h.finish();
  end

endmodule
