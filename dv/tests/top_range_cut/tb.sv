// ----------------------------------------------------------------------------
// tb.sv
// WQEs cut short by a payload read error or a move to ERROR
// ----------------------------------------------------------------------------
// Two QPs each send a WRITE of several packets with a WRITE behind it. The
// first QP's host fails one line of the WRITE beyond its first packet, and
// the second QP is moved to ERROR while its WRITE is on its way. Each cut
// WQE completes once with an error, the WRITE behind it is flushed, and the
// checkers hold on the PSN ranges that follow a cut WQE. Both pairs are set
// aside, because the model predicts neither cut. The WQE whose payload read
// failed completes with status 6 and the one moved to ERROR with status 4
// (specification, sections 8.5 and 9.2).
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned READ_QP     = 90;
  localparam int unsigned MODIFY_QP   = 91;
  localparam int unsigned PEER        = 600;
  localparam int unsigned READ_CQ     = 1;
  localparam int unsigned MODIFY_CQ   = 2;
  localparam bit [7:0]    FLUSHED     = 8'd4;
  localparam bit [7:0]    LOCAL_ACCESS = 8'd6;
  localparam int unsigned LONG_BYTES  = 131072;
  localparam int unsigned WAIT_CYCLES = 40_000;

  dn_harness h ();

  int unsigned errors = 0;

  task automatic expect_true(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("top_range_cut: %s", what);
    end
  endtask

  // The CQEs of one QP, which must be its two WQEs with the given statuses.
  task automatic expect_cqes(int unsigned cqn, int unsigned qpn, bit [7:0] first_status);
    dn_bytes_t   cqe;
    int unsigned count;
    bit [7:0]    wanted;
    count = 0;
    for (int w = 0; w < 40 && count < 2; w++) begin
      while (count < 2 && h.a.take_cqe(cqn, cqe)) begin
        wanted = (count == 0) ? first_status : FLUSHED;
        $display("top_range_cut: QP %0d CQE for WQE %0d with status %0d", qpn,
                 {cqe[7], cqe[6]}, cqe[5]);
        expect_true(cqe[0] == 8'(qpn) && {cqe[7], cqe[6]} == 16'(count) &&
                    cqe[5] == wanted,
                    $sformatf("QP %0d CQE %0d names QP %0d WQE %0d status %0d, expected status %0d",
                              qpn, count, cqe[0], {cqe[7], cqe[6]}, cqe[5], wanted));
        count++;
      end
      repeat (500) @(posedge h.clk);
    end
    expect_true(count == 2, $sformatf("QP %0d wrote %0d CQEs, expected 2", qpn, count));
    expect_true(!h.a.take_cqe(cqn, cqe), $sformatf("QP %0d wrote a third CQE", qpn));
  endtask

  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    dn_model_region region;
    int unsigned    index;
    int unsigned    length;
    longint unsigned line;
    int unsigned    waited;

    h.test_name      = "top_range_cut";
    h.watchdog_limit = 600_000;
    h.seed_from_simulator();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(READ_CQ, 10);
    h.a.create_cq(MODIFY_CQ, 10);
    h.b.create_cq(1, 10);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'd100, 24'd200, READ_CQ);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd200, 24'd100, 1);
    h.connect(READ_QP, PEER + READ_QP, cfg_a, cfg_b);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'd300, 24'd400, MODIFY_CQ);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd400, 24'd300, 1);
    h.connect(MODIFY_QP, PEER + MODIFY_QP, cfg_a, cfg_b);
    for (int unsigned q = READ_QP; q <= MODIFY_QP; q++) begin
      h.board.set_aside(0, q);
      h.board.set_aside(1, PEER + q);
      h.b.model.set_state(PEER + q, QPS_ERROR);
    end

    // A host error on one line past the first packet of a WRITE of 3,000
    // to 6,000 bytes in one SGE
    length = h.random.range(3000, 6000);
    index  = h.a.mpt_next;
    h.post_transfer(0, READ_QP, PEER + READ_QP, WOP_WRITE, length, 1);
    region = h.a.model.regions[index];
    line   = 1024 + 128 * h.random.range(0, (length - 1024) / 128 - 1);
    $display("top_range_cut: WRITE of %0d bytes, host error on bytes %0d to %0d", length, line,
             line + 127);
    h.a.mem.add_error_range(region.pages[line / 4096] + line % 4096,
                            region.pages[line / 4096] + line % 4096 + 127, 1'b1, 1'b0);
    h.post_transfer(0, READ_QP, PEER + READ_QP, WOP_WRITE, 100, 1);
    h.a.ring_sq(READ_QP);
    expect_cqes(READ_CQ, READ_QP, LOCAL_ACCESS);
    h.a.mem.clear_error_ranges();
    h.board.aside_frames[0] = {};

    // a long WRITE moved to ERROR once it has started
    h.post_transfer(0, MODIFY_QP, PEER + MODIFY_QP, WOP_WRITE, LONG_BYTES, 1);
    h.post_transfer(0, MODIFY_QP, PEER + MODIFY_QP, WOP_WRITE, 100, 1);
    h.a.ring_sq(MODIFY_QP);
    waited = 0;
    while (h.board.aside_frames[0].size() < 4 && waited < WAIT_CYCLES) begin
      @(posedge h.clk);
      waited++;
    end
    expect_true(waited < WAIT_CYCLES, "no frames left A");
    h.a.modify_qp(MODIFY_QP, QPS_ERROR, 1'b0, 0, 1'b0, 0);

    expect_cqes(MODIFY_CQ, MODIFY_QP, FLUSHED);
    h.a.mem.report();

    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
