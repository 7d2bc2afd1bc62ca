// ----------------------------------------------------------------------------
// tb.sv
// Host memory error on one QP's WQE fetch
// ----------------------------------------------------------------------------
// The fetch of the failing QP's first WQE is answered with an error response
// whose data bytes all read 0xEE. The QP goes to ERROR with syndrome 6, and
// the WQE's CQE must match the model's flush CQE, with OPCODE 0. A neighbour
// keeps working.
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned FAILING_QP   = 70;
  localparam int unsigned NEIGHBOUR    = 71;
  localparam int unsigned FAILING_CQ   = 1;
  localparam int unsigned NEIGHBOUR_CQ = 2;

  dn_harness h ();

  function automatic bit [127:0] event_entry(input int unsigned n);
    dn_bytes_t  bytes;
    bit [127:0] entry;
    bytes = h.a.mem.read_bytes(h.a.EQ_BASE + 16 * n, 16);
    for (int i = 0; i < 16; i++) entry[8*i+:8] = bytes[i];
    return entry;
  endfunction

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_bytes_t       cqe;
    longint unsigned slot;
    bit [127:0]      entry;
    bit              found;

    h.test_name      = "top_wqe_fetch_error";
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

    // the first send WQE of the failing QP cannot be read
    slot = h.a.rings[FAILING_QP].sq_base;
    h.a.mem.error_byte = 8'hee;
    h.a.mem.add_error_range(slot, slot + 127, 1'b1, 1'b0);
    h.post_transfer(0, FAILING_QP, 600 + FAILING_QP, WOP_WRITE, 200, 1, 0, 1'b0, 1'b1);
    h.a.ring_sq(FAILING_QP);
    h.a.model.fail_fetch(FAILING_QP, 0);

    found = 1'b0;
    for (int w = 0; w < 40 && !found; w++) begin
      repeat (500) @(posedge h.clk);
      found = h.a.take_cqe(FAILING_CQ, cqe);
    end
    if (!found) begin
      h.fail("no CQE for the WQE whose fetch failed");
    end else begin
      $display("top_wqe_fetch_error: CQE of QP %0d index %0d, OPCODE %02x, STATUS %0d",
               {cqe[2], cqe[1], cqe[0]}, {cqe[7], cqe[6]}, cqe[4], cqe[5]);
      h.board.check_cqe(0, FAILING_CQ, cqe);
    end
    h.a.return_cqes(FAILING_CQ);
    entry = event_entry(0);
    if (!(entry[7:0] == 8'd2 && entry[15:8] == 8'd6 && entry[55:32] == 24'(FAILING_QP) &&
          entry[127])) begin
      h.fail($sformatf("event 0 is %032x, expected a QP error of QP %0d with syndrome 6", entry,
                       FAILING_QP));
    end
    h.a.mem.clear_error_ranges();

    // the neighbour keeps working
    h.post_transfer(0, NEIGHBOUR, 600 + NEIGHBOUR, WOP_WRITE, 300, 1, 0, 1'b0, 1'b1);
    h.a.ring_sq(NEIGHBOUR);
    h.wait_quiet(100_000);
    h.finish();
  end

endmodule
