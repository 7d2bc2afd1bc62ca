// ----------------------------------------------------------------------------
// tb.sv
// Host memory error on one QP's payload read
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned FAILING_QP   = 70;
  localparam int unsigned NEIGHBOUR    = 71;
  localparam int unsigned FAILING_CQ   = 1;
  localparam int unsigned NEIGHBOUR_CQ = 2;

  dn_harness h ();

  int unsigned errors = 0;

  task automatic expect_true(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("top_payload_read_error: %s", what);
    end
  endtask

  function automatic bit [127:0] event_entry(input int unsigned n);
    dn_bytes_t  bytes;
    bit [127:0] entry;
    bytes = h.a.mem.read_bytes(h.a.EQ_BASE + 16 * n, 16);
    for (int i = 0; i < 16; i++) entry[8*i+:8] = bytes[i];
    return entry;
  endfunction

  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    dn_bytes_t      cqe;
    dn_model_region region;
    int unsigned    index;
    bit [31:0]      status;
    bit [127:0]     entry;
    bit             found;

    h.test_name      = "top_payload_read_error";
    h.watchdog_limit = 400_000;
    h.seed_from_simulator();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(FAILING_CQ, 10);
    h.a.create_cq(NEIGHBOUR_CQ, 10);
    h.b.create_cq(FAILING_CQ, 10);
    h.b.create_cq(NEIGHBOUR_CQ, 10);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'd100, 24'd200, FAILING_CQ);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd200, 24'd100, FAILING_CQ);
    h.connect(FAILING_QP, 600 + FAILING_QP, cfg_a, cfg_b);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'd300, 24'd400, NEIGHBOUR_CQ);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd400, 24'd300, NEIGHBOUR_CQ);
    h.connect(NEIGHBOUR, 600 + NEIGHBOUR, cfg_a, cfg_b);

    // Every payload read of the failing QP's WRITE gets an error response.
    // That QP alone goes to ERROR with syndrome 6, STATUS.FATAL stays clear,
    // and no frame leaves with data that was not read (the board checks
    // every payload byte).
    index = h.a.mpt_next;
    h.post_transfer(0, FAILING_QP, 600 + FAILING_QP, WOP_WRITE, 3000, 1, 0, 1'b0, 1'b1);
    region = h.a.model.regions[index];
    foreach (region.pages[p]) begin
      h.a.mem.add_error_range(region.pages[p], region.pages[p] + region.page_bytes() - 1, 1'b1,
                              1'b0);
    end
    h.a.ring_sq(FAILING_QP);
    repeat (20_000) @(posedge h.clk);
    entry = event_entry(0);
    expect_true(entry[7:0] == 8'd2 && entry[15:8] == 8'd6 && entry[55:32] == 24'(FAILING_QP) &&
                entry[127], $sformatf("event 0 is %032x, expected a QP error of QP %0d with syndrome 6",
                                      entry, FAILING_QP));
    expect_true(!event_entry(1)[127], "a second event after one payload read error");
    h.a.reg_read(20'h00008, status);
    expect_true(status == 32'h1, $sformatf("STATUS reads %h after a QP's payload read error", status));
    h.a.mem.clear_error_ranges();

    // the neighbour keeps working
    h.post_transfer(0, NEIGHBOUR, 600 + NEIGHBOUR, WOP_WRITE, 300, 1, 0, 1'b0, 1'b1);
    h.a.ring_sq(NEIGHBOUR);
    found = 1'b0;
    for (int w = 0; w < 40 && !found; w++) begin
      repeat (500) @(posedge h.clk);
      found = h.a.take_cqe(NEIGHBOUR_CQ, cqe);
    end
    expect_true(found && cqe[0] == 8'(NEIGHBOUR) && cqe[5] == 8'd0,
                "the neighbour's WRITE did not complete with success");
    h.a.mem.report();

    h.check_refusals(1'b0);
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
