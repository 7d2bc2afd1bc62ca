// ----------------------------------------------------------------------------
// tb.sv
// Host memory error on an lkey's MPT fill
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned FAILING_QP = 70;
  localparam int unsigned FAILING_CQ = 1;
  localparam int unsigned FATAL_CQS  = 12;

  dn_harness h ();

  int unsigned errors = 0;

  task automatic expect_true(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("top_key_fill_error: %s", what);
    end
  endtask

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_bytes_t       cqe;
    longint unsigned entry;
    bit [31:0]       status;
    bit              found;

    h.test_name      = "top_key_fill_error";
    h.watchdog_limit = 400_000;
    h.seed_from_simulator();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(FAILING_CQ, 10);
    h.b.create_cq(FAILING_CQ, 10);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'd100, 24'd200, FAILING_CQ);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd200, 24'd100, FAILING_CQ);
    h.connect(FAILING_QP, 600 + FAILING_QP, cfg_a, cfg_b);

    // A first SEND loads the QP's and the CQ's state, which a halted engine
    // could no longer read.
    h.post_transfer(0, FAILING_QP, 600 + FAILING_QP, WOP_SEND, 200, 1);
    h.a.ring_sq(FAILING_QP);
    found = 1'b0;
    for (int w = 0; w < 40 && !found; w++) begin
      repeat (500) @(posedge h.clk);
      found = h.a.take_cqe(FAILING_CQ, cqe);
    end
    expect_true(found && cqe[0] == 8'(FAILING_QP) && cqe[5] == 8'd0,
                "the first SEND did not complete with success");

    // The second SEND's lkey has an MPT entry of its own in a line no key
    // read has touched, and that entry's read gets an error response. The
    // WQE completes with the fatal status.
    h.a.mpt_next = (h.a.mpt_next + 8) / 4 * 4;
    entry        = h.a.MPT_BASE + MPT_BYTES * h.a.mpt_next;
    h.a.mem.add_error_range(entry, entry + MPT_BYTES - 1, 1'b1, 1'b0);
    h.post_transfer(0, FAILING_QP, 600 + FAILING_QP, WOP_SEND, 300, 1);
    h.a.ring_sq(FAILING_QP);
    found = 1'b0;
    for (int w = 0; w < 40 && !found; w++) begin
      repeat (500) @(posedge h.clk);
      found = h.a.take_cqe(FAILING_CQ, cqe);
    end
    expect_true(found, "no CQE for the SEND whose lkey fill failed");
    expect_true(!found || (cqe[0] == 8'(FAILING_QP) && cqe[5] == 8'(FATAL_CQS)),
                $sformatf("CQE of QP %0d with status %0d, expected QP %0d with status %0d", cqe[0],
                          cqe[5], FAILING_QP, FATAL_CQS));
    h.a.reg_read(20'h00008, status);
    expect_true(status == 32'h3, $sformatf("STATUS reads %h after an MPT fill error", status));
    h.a.mem.report();

    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
