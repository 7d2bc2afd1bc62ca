// ----------------------------------------------------------------------------
// tb.sv
// Failed write-backs of idle QPs in ERROR in busy sets
// ----------------------------------------------------------------------------
// Five context sets of A each hold two QPs that QP_MODIFY has moved to ERROR
// and that then stay idle. A's host answers every write-back of these ten
// lines with an error, and the QPs' state is already ERROR, so no lookup of
// theirs follows the error. Four busy QPs are then created in each set and
// carry random traffic, which evicts the idle lines. The busy QPs must keep
// running after more than eight idle lines have been evicted, and every WQE
// must complete as the model expects (specification, section 9.2).
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned GROUPS     = 5;
  localparam int unsigned IDLE_EACH  = 2;
  localparam int unsigned BUSY_EACH  = 4;
  localparam int unsigned IDLE       = GROUPS * IDLE_EACH;
  localparam int unsigned BUSY       = GROUPS * BUSY_EACH;
  localparam int unsigned SETS       = 256;
  localparam int unsigned MAX_ROUNDS = 30;

  dn_harness h ();

  int unsigned errors = 0;

  task automatic expect_true(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("top_ctx_wb_error_idle: %s", what);
    end
  endtask

  // QPN modulo 256 is the set: A's QPs in sets 5 to 9, B's in sets 20 to 24
  function automatic int unsigned idle_a(int unsigned j);
    return 5 + j % GROUPS + SETS * (j / GROUPS);
  endfunction

  function automatic int unsigned idle_b(int unsigned j);
    return 20 + j % GROUPS + SETS * (j / GROUPS);
  endfunction

  function automatic int unsigned busy_a(int unsigned i);
    return 5 + i % GROUPS + SETS * (IDLE_EACH + i / GROUPS);
  endfunction

  function automatic int unsigned busy_b(int unsigned i);
    return 20 + i % GROUPS + SETS * (IDLE_EACH + i / GROUPS);
  endfunction

  // idle lines whose write-back has left A
  bit          watch = 1'b0;
  bit          evicted[int unsigned];
  bit          idle_line[longint unsigned];

  always @(posedge h.clk) begin
    if (watch && h.a.axi_awvalid && h.a.axi_awready && idle_line.exists(h.a.axi_awaddr)) begin
      evicted[h.a.axi_awaddr] = 1'b1;
    end
  end

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    longint unsigned line;
    bit [127:0]      entry;
    int unsigned     rounds;

    h.test_name      = "top_ctx_wb_error_idle";
    h.watchdog_limit = 4_000_000;
    h.seed_from_simulator();
    h.a.mem.set_latency(40, 300, 100);
    h.b.mem.set_latency(40, 300, 100);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    // the idle QPs take the ways first, go to ERROR, and every write of
    // their lines fails from then on
    for (int unsigned j = 0; j < IDLE; j++) begin
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(h.random.next64()), 24'(j), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(j), cfg_a.sq_psn, 1);
      h.connect(idle_a(j), idle_b(j), cfg_a, cfg_b);
    end
    for (int unsigned j = 0; j < IDLE; j++) begin
      h.a.modify_qp(idle_a(j), QPS_ERROR, 1'b0, 0, 1'b0, 0);
    end
    h.wait_quiet(200_000);
    for (int unsigned j = 0; j < IDLE; j++) begin
      line = h.a.QPC_BASE + QPC_BYTES * idle_a(j);
      h.a.mem.add_error_range(line, line + QPC_BYTES - 1, 1'b0, 1'b1);
      idle_line[line] = 1'b1;
    end
    watch = 1'b1;

    // the busy QPs evict the idle lines
    for (int unsigned i = 0; i < BUSY; i++) begin
      cfg_a = h.pair_config(3'(PMTU_1024 + i % 3), i % 2, 24'(h.random.next64()), 24'(i), 1);
      cfg_b = h.pair_config(3'(PMTU_1024 + i % 3), i % 2, 24'(i), cfg_a.sq_psn, 1);
      h.connect(busy_a(i), busy_b(i), cfg_a, cfg_b);
    end
    rounds = 0;
    while ((evicted.num() < IDLE || rounds < 2) && rounds < MAX_ROUNDS) begin
      for (int unsigned i = 0; i < BUSY; i++) begin
        h.post_random(0, busy_a(i), busy_b(i), 1'b0, 3000);
        h.post_random(1, busy_b(i), busy_a(i), 1'b0, 3000);
      end
      for (int unsigned i = 0; i < BUSY; i++) begin
        h.a.ring_sq(busy_a(i));
        h.b.ring_sq(busy_b(i));
      end
      repeat (h.random.range(500, 3000)) @(posedge h.clk);
      rounds++;
    end
    $display("top_ctx_wb_error_idle: %0d idle lines evicted, %0d failed write-backs in %0d rounds",
             evicted.num(), h.a.mem.write_errors, rounds);
    expect_true(evicted.num() > 8,
                $sformatf("%0d idle lines evicted in %0d rounds, more than 8 needed",
                          evicted.num(), rounds));
    h.wait_quiet(1_500_000);

    // every event names an idle QP
    while (h.a.take_event(entry)) begin
      expect_true(entry[7:0] == 8'd2 && (entry[55:32] - 24'(5)) % SETS < GROUPS &&
                  entry[55:32] < 24'(SETS * IDLE_EACH),
                  $sformatf("event %032x", entry));
    end
    if (errors != 0) begin
      $error("top_ctx_wb_error_idle: %0d errors", errors);
    end
    h.finish();
  end

endmodule
