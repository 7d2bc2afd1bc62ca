// ----------------------------------------------------------------------------
// tb.sv
// Create and destroy commands refused or failing
// ----------------------------------------------------------------------------
// QP_CREATE of a QP that exists, QP_CREATE whose context load meets host
// memory errors (on every read, and on the first read only), and SRQ
// commands on SRQs that exist or do not. The model gives each status, and
// section 4.2 of the specification that of CQ_CREATE of a CQ in use. A
// refused or failed command must leave no trace, so the QPs are used or
// created afterwards and their traffic is checked against the model.
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned BUSY_A      = 40;
  localparam int unsigned BUSY_B      = 640;
  localparam int unsigned FAIL_ALL_A  = 41;
  localparam int unsigned FAIL_ALL_B  = 641;
  localparam int unsigned FAIL_ONCE_A = 42;
  localparam int unsigned FAIL_ONCE_B = 642;
  localparam int unsigned SRQ_USED    = 5;
  localparam int unsigned SRQ_NEVER   = 9;
  localparam int unsigned FIRST_SENDS = 3;

  dn_harness h ();

  int unsigned errors = 0;

  task automatic expect_status(input string what, input bit [7:0] status,
                               input bit [7:0] expected);
    if (status != expected) begin
      errors++;
      $error("top_cmd_refuse: %s ended with status %0d, expected %0d", what, status, expected);
    end else begin
      $display("top_cmd_refuse: %s status %0d", what, status);
    end
  endtask

  task automatic expect_events(input string what, input int unsigned expected);
    int unsigned written;
    written = h.a.events_written();
    if (written != expected) begin
      errors++;
      $error("top_cmd_refuse: %0d events written %s, expected %0d", written, what, expected);
    end
  endtask

  // A QP_CREATE of qpn on A whose context reads get error responses, every
  // one or only the first.
  task automatic create_failing(input int unsigned qpn, input bit first_only,
                                output bit [7:0] status);
    longint unsigned line;
    longint unsigned errors_before;
    line          = h.a.QPC_BASE + QPC_BYTES * qpn;
    errors_before = h.a.mem.read_errors;
    h.a.mem.add_error_range(line, line + QPC_BYTES - 1, 1'b1, 1'b0);
    fork
      h.a.command(h.a.CMD_QP_CREATE, qpn, 0, 0, 0, 0, status);
      if (first_only) begin
        wait (h.a.mem.read_errors != errors_before);
        h.a.mem.clear_error_ranges();
      end
    join
    h.a.mem.clear_error_ranges();
  endtask

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    bit [7:0]    status;
    longint unsigned ring;

    h.test_name      = "top_cmd_refuse";
    h.watchdog_limit = 1_500_000;
    h.seed_from_simulator();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);

    // ------------------------------------------------------------------------
    // QP_CREATE of a QP in RTS
    // ------------------------------------------------------------------------
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'd100, 24'd200, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd200, 24'd100, 1);
    h.connect(BUSY_A, BUSY_B, cfg_a, cfg_b);
    for (int unsigned i = 0; i < FIRST_SENDS; i++) begin
      h.post_transfer(0, BUSY_A, BUSY_B, WOP_SEND, 300 + 100 * i, 1);
      h.post_transfer(1, BUSY_B, BUSY_A, WOP_SEND, 500 + 100 * i, 1);
    end
    h.a.ring_sq(BUSY_A);
    h.b.ring_sq(BUSY_B);
    h.wait_quiet(200_000);

    h.a.command(h.a.CMD_QP_CREATE, BUSY_A, 0, 0, 0, 0, status);
    expect_status("QP_CREATE of a QP in RTS", status, h.a.model.create_qp_status(BUSY_A, 1'b0));

    // the QP's queues go on from where they were
    for (int unsigned i = 0; i < 2; i++) begin
      h.post_transfer(0, BUSY_A, BUSY_B, WOP_SEND, 200 + 50 * i, 1);
      h.post_transfer(1, BUSY_B, BUSY_A, WOP_SEND, 700 + 50 * i, 1);
    end
    h.a.ring_sq(BUSY_A);
    h.b.ring_sq(BUSY_B);
    h.wait_quiet(200_000);

    // ------------------------------------------------------------------------
    // QP_CREATE whose load fails
    // ------------------------------------------------------------------------
    create_failing(FAIL_ALL_A, 1'b0, status);
    expect_status("QP_CREATE with every context read failing", status,
                  h.a.model.create_qp_status(FAIL_ALL_A, 1'b1));
    create_failing(FAIL_ONCE_A, 1'b1, status);
    expect_status("QP_CREATE with the first context read failing", status,
                  h.a.model.create_qp_status(FAIL_ONCE_A, 1'b1));
    repeat (2_000) @(posedge h.clk);
    expect_events("after the failed creates", 0);

    // neither QP exists, so both are created afresh and carry traffic
    cfg_a = h.pair_config(PMTU_2048, 1'b0, 24'd300, 24'd400, 1);
    cfg_b = h.pair_config(PMTU_2048, 1'b0, 24'd400, 24'd300, 1);
    h.connect(FAIL_ALL_A, FAIL_ALL_B, cfg_a, cfg_b);
    cfg_a = h.pair_config(PMTU_4096, 1'b1, 24'd500, 24'd600, 1);
    cfg_b = h.pair_config(PMTU_4096, 1'b1, 24'd600, 24'd500, 1);
    h.connect(FAIL_ONCE_A, FAIL_ONCE_B, cfg_a, cfg_b);
    h.post_transfer(0, FAIL_ALL_A, FAIL_ALL_B, WOP_WRITE, 3000, 2);
    h.post_transfer(0, FAIL_ONCE_A, FAIL_ONCE_B, WOP_SEND, 5000, 2);
    h.a.ring_sq(FAIL_ALL_A);
    h.a.ring_sq(FAIL_ONCE_A);
    h.wait_quiet(200_000);

    // ------------------------------------------------------------------------
    // SRQ commands
    // ------------------------------------------------------------------------
    h.a.command(h.a.CMD_SRQ_DESTROY, SRQ_NEVER, 0, 0, 0, 0, status);
    expect_status("SRQ_DESTROY of an SRQ never created", status,
                  h.a.model.destroy_srq_status(SRQ_NEVER));
    h.a.create_srq(SRQ_USED, 6);
    ring = h.a.alloc(RECV_WQE_BYTES << 6, 4096);
    h.a.command(h.a.CMD_SRQ_CREATE, SRQ_USED, ring[31:0], ring[63:32], 6, 0, status);
    expect_status("SRQ_CREATE of an SRQ that exists", status,
                  h.a.model.create_srq_status(SRQ_USED));
    h.a.command(h.a.CMD_SRQ_DESTROY, SRQ_USED, 0, 0, 0, 0, status);
    expect_status("SRQ_DESTROY of an SRQ", status, h.a.model.destroy_srq_status(SRQ_USED));
    h.a.command(h.a.CMD_SRQ_DESTROY, SRQ_USED, 0, 0, 0, 0, status);
    expect_status("SRQ_DESTROY of an SRQ destroyed before", status,
                  h.a.model.destroy_srq_status(SRQ_USED));

    // CQ_CREATE of a CQ that exists, status 2 by section 4.2
    h.a.command(h.a.CMD_CQ_CREATE, 1, ring[31:0], ring[63:32], 6, 0, status);
    expect_status("CQ_CREATE of a CQ that exists", status, 8'd2);

    expect_events("at the end", 0);
    if (errors != 0) begin
      $error("top_cmd_refuse: %0d command errors", errors);
    end
    h.finish();
  end

endmodule
