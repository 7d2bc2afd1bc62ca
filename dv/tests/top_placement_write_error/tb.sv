// ----------------------------------------------------------------------------
// tb.sv
// Host memory errors on the responder's placement writes
// ----------------------------------------------------------------------------
// B's host fails one line of a SEND's receive buffer, then one line in the
// middle of a WRITE of several packets. Each QP has two receive WQEs. B must
// move each QP to ERROR, answer the WRITE with a NAK remote operational error,
// complete the SEND's receive WQE with status 6 and flush every other receive
// WQE with status 4 (specification, sections 8.5 and 9.1).
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned SEND_QP  = 70;
  localparam int unsigned WRITE_QP = 71;
  localparam int unsigned PEER     = 600;
  localparam int unsigned SEND_CQ  = 1;
  localparam int unsigned WRITE_CQ = 2;

  dn_harness h ();

  int unsigned errors = 0;

  task automatic expect_true(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("top_placement_write_error: %s", what);
    end
  endtask

  // host address of a byte of a region on B
  function automatic longint unsigned b_address(dn_model_region region, longint unsigned offset);
    longint unsigned va;
    va = region.base_va + offset;
    return region.pages[va / region.page_bytes() - region.base_va / region.page_bytes()] +
           va % region.page_bytes();
  endfunction

  // QP error events on B's event queue, by QP
  function automatic int unsigned error_events(input int unsigned qpn);
    dn_bytes_t  bytes;
    bit [127:0] entry;
    error_events = 0;
    for (int unsigned n = 0; n < 8; n++) begin
      bytes = h.b.mem.read_bytes(h.b.EQ_BASE + 16 * n, 16);
      for (int i = 0; i < 16; i++) entry[8*i+:8] = bytes[i];
      if (entry[127] && entry[7:0] == 8'd2 && entry[55:32] == 24'(PEER + qpn)) begin
        error_events++;
      end
    end
  endfunction

  // receive CQEs of one CQ of B: WQE 0 with first_status, then WQE 1 flushed
  task automatic check_receive_cqes(input int unsigned cqn, input int unsigned qpn,
                                    input string what, input bit [7:0] first_status);
    dn_bytes_t   cqe;
    int unsigned seen;
    bit [7:0]    wanted;
    seen = 0;
    while (h.b.take_cqe(cqn, cqe)) begin
      wanted = (seen == 0) ? first_status : 8'd4;
      $display("top_placement_write_error: %s: CQE of QP %0d, WQE %0d, status %0d", what,
               {cqe[2], cqe[1], cqe[0]}, {cqe[7], cqe[6]}, cqe[5]);
      expect_true({cqe[2], cqe[1], cqe[0]} == 24'(PEER + qpn),
                  $sformatf("%s: a CQE of QP %0d", what, {cqe[2], cqe[1], cqe[0]}));
      expect_true({cqe[7], cqe[6]} == 16'(seen) && cqe[5] == wanted,
                  $sformatf("%s: CQE %0d names receive WQE %0d with status %0d, expected WQE %0d with status %0d",
                            what, seen, {cqe[7], cqe[6]}, cqe[5], seen, wanted));
      seen++;
    end
    expect_true(seen == 2, $sformatf("%s: %0d CQEs for two receive WQEs", what, seen));
  endtask

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_recv_wqe_t    rwqe;
    dn_model_region  region;
    dn_model_region  spare;
    longint unsigned length;
    longint unsigned line;
    int unsigned     index;

    h.test_name      = "top_placement_write_error";
    h.watchdog_limit = 400_000;
    h.seed_from_simulator();

    h.reset_for(8);
    h.bring_up();
    h.board.expect_mismatches = 1'b1;
    h.count_rnr_naks          = 1'b1;
    h.b.create_cq(SEND_CQ, 10);
    h.b.create_cq(WRITE_CQ, 10);
    h.a.create_cq(SEND_CQ, 10);
    h.a.create_cq(WRITE_CQ, 10);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'd100, 24'd200, SEND_CQ);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd200, 24'd100, SEND_CQ);
    h.connect(SEND_QP, PEER + SEND_QP, cfg_a, cfg_b);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'd300, 24'd400, WRITE_CQ);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd400, 24'd300, WRITE_CQ);
    h.connect(WRITE_QP, PEER + WRITE_QP, cfg_a, cfg_b);
    spare = h.b.create_region(4096);

    // a SEND whose first line of receive buffer fails, and a second WQE
    length = h.random.range(100, 3100);
    index  = h.b.mpt_next;
    h.post_transfer(0, SEND_QP, PEER + SEND_QP, WOP_SEND, length, 1, 0, 1'b0, 1'b1);
    region = h.b.model.regions[index];
    line   = b_address(region, 0) & ~longint'(127);
    h.b.mem.add_error_range(line, line + 127, 1'b0, 1'b1);
    rwqe      = '{default: 0};
    rwqe.sge0 = h.sge_of(spare, 0, 4096);
    h.b.post_recv(PEER + SEND_QP, rwqe);
    h.b.ring_rq(PEER + SEND_QP);
    h.a.ring_sq(SEND_QP);
    repeat (20_000) @(posedge h.clk);
    $display("top_placement_write_error: SEND of %0d bytes, line %h failed", length, line);
    check_receive_cqes(SEND_CQ, SEND_QP, "SEND", 8'd6);
    expect_true(error_events(SEND_QP) == 1,
                $sformatf("%0d QP error events for B's QP %0d", error_events(SEND_QP),
                          PEER + SEND_QP));
    h.b.mem.clear_error_ranges();

    // a WRITE of several packets with one failed line past its first packet
    length = h.random.range(3000, 6000);
    index  = h.b.mpt_next;
    h.post_transfer(0, WRITE_QP, PEER + WRITE_QP, WOP_WRITE, length, 1, 0, 1'b0, 1'b1);
    region = h.b.model.regions[index];
    line   = b_address(region, h.random.range(1024, 2524)) & ~longint'(127);
    h.b.mem.add_error_range(line, line + 127, 1'b0, 1'b1);
    for (int unsigned w = 0; w < 2; w++) begin
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(spare, 0, 4096);
      h.b.post_recv(PEER + WRITE_QP, rwqe);
    end
    h.b.ring_rq(PEER + WRITE_QP);
    h.a.ring_sq(WRITE_QP);
    repeat (20_000) @(posedge h.clk);
    $display("top_placement_write_error: WRITE of %0d bytes, line %h failed", length, line);
    expect_true(h.b_naks.exists(WRITE_QP) && h.b_naks[WRITE_QP].size() != 0 &&
                h.b_naks[WRITE_QP][0] == {3'b011, 5'd3},
                "B sent no NAK remote operational error for the WRITE");
    check_receive_cqes(WRITE_CQ, WRITE_QP, "WRITE", 8'd4);
    expect_true(error_events(WRITE_QP) == 1,
                $sformatf("%0d QP error events for B's QP %0d", error_events(WRITE_QP),
                          PEER + WRITE_QP));
    h.b.mem.clear_error_ranges();
    h.b.mem.report();

    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
