// ----------------------------------------------------------------------------
// tb.sv
// Failed context write-back of an idle QP in a busy set
// ----------------------------------------------------------------------------
// Twenty QPs of A share context set 5 and carry random traffic both ways.
// The first completes a few send WQEs and then stays idle, so its line is
// evicted, and A's host answers that line's write-back with an error. The
// QP must go to ERROR with one event of syndrome 6 and complete nothing
// twice (specification, sections 8.5 and 9.2). A WRITE posted afterwards is
// flushed.
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned PAIRS      = 20;
  localparam int unsigned SETS       = 256;
  localparam int unsigned QUIET_A    = 5;
  localparam int unsigned QUIET_B    = 9 + SETS;
  localparam int unsigned MAX_ROUNDS = 40;

  dn_harness h ();

  int unsigned errors = 0;

  task automatic expect_true(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("top_ctx_wb_error: %s", what);
    end
  endtask

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    longint unsigned line;
    bit [127:0]      entry;
    bit              found;
    int unsigned     rounds;
    int unsigned     sends;

    h.test_name      = "top_ctx_wb_error";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.a.mem.set_latency(40, 300, 100);
    h.b.mem.set_latency(40, 300, 100);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    // QPN modulo 256 is the set: A's QPs all in set 5, B's all in set 9
    for (int unsigned i = 0; i < PAIRS; i++) begin
      cfg_a = h.pair_config(3'(PMTU_1024 + i % 3), i % 2, 24'(h.random.next64()), 24'(i), 1);
      cfg_b = h.pair_config(3'(PMTU_1024 + i % 3), i % 2, 24'(i), cfg_a.sq_psn, 1);
      h.connect(5 + SETS * i, 9 + SETS * (i + 1), cfg_a, cfg_b);
    end

    // the quiet QP's send WQEs complete first
    sends = h.random.range(1, 3);
    for (int unsigned k = 0; k < sends; k++) begin
      h.post_transfer(0, QUIET_A, QUIET_B, WOP_SEND, h.random.range(64, 3000), 1);
    end
    h.a.ring_sq(QUIET_A);
    h.wait_quiet(200_000);

    // The others keep the set busy until the quiet line's write-back fails.
    // Only the first write-back fails, because the error range is removed
    // when its response leaves.
    line = h.a.QPC_BASE + QPC_BYTES * QUIET_A;
    h.a.mem.add_error_range(line, line + QPC_BYTES - 1, 1'b0, 1'b1);
    fork
      begin
        wait (h.a.mem.write_errors != 0);
        h.a.mem.clear_error_ranges();
      end
    join_none
    rounds = 0;
    while (h.a.mem.write_errors == 0 && rounds < MAX_ROUNDS) begin
      for (int unsigned i = 1; i < PAIRS; i++) begin
        h.post_random(0, 5 + SETS * i, 9 + SETS * (i + 1), 1'b0, 3000);
        h.post_random(1, 9 + SETS * (i + 1), 5 + SETS * i, 1'b0, 3000);
      end
      for (int unsigned i = 1; i < PAIRS; i++) begin
        h.a.ring_sq(5 + SETS * i);
        h.b.ring_sq(9 + SETS * (i + 1));
      end
      repeat (h.random.range(500, 3000)) @(posedge h.clk);
      rounds++;
    end
    expect_true(h.a.mem.write_errors == 1,
                $sformatf("%0d failed write-backs after %0d rounds", h.a.mem.write_errors, rounds));
    h.a.model.set_state(QUIET_A, QPS_ERROR);

    // one QP error event with syndrome 6
    found = 1'b0;
    for (int w = 0; w < 40 && !found; w++) begin
      repeat (500) @(posedge h.clk);
      found = h.a.take_event(entry);
    end
    expect_true(found && entry[7:0] == 8'd2 && entry[15:8] == 8'd6 &&
                entry[55:32] == 24'(QUIET_A),
                $sformatf("event %032x, expected a QP error of QP %0d with syndrome 6", entry,
                          QUIET_A));

    // a WRITE rung in ERROR completes as flushed
    h.post_transfer(0, QUIET_A, QUIET_B, WOP_WRITE, 500, 1);
    h.a.ring_sq(QUIET_A);

    h.wait_quiet(1_500_000);
    expect_true(!h.a.take_event(entry), $sformatf("second event %032x", entry));
    if (errors != 0) begin
      $error("top_ctx_wb_error: %0d errors", errors);
    end
    h.finish();
  end

endmodule
