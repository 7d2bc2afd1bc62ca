// ----------------------------------------------------------------------------
// tb.sv
// Lost atomic acknowledgements answered from the resource ring
// ----------------------------------------------------------------------------
// The link drops one atomic acknowledgement on each of three QPs: a lone
// FETCH_ADD that only the timer recovers, a FETCH_ADD with a WRITE behind it
// whose ACK is an implied NAK, and a COMPARE_SWAP whose compare value matches.
// The requester sends the atomic again, the responder answers the duplicate
// with the stored original value, and memory on B shows each atomic once.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned QPS          = 3;
  localparam int unsigned FIRST_QP_A   = 120;
  localparam int unsigned FIRST_QP_B   = 720;
  localparam int unsigned TICK_CYCLES  = 64;
  localparam bit [4:0]    TIMEOUT_CODE = 5'd6;
  localparam int unsigned CNT_RX_DUP   = 7;
  localparam int unsigned CNT_TIMEOUT  = 11;

  dn_harness h ();

  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    dn_model_region targets[QPS];
    dn_model_region results[QPS];
    dn_send_wqe_t   wqe;
    bit [63:0]      initial_value[QPS];
    bit [63:0]      operand[QPS];
    bit [63:0]      wanted;
    bit [63:0]      value;
    bit [31:0]      count;

    h.test_name      = "top_atomic_dup";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.open_captures("top_atomic_dup");
    h.a.mem.set_latency(120, 120, 30);
    h.b.mem.set_latency(120, 400, 60);
    h.set_lossy();
    h.a.model.cfg.timer_tick = TICK_CYCLES;

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    for (int unsigned q = 0; q < QPS; q++) begin
      cfg_a = h.pair_config(PMTU_1024, q == 1, 24'(24'hff_fffe + q), 24'(q * 40), 1);
      cfg_b = h.pair_config(PMTU_1024, q == 1, 24'(q * 40), cfg_a.sq_psn, 1);
      cfg_a.timeout = TIMEOUT_CODE;
      h.connect(FIRST_QP_A + q, FIRST_QP_B + q, cfg_a, cfg_b);
    end

    // one atomic per QP; its acknowledgement is lost once
    for (int unsigned q = 0; q < QPS; q++) begin
      targets[q] = h.b.create_region(64);
      results[q] = h.a.create_region(64);
      h.fill_region(1, targets[q]);
      h.fill_region(0, results[q]);
      initial_value[q] = h.b.mem.read64(targets[q].pages[0] + 16);
      operand[q]       = h.random.next64();
      wqe              = '{default: 0};
      wqe.op           = (q == 2) ? WOP_CMP_SWAP : WOP_FETCH_ADD;
      wqe.flags        = 8'h01;
      wqe.num_sge      = 1;
      wqe.raddr        = targets[q].base_va + 16;
      wqe.rkey         = targets[q].key();
      wqe.swap_add     = operand[q];
      wqe.compare      = (q == 2) ? initial_value[q] : 64'h0;
      wqe.sge0         = h.sge_of(results[q], 8, 8);
      h.a.post_send(FIRST_QP_A + q, wqe);
      if (q == 1) begin
        h.post_transfer(0, FIRST_QP_A + q, FIRST_QP_B + q, WOP_WRITE, 700, 1);
      end
      h.link.b_to_a.drop_match(OP_ATOMIC_ACKNOWLEDGE, FIRST_QP_A + q, -1);
    end
    for (int unsigned q = 0; q < QPS; q++) begin
      h.a.ring_sq(FIRST_QP_A + q);
    end
    h.wait_quiet(1_000_000);

    // each atomic executed once, and its original value returned
    for (int unsigned q = 0; q < QPS; q++) begin
      if (h.link.b_to_a.rule_hits(q) != 1) begin
        h.board.mismatch($sformatf("QP %0d: the link dropped %0d atomic acknowledgements, the test needs 1", FIRST_QP_A + q, h.link.b_to_a.rule_hits(q)));
      end
      wanted = (q == 2) ? operand[q] : initial_value[q] + operand[q];
      value  = h.b.mem.read64(targets[q].pages[0] + 16);
      if (value != wanted) begin
        h.board.mismatch($sformatf("QP %0d: B holds %h after the atomic, expected %h (one execution of %h on %h)",
                                   FIRST_QP_A + q, value, wanted, operand[q], initial_value[q]));
      end
      value = h.a.mem.read64(results[q].pages[0] + 8);
      if (value != initial_value[q]) begin
        h.board.mismatch($sformatf("QP %0d: A received original value %h, expected %h",
                                   FIRST_QP_A + q, value, initial_value[q]));
      end
    end
    h.b.read_counter(CNT_RX_DUP, count);
    $display("top_atomic_dup: B answered %0d duplicates", count);
    if (count < QPS) begin
      h.board.mismatch($sformatf("B counted %0d duplicates for %0d resent atomics", count, QPS));
    end
    h.a.read_counter(CNT_TIMEOUT, count);
    $display("top_atomic_dup: A counted %0d timeouts", count);
    h.finish();
  end

endmodule
