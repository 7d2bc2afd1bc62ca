// ----------------------------------------------------------------------------
// tb.sv
// Shared receive queues in the build without them
// ----------------------------------------------------------------------------
// SRQ_CREATE must give status 1 on both engines. B's QP has FLAGS bit 4 set,
// which this build ignores, so SENDs to it take the WQEs of its own receive
// queue and complete without the SRQ flag. SRQ_DESTROY has no status given
// for this build, so it only has to be refused.
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned SRQ_QP_A        = 124;
  localparam int unsigned SRQ_QP_B        = 724;
  localparam int unsigned SRQN            = 3;
  localparam bit [3:0]    SRQ_CREATE      = 4'd7;
  localparam bit [3:0]    SRQ_DESTROY     = 4'd8;
  localparam bit [7:0]    UNKNOWN_COMMAND = 8'd1;
  localparam int unsigned SENDS           = 10;

  dn_harness h ();

  task automatic srq_commands(int side);
    bit [7:0]        status;
    longint unsigned ring;
    ring = side ? h.b.alloc(4096, 4096) : h.a.alloc(4096, 4096);
    if (side) begin
      h.b.command(SRQ_CREATE, SRQN, ring[31:0], ring[63:32], 6, 0, status);
    end else begin
      h.a.command(SRQ_CREATE, SRQN, ring[31:0], ring[63:32], 6, 0, status);
    end
    $display("top_no_srq: %s SRQ_CREATE status %0d", side ? "B" : "A", status);
    if (status != UNKNOWN_COMMAND) begin
      h.board.mismatch($sformatf("%s SRQ_CREATE gave status %0d, expected %0d", side ? "B" : "A",
                                 status, UNKNOWN_COMMAND));
    end
    if (side) begin
      h.b.command(SRQ_DESTROY, SRQN, 0, 0, 0, 0, status);
    end else begin
      h.a.command(SRQ_DESTROY, SRQN, 0, 0, 0, 0, status);
    end
    $display("top_no_srq: %s SRQ_DESTROY status %0d", side ? "B" : "A", status);
    if (status == 0) begin
      h.board.mismatch($sformatf("%s SRQ_DESTROY succeeded", side ? "B" : "A"));
    end
  endtask

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;

    h.test_name      = "top_no_srq";
    h.watchdog_limit = 1_000_000;
    h.seed_from_simulator();
    h.open_captures("top_no_srq");
    h.a.mem.set_latency(100, 100, 20);
    h.b.mem.set_latency(100, 100, 20);

    h.reset_for(8);
    h.bring_up();
    srq_commands(0);
    srq_commands(1);
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);

    // B's context names SRQ 3; its model uses the QP's own queue
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'd40, 24'd900, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd900, 24'd40, 1);
    cfg_b.flags[QPF_SRQ] = 1'b1;
    cfg_b.srqn           = 8'(SRQN);
    h.connect(SRQ_QP_A, SRQ_QP_B, cfg_a, cfg_b);
    h.b.model.qps[SRQ_QP_B].cfg.flags[QPF_SRQ] = 1'b0;
    cfg_a = h.pair_config(PMTU_1024, 1'b1, 24'd5000, 24'd60, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b1, 24'd60, 24'd5000, 1);
    h.connect(SRQ_QP_A + 1, SRQ_QP_B + 1, cfg_a, cfg_b);

    for (int unsigned w = 0; w < SENDS; w++) begin
      h.post_transfer(0, SRQ_QP_A, SRQ_QP_B, (w % 2) ? WOP_SEND_IMM : WOP_SEND,
                      h.random.range(1, 2000), h.random.range(1, 4));
      h.post_random(0, SRQ_QP_A + 1, SRQ_QP_B + 1, 1'b1, 2000);
      h.post_random(1, SRQ_QP_B + 1, SRQ_QP_A + 1, 1'b1, 2000);
    end
    h.a.ring_sq(SRQ_QP_A);
    h.a.ring_sq(SRQ_QP_A + 1);
    h.b.ring_sq(SRQ_QP_B + 1);

    h.wait_quiet(400_000);
    h.check_counters();
    h.finish();
  end

endmodule
